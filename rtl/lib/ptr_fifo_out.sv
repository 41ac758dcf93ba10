// Small FIFO whose pop side comes straight from flops, for output ports
//
// The oldest entry sits in a head register and the others in a flop array behind it. The head
// takes the next entry from the array, or a push straight away when the array is empty, so the
// timing and level are those of ptr_fifo. The head is reset to zero and keeps its last entry
// when the FIFO runs empty. The asynchronous reset is meant for the reset pin and clear_i for
// the internal reset, which keeps the pop valid low from the pin's assertion until the internal
// reset ends.
module ptr_fifo_out #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [LevelWidth-1:0] level_o
);

  localparam int unsigned StoreDepth = Depth - 1;
  localparam int unsigned PtrWidth = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("ptr_fifo_out needs a Depth of at least 2 and a nonzero Width");
  end

  logic                  push;
  logic                  pop;
  logic [LevelWidth-1:0] level_q;
  logic                  head_valid_q;
  logic [     Width-1:0] head_q;

  assign push_ready_o = level_q < LevelWidth'(Depth);
  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;

  // Entries behind the head
  logic [Width-1:0] store_q[StoreDepth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [Width-1:0] store_head;
  logic store_empty;
  logic head_load;
  logic head_from_store;
  logic store_write;

  assign store_empty = level_q <= LevelWidth'(1);
  assign head_load = !head_valid_q || pop;
  assign head_from_store = head_load && !store_empty;
  assign store_write = push && !(head_load && store_empty);

  always_comb begin
    store_head = '0;
    for (int unsigned entry = 0; entry < StoreDepth; entry++) begin
      if (read_ptr_q == PtrWidth'(entry)) begin
        store_head = store_q[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      head_valid_q <= 1'b0;
      head_q <= '0;
    end else if (clear_i) begin
      level_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
      if (store_write) begin
        write_ptr_q <= (write_ptr_q == PtrWidth'(StoreDepth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (head_from_store) begin
        read_ptr_q <= (read_ptr_q == PtrWidth'(StoreDepth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (head_load) begin
        head_valid_q <= head_from_store || push;
      end
      if (head_from_store) begin
        head_q <= store_head;
      end else if (head_load && push) begin
        head_q <= push_data_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_write) begin
      store_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_q;
  assign level_o = level_q;

endmodule

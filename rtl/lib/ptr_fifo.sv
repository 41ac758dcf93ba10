// Synchronous FIFO with valid/ready on both sides. Small ones are a flop
// array read in place. Larger ones keep their entries in a two-bank RAM and
// prefetch into a three-entry output buffer, which adds two cycles from push
// to pop but keeps one push and one pop per cycle. With RegisteredOutput the
// oldest entry moves into a head register in front of a flop array, so the
// pop side comes straight from flops at the timing of the flop array.
module ptr_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit RegisteredOutput = 1'b0,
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

  // The RAM is split in two banks, so it only reaches macros above twice the
  // flop limit of ptr_ram_1p. Below that a plain flop array is smaller. The
  // head register is only built in front of flops.
  localparam int unsigned FlopBitLimit = 2 * 4096;
  localparam bit UseFlops = RegisteredOutput || (Depth * Width <= FlopBitLimit);

  if (Depth < 1 || Width < 1) begin : g_bad_size
    $error("ptr_fifo needs a nonzero Depth and Width");
  end

  if (RegisteredOutput && Depth < 2) begin : g_bad_head
    $error("ptr_fifo needs a Depth of at least 2 for a registered output");
  end

  logic push;
  logic pop;
  logic [LevelWidth-1:0] level_q;
  logic store_ready;

  assign push_ready_o = (level_q < LevelWidth'(Depth)) && store_ready;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Level. clear_i empties the FIFO as the reset does and drops a push in the
  // same cycle. An output port takes the reset pin on rst_ni and the internal
  // reset on clear_i, so that its valid is low from the assertion of the pin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (clear_i) begin
      level_q <= '0;
    end else if (push != pop) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  assign level_o = level_q;

  if (UseFlops) begin : g_flops
    localparam int unsigned MemDepth = RegisteredOutput ? Depth - 1 : Depth;
    localparam int unsigned PtrWidth = (MemDepth > 1) ? $clog2(MemDepth) : 1;

    logic [Width-1:0] mem_q[MemDepth];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;
    logic mem_pop;
    logic [Width-1:0] mem_head;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
      end else if (clear_i) begin
        wr_ptr_q <= '0;
      end else if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(MemDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
      end else if (clear_i) begin
        rd_ptr_q <= '0;
      end else if (mem_pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(MemDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data_i;
      end
    end

    assign store_ready = 1'b1;

    // Read by compare, so that a depth other than a power of two reads no
    // entry past the end
    always_comb begin
      mem_head = '0;
      for (int unsigned entry = 0; entry < MemDepth; entry++) begin
        if (rd_ptr_q == PtrWidth'(entry)) begin
          mem_head = mem_q[entry];
        end
      end
    end

    if (RegisteredOutput) begin : g_head
      logic head_valid_q;
      logic [Width-1:0] head_q;
      logic head_load;
      logic mem_has_entry;

      // The head takes the oldest entry of the array, or a push at once when
      // the array is empty. Such a push is still written to the array and
      // skipped there, so that the array is written on every push.
      assign mem_has_entry = (level_q > LevelWidth'(1));
      assign head_load = !head_valid_q || pop;
      assign mem_pop = head_load && (mem_has_entry || push);

      // The head data is reset to keep the port known from reset, and it is
      // held when the FIFO runs empty or is cleared.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_valid_q <= 1'b0;
          head_q <= '0;
        end else if (clear_i) begin
          head_valid_q <= 1'b0;
        end else if (head_load) begin
          head_valid_q <= mem_pop;
          if (mem_pop) begin
            head_q <= mem_has_entry ? mem_head : push_data_i;
          end
        end
      end

      assign pop_valid_o = head_valid_q;
      assign pop_data_o  = head_q;
    end else begin : g_direct
      assign mem_pop = pop;
      assign pop_valid_o = (level_q != '0);
      assign pop_data_o = mem_head;
    end
  end else begin : g_ram
    localparam int unsigned RamDepth = Depth + Depth % 2;
    localparam int unsigned PtrWidth = $clog2(RamDepth);
    localparam int unsigned BufferDepth = 3;
    localparam int unsigned BufferPtrWidth = 2;
    localparam int unsigned BufferLevelWidth = 2;

    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;
    logic [LevelWidth-1:0] stored_q;
    logic ram_rd_req;
    logic ram_rd_inflight_q;
    logic [Width-1:0] ram_rd_data;
    logic [Width-1:0] buffer_q[BufferDepth];
    logic [BufferPtrWidth-1:0] buffer_wr_ptr_q;
    logic [BufferPtrWidth-1:0] buffer_rd_ptr_q;
    logic [BufferLevelWidth-1:0] buffer_level_q;

    // Two banks on the low address bit, so that sequential writes and
    // prefetch reads always find a free bank for the pending write. A write
    // the RAM takes in a clear cycle stays there unread, because the pointers
    // start again from zero.
    ptr_ram_nr1w #(
        .Depth    (RamDepth),
        .Width    (Width),
        .ReadPorts(1),
        .Banks    (2)
    ) u_ram (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .rd_req_i  (ram_rd_req),
        .rd_addr_i (rd_ptr_q),
        .rd_data_o (ram_rd_data),
        .wr_valid_i(push),
        .wr_ready_o(store_ready),
        .wr_addr_i (wr_ptr_q),
        .wr_data_i (push_data_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
      end else if (clear_i) begin
        wr_ptr_q <= '0;
      end else if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(RamDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    // Prefetch, counted on registered state only
    assign ram_rd_req = (stored_q != '0) &&
        (32'(buffer_level_q) + 32'(ram_rd_inflight_q) < BufferDepth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
      end else if (clear_i) begin
        rd_ptr_q <= '0;
      end else if (ram_rd_req) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(RamDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stored_q <= '0;
      end else if (clear_i) begin
        stored_q <= '0;
      end else if (push != ram_rd_req) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_rd_inflight_q <= 1'b0;
      end else begin
        ram_rd_inflight_q <= ram_rd_req && !clear_i;
      end
    end

    // Output buffer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_wr_ptr_q <= '0;
      end else if (clear_i) begin
        buffer_wr_ptr_q <= '0;
      end else if (ram_rd_inflight_q) begin
        buffer_wr_ptr_q <= (buffer_wr_ptr_q == BufferPtrWidth'(BufferDepth - 1)) ? '0 :
            buffer_wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_rd_ptr_q <= '0;
      end else if (clear_i) begin
        buffer_rd_ptr_q <= '0;
      end else if (pop) begin
        buffer_rd_ptr_q <= (buffer_rd_ptr_q == BufferPtrWidth'(BufferDepth - 1)) ? '0 :
            buffer_rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_level_q <= '0;
      end else if (clear_i) begin
        buffer_level_q <= '0;
      end else if (ram_rd_inflight_q != pop) begin
        buffer_level_q <= ram_rd_inflight_q ? buffer_level_q + 1'b1 : buffer_level_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ram_rd_inflight_q) begin
        buffer_q[buffer_wr_ptr_q] <= ram_rd_data;
      end
    end

    assign pop_valid_o = (buffer_level_q != '0);

    always_comb begin
      case (buffer_rd_ptr_q)
        BufferPtrWidth'(0): pop_data_o = buffer_q[0];
        BufferPtrWidth'(1): pop_data_o = buffer_q[1];
        default: pop_data_o = buffer_q[2];
      endcase
    end
  end

endmodule

// One bank of one slot-table copy, with its write queue
//
// Each way sits in its own single-port RAM, so a slot write never needs the
// other ways of its row. Writes enter a queue that merges writes to the same
// row and way, and the oldest entry drains into its RAM in any cycle without
// a read. A read returns, a cycle later, the RAM row with every queued or
// same-cycle write to it laid over. Several writes may arrive in one cycle,
// and they must name different rows or ways.
module ptr_slot_bank #(
    parameter  int unsigned Rows          = 512,
    parameter  int unsigned Ways          = 4,
    parameter  int unsigned WayWidth      = 64,
    parameter  int unsigned QueueDepth    = 8,
    parameter  int unsigned WritePorts    = 1,
    localparam int unsigned RowWidth      = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned WayIndexWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LevelWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                              read_valid_i,
    input  logic [RowWidth-1:0]               read_row_i,
    output logic [    Ways-1:0][WayWidth-1:0] read_data_o,

    input logic [WritePorts-1:0]                    write_valid_i,
    input logic [WritePorts-1:0][     RowWidth-1:0] write_row_i,
    input logic [WritePorts-1:0][WayIndexWidth-1:0] write_way_i,
    input logic [WritePorts-1:0][     WayWidth-1:0] write_data_i,

    output logic [LevelWidth-1:0] queue_level_o
);

  typedef struct packed {
    logic [RowWidth-1:0]      row;
    logic [WayIndexWidth-1:0] way;
    logic [WayWidth-1:0]      data;
  } queue_entry_t;

  // Queue, oldest entry at index 0
  queue_entry_t [QueueDepth-1:0] queue_q;
  logic [LevelWidth-1:0] level_q;

  logic drain;

  assign drain = !read_valid_i && (level_q != '0);

  // Each write merges into a live entry of its row and way, or is appended
  // behind the entries and the earlier appends of the cycle. A write that
  // matches the entry draining now is appended anew, so its data is not lost
  // with the drained entry.
  logic [WritePorts-1:0] merge;
  logic [WritePorts-1:0][LevelWidth-1:0] merge_index;
  logic [WritePorts-1:0] push;
  logic [WritePorts-1:0][LevelWidth-1:0] push_index;
  logic [LevelWidth-1:0] push_count;

  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < WritePorts; port++) begin
      merge[port] = 1'b0;
      merge_index[port] = '0;
      for (int unsigned index = 0; index < QueueDepth; index++) begin
        if (write_valid_i[port] && (LevelWidth'(index) < level_q)
            && (queue_q[index].row == write_row_i[port])
            && (queue_q[index].way == write_way_i[port]) && !(drain && index == 0)) begin
          merge[port] = 1'b1;
          merge_index[port] = LevelWidth'(index);
        end
      end
      push[port] = write_valid_i[port] && !merge[port];
      push_index[port] = level_q - LevelWidth'(drain) + push_count;
      push_count = push_count + LevelWidth'(push[port]);
    end
  end

  logic [LevelWidth-1:0] level_next;

  assign level_next = level_q + push_count - LevelWidth'(drain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_next;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < QueueDepth; index++) begin
      if (drain && index + 1 < QueueDepth) begin
        queue_q[index] <= queue_q[index+1];
      end
      for (int unsigned port = 0; port < WritePorts; port++) begin
        if (merge[port] && (merge_index[port] - LevelWidth'(drain)) == LevelWidth'(index)) begin
          queue_q[index].data <= write_data_i[port];
        end
        if (push[port] && push_index[port] == LevelWidth'(index)) begin
          queue_q[index] <= '{
              row: write_row_i[port],
              way: write_way_i[port],
              data: write_data_i[port]
          };
        end
      end
    end
  end

  // Way RAMs
  logic [Ways-1:0][WayWidth-1:0] ram_rdata;

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    logic ram_req;
    logic ram_we;

    assign ram_req = read_valid_i || (drain && queue_q[0].way == WayIndexWidth'(way));
    assign ram_we  = !read_valid_i;

    ptr_ram_1p #(
        .Depth(Rows),
        .Width(WayWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (read_valid_i ? read_row_i : queue_q[0].row),
        .wdata_i(queue_q[0].data),
        .rdata_o(ram_rdata[way])
    );
  end

  // Forwarding, the same-cycle writes ahead of the queue
  logic [Ways-1:0]               forward_hit_q;
  logic [Ways-1:0][WayWidth-1:0] forward_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_hit_q <= '0;
    end else if (read_valid_i) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        forward_hit_q[way] <= 1'b0;
        for (int unsigned index = 0; index < QueueDepth; index++) begin
          if (LevelWidth'(index) < level_q && queue_q[index].row == read_row_i
              && queue_q[index].way == WayIndexWidth'(way)) begin
            forward_hit_q[way] <= 1'b1;
          end
        end
        for (int unsigned port = 0; port < WritePorts; port++) begin
          if (write_valid_i[port] && write_row_i[port] == read_row_i
              && write_way_i[port] == WayIndexWidth'(way)) begin
            forward_hit_q[way] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        for (int unsigned index = 0; index < QueueDepth; index++) begin
          if (LevelWidth'(index) < level_q && queue_q[index].row == read_row_i
              && queue_q[index].way == WayIndexWidth'(way)) begin
            forward_data_q[way] <= queue_q[index].data;
          end
        end
        for (int unsigned port = 0; port < WritePorts; port++) begin
          if (write_valid_i[port] && write_row_i[port] == read_row_i
              && write_way_i[port] == WayIndexWidth'(way)) begin
            forward_data_q[way] <= write_data_i[port];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      read_data_o[way] = forward_hit_q[way] ? forward_data_q[way] : ram_rdata[way];
    end
  end

  assign queue_level_o = level_q;

endmodule

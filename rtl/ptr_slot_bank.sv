// One bank of one slot-table copy, with its write queue
//
// Each way sits in its own single-port RAM, so a slot write never needs the
// other ways of its row. Writes enter a queue that merges writes to the same
// row and way, and the oldest entry drains into its RAM in any cycle without
// a read. A read returns, a cycle later, the RAM row with every queued or
// same-cycle write to it laid over.
module ptr_slot_bank #(
    parameter  int unsigned Rows          = 512,
    parameter  int unsigned Ways          = 4,
    parameter  int unsigned WayWidth      = 64,
    parameter  int unsigned QueueDepth    = 8,
    localparam int unsigned RowWidth      = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned WayIndexWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LevelWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                              read_valid_i,
    input  logic [RowWidth-1:0]               read_row_i,
    output logic [    Ways-1:0][WayWidth-1:0] read_data_o,

    input logic                     write_valid_i,
    input logic [     RowWidth-1:0] write_row_i,
    input logic [WayIndexWidth-1:0] write_way_i,
    input logic [     WayWidth-1:0] write_data_i,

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
  logic [QueueDepth-1:0] write_match;
  logic merge;
  logic [LevelWidth-1:0] merge_index;

  assign drain = !read_valid_i && (level_q != '0);

  // A write that matches the entry draining now is queued anew, so its data
  // is not lost with the drained entry
  always_comb begin
    merge = 1'b0;
    merge_index = '0;
    for (int unsigned index = 0; index < QueueDepth; index++) begin
      write_match[index] = (LevelWidth'(index) < level_q) && (queue_q[index].row == write_row_i)
          && (queue_q[index].way == write_way_i);
      if (write_valid_i && write_match[index] && !(drain && index == 0)) begin
        merge = 1'b1;
        merge_index = LevelWidth'(index);
      end
    end
  end

  logic push;
  logic [LevelWidth-1:0] level_next;

  assign push = write_valid_i && !merge;
  assign level_next = level_q + LevelWidth'(push) - LevelWidth'(drain);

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
      if (merge && (merge_index - LevelWidth'(drain)) == LevelWidth'(index)) begin
        queue_q[index].data <= write_data_i;
      end
      if (push && (level_q - LevelWidth'(drain)) == LevelWidth'(index)) begin
        queue_q[index] <= '{row: write_row_i, way: write_way_i, data: write_data_i};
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

  // Forwarding, the same-cycle write ahead of the queue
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
        if (write_valid_i && write_row_i == read_row_i && write_way_i == WayIndexWidth'(way)) begin
          forward_hit_q[way] <= 1'b1;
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
        if (write_valid_i && write_row_i == read_row_i && write_way_i == WayIndexWidth'(way)) begin
          forward_data_q[way] <= write_data_i;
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

// One bank of the open-order table with its write queue
//
// Each way sits in its own single-port RAM, so a write never needs the other ways of its row.
// Writes wait in a queue that keeps at most one entry per row and way, and the oldest entry
// drains into its RAM in any cycle the bank is not read. A read returns, a cycle later, the RAM
// row with every queued or same-cycle write to it laid over.
module ptr_ord_bank #(
    parameter  int unsigned Rows          = 128,
    parameter  int unsigned Ways          = 4,
    parameter  int unsigned Width         = 64,
    parameter  int unsigned QueueDepth    = 16,
    localparam int unsigned RowWidth      = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned WayIndexWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LevelWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                init_i,
    input logic [RowWidth-1:0] init_row_i,

    input  logic                           read_valid_i,
    input  logic [RowWidth-1:0]            read_row_i,
    output logic [    Ways-1:0][Width-1:0] read_data_o,

    input logic                     write_valid_i,
    input logic [     RowWidth-1:0] write_row_i,
    input logic [WayIndexWidth-1:0] write_way_i,
    input logic [        Width-1:0] write_data_i,

    output logic [LevelWidth-1:0] queue_level_o
);

  localparam int unsigned IndexWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;

  if ((QueueDepth & (QueueDepth - 1)) != 0) begin : g_bad_queue_depth
    $error("ptr_ord_bank needs a power-of-two queue depth");
  end

  typedef struct packed {
    logic [RowWidth-1:0]      row;
    logic [WayIndexWidth-1:0] way;
    logic [Width-1:0]         data;
  } queue_entry_t;

  // Write queue, a ring from head to tail
  queue_entry_t                  queue_q       [QueueDepth];
  logic         [QueueDepth-1:0] queue_valid_q;
  logic         [IndexWidth-1:0] head_q;
  logic         [IndexWidth-1:0] tail_q;
  logic         [LevelWidth-1:0] level_q;
  queue_entry_t                  head_entry;
  logic                          drain;

  assign head_entry = queue_q[head_q];
  assign drain = !init_i && !read_valid_i && queue_valid_q[head_q];

  // A write to a row and way already queued replaces that entry's data. When that entry drains
  // in the same cycle, the write is queued anew so that its data reaches the RAM.
  logic [QueueDepth-1:0] write_match;
  logic                  merge;
  logic                  push;

  always_comb begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      write_match[entry] = queue_valid_q[entry] && (queue_q[entry].row == write_row_i)
          && (queue_q[entry].way == write_way_i)
          && !(drain && (IndexWidth'(entry) == head_q));
    end
  end

  assign merge = write_valid_i && (write_match != '0);
  assign push  = write_valid_i && !merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      level_q       <= '0;
    end else begin
      if (drain) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      level_q <= level_q + LevelWidth'(push) - LevelWidth'(drain);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (merge && write_match[entry]) begin
        queue_q[entry].data <= write_data_i;
      end
    end
    if (push) begin
      queue_q[tail_q] <= '{row: write_row_i, way: write_way_i, data: write_data_i};
    end
  end

  assign queue_level_o = level_q;

  // Way RAMs, init first, then the read, then the queue head
  logic [Ways-1:0][Width-1:0] ram_rdata;

  for (genvar way = 0; way < Ways; way++) begin : g_way
    logic                ram_request;
    logic                ram_write;
    logic [RowWidth-1:0] ram_addr;
    logic [   Width-1:0] ram_wdata;

    always_comb begin
      ram_request = 1'b0;
      ram_write   = 1'b0;
      ram_addr    = read_row_i;
      ram_wdata   = '0;
      if (init_i) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_addr    = init_row_i;
      end else if (read_valid_i) begin
        ram_request = 1'b1;
      end else if (drain && (head_entry.way == WayIndexWidth'(way))) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_addr    = head_entry.row;
        ram_wdata   = head_entry.data;
      end
    end

    ptr_ram_1p #(
        .Depth(Rows),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_request),
        .we_i   (ram_write),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[way])
    );
  end

  // Forwarding. The queue holds one entry per row and way, and a same-cycle write is newer.
  logic [Ways-1:0]            forward_hit;
  logic [Ways-1:0][Width-1:0] forward_data;
  logic [Ways-1:0]            forward_hit_q;
  logic [Ways-1:0][Width-1:0] forward_data_q;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      forward_hit[way]  = 1'b0;
      forward_data[way] = '0;
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (queue_valid_q[entry] && (queue_q[entry].row == read_row_i)
            && (queue_q[entry].way == WayIndexWidth'(way))) begin
          forward_hit[way]  = 1'b1;
          forward_data[way] = forward_data[way] | queue_q[entry].data;
        end
      end
      if (write_valid_i && (write_row_i == read_row_i) && (write_way_i == WayIndexWidth'(way)))
      begin
        forward_hit[way]  = 1'b1;
        forward_data[way] = write_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_hit_q <= '0;
    end else if (read_valid_i) begin
      forward_hit_q <= forward_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      forward_data_q <= forward_data;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      read_data_o[way] = forward_hit_q[way] ? forward_data_q[way] : ram_rdata[way];
    end
  end

endmodule

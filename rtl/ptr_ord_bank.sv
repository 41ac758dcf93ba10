// One bank of the open-order table, in several copies with one shared write queue
//
// Each copy keeps every way in its own single-port RAM and is read by one user. A write is
// queued once, and every copy drains it through its own pointer in the cycles its RAM is not
// read, so the queue entry is freed when the slowest copy has written it. A read returns, a
// cycle later, the RAM row with the newest queued or same-cycle write of each way laid over.
module ptr_ord_bank #(
    parameter  int unsigned                    Rows          = 128,
    parameter  int unsigned                    Ways          = 4,
    parameter  int unsigned                    Width         = 64,
    parameter  int unsigned                    Copies        = 2,
    parameter  int unsigned                    WritePorts    = 2,
    parameter  int unsigned                    QueueDepth    = 16,
    // Each copy stores the slice of a write from its low bit, and reads the rest as zero
    parameter  logic        [Copies-1:0][31:0] SliceLow      = '0,
    parameter  logic        [Copies-1:0][31:0] SliceWidth    = {Copies{32'(Width)}},
    localparam int unsigned                    RowWidth      = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned                    WayIndexWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned                    LevelWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                init_i,
    input logic [RowWidth-1:0] init_row_i,

    input  logic [Copies-1:0]                          read_valid_i,
    input  logic [Copies-1:0][RowWidth-1:0]            read_row_i,
    output logic [Copies-1:0][    Ways-1:0][Width-1:0] read_data_o,

    input logic [WritePorts-1:0]                    write_valid_i,
    input logic [WritePorts-1:0][     RowWidth-1:0] write_row_i,
    input logic [WritePorts-1:0][WayIndexWidth-1:0] write_way_i,
    input logic [WritePorts-1:0][        Width-1:0] write_data_i,

    output logic [Copies-1:0][LevelWidth-1:0] queue_level_o
);

  localparam int unsigned IndexWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned PointerWidth = IndexWidth + 1;

  if ((QueueDepth & (QueueDepth - 1)) != 0) begin : g_bad_queue_depth
    $error("ptr_ord_bank needs a power-of-two queue depth");
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_bad_slice
    if (SliceLow[copy] + SliceWidth[copy] > Width || SliceWidth[copy] == 0) begin : g_check
      $error("ptr_ord_bank copy slice outside the write");
    end
  end

  typedef struct packed {
    logic [RowWidth-1:0]      row;
    logic [WayIndexWidth-1:0] way;
    logic [Width-1:0]         data;
  } queue_entry_t;

  // Shared payloads. An entry is pending for each copy that has not written it yet, and it is
  // live while no younger entry names the same row and way.
  queue_entry_t                                      queue_q    [QueueDepth];
  logic         [  QueueDepth-1:0][      Copies-1:0] pending_q;
  logic         [  QueueDepth-1:0]                   live_q;
  logic         [PointerWidth-1:0]                   tail_q;
  logic         [      Copies-1:0][PointerWidth-1:0] head_q;
  logic         [      Copies-1:0][  LevelWidth-1:0] level;
  logic         [      Copies-1:0]                   drain;
  queue_entry_t [      Copies-1:0]                   head_entry;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_drain
    assign level[copy] = LevelWidth'(tail_q - head_q[copy]);
    assign head_entry[copy] = queue_q[head_q[copy][IndexWidth-1:0]];
    assign drain[copy] = !init_i && !read_valid_i[copy] && (level[copy] != '0);
  end

  assign queue_level_o = level;

  // Pushes go behind the tail in port order
  logic [  WritePorts-1:0][IndexWidth-1:0] push_index;
  logic [PointerWidth-1:0]                 push_count;

  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < WritePorts; port++) begin
      push_index[port] = IndexWidth'(tail_q + push_count);
      push_count = push_count + PointerWidth'(write_valid_i[port]);
    end
  end

  // An entry superseded by a push of the same row and way is no longer laid over reads
  logic [QueueDepth-1:0] supersede;

  always_comb begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      supersede[entry] = 1'b0;
      for (int unsigned port = 0; port < WritePorts; port++) begin
        if (write_valid_i[port] && (queue_q[entry].row == write_row_i[port])
            && (queue_q[entry].way == write_way_i[port])) begin
          supersede[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      live_q    <= '0;
      tail_q    <= '0;
      head_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (supersede[entry]) begin
          live_q[entry] <= 1'b0;
        end
      end
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        if (drain[copy]) begin
          pending_q[head_q[copy][IndexWidth-1:0]][copy] <= 1'b0;
          head_q[copy] <= head_q[copy] + 1'b1;
        end
      end
      for (int unsigned port = 0; port < WritePorts; port++) begin
        if (write_valid_i[port]) begin
          pending_q[push_index[port]] <= '1;
          live_q[push_index[port]]    <= 1'b1;
        end
      end
      tail_q <= tail_q + push_count;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < WritePorts; port++) begin
      if (write_valid_i[port]) begin
        queue_q[push_index[port]] <= '{
            row: write_row_i[port],
            way: write_way_i[port],
            data: write_data_i[port]
        };
      end
    end
  end

  // Copies, each way in its own RAM: init first, then the read, then the queue head
  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    localparam int unsigned Low = SliceLow[copy];
    localparam int unsigned StoreWidth = SliceWidth[copy];

    logic [Ways-1:0][StoreWidth-1:0] ram_rdata;
    logic [Ways-1:0]                 forward_hit;
    logic [Ways-1:0][     Width-1:0] forward_data;
    logic [Ways-1:0]                 forward_hit_q;
    logic [Ways-1:0][     Width-1:0] forward_data_q;

    for (genvar way = 0; way < Ways; way++) begin : g_way
      logic                  ram_request;
      logic                  ram_write;
      logic [  RowWidth-1:0] ram_addr;
      logic [StoreWidth-1:0] ram_wdata;

      always_comb begin
        ram_request = 1'b0;
        ram_write   = 1'b0;
        ram_addr    = read_row_i[copy];
        ram_wdata   = '0;
        if (init_i) begin
          ram_request = 1'b1;
          ram_write   = 1'b1;
          ram_addr    = init_row_i;
        end else if (read_valid_i[copy]) begin
          ram_request = 1'b1;
        end else if (drain[copy] && (head_entry[copy].way == WayIndexWidth'(way))) begin
          ram_request = 1'b1;
          ram_write   = 1'b1;
          ram_addr    = head_entry[copy].row;
          ram_wdata   = head_entry[copy].data[Low+:StoreWidth];
        end
      end

      ptr_ram_1p #(
          .Depth(Rows),
          .Width(StoreWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_request),
          .we_i   (ram_write),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata[way])
      );
    end

    // Live entries are unique per row and way, and a same-cycle write is newer still
    always_comb begin
      for (int unsigned way = 0; way < Ways; way++) begin
        forward_hit[way]  = 1'b0;
        forward_data[way] = '0;
        for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
          if ((pending_q[entry] != '0) && live_q[entry]
              && (queue_q[entry].row == read_row_i[copy])
              && (queue_q[entry].way == WayIndexWidth'(way))) begin
            forward_hit[way]  = 1'b1;
            forward_data[way] = forward_data[way] | queue_q[entry].data;
          end
        end
        for (int unsigned port = 0; port < WritePorts; port++) begin
          if (write_valid_i[port] && (write_row_i[port] == read_row_i[copy])
              && (write_way_i[port] == WayIndexWidth'(way))) begin
            forward_hit[way]  = 1'b1;
            forward_data[way] = write_data_i[port];
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_hit_q <= '0;
      end else if (read_valid_i[copy]) begin
        forward_hit_q <= forward_hit;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_valid_i[copy]) begin
        forward_data_q <= forward_data;
      end
    end

    always_comb begin
      for (int unsigned way = 0; way < Ways; way++) begin
        read_data_o[copy][way] = forward_hit_q[way] ? forward_data_q[way]
            : Width'(ram_rdata[way]) << Low;
      end
    end
  end

endmodule

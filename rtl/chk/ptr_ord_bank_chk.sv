// Assertions for one open-order bank and its shared write queue
module ptr_ord_bank_chk #(
    parameter  int unsigned Ways          = 4,
    parameter  int unsigned Width         = 64,
    parameter  int unsigned Copies        = 2,
    parameter  int unsigned WritePorts    = 2,
    parameter  int unsigned QueueDepth    = 16,
    parameter  int unsigned RowWidth      = 8,
    localparam int unsigned WayIndexWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LevelWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                init_i,
    input logic [    Copies-1:0]                               read_valid_i,
    input logic [    Copies-1:0][         Ways-1:0][Width-1:0] read_data_o,
    input logic [WritePorts-1:0]                               write_valid_i,
    input logic [WritePorts-1:0][     RowWidth-1:0]            write_row_i,
    input logic [WritePorts-1:0][WayIndexWidth-1:0]            write_way_i,
    input logic [    Copies-1:0]                               drain,
    input logic [    Copies-1:0][   LevelWidth-1:0]            level
);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_i |-> read_valid_i == '0 && write_valid_i == '0)
  else $error("bank read or written during init");

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain[copy] |-> !read_valid_i[copy] && !init_i)
    else $error("copy %0d drained in a read cycle", copy);

    // The hold keeps every copy inside the queue, so no push overwrites a pending entry
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level[copy]) <= QueueDepth)
    else $error("copy %0d queue level past the queue depth", copy);

    assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i[copy] |=> !$isunknown(
        read_data_o[copy]
    ))
    else $error("copy %0d read data unknown", copy);
  end

  // Writes of one cycle never name the same row and way, so live entries stay unique
  for (genvar first = 0; first < WritePorts; first++) begin : g_port
    for (genvar second = first + 1; second < WritePorts; second++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          write_valid_i[first] && write_valid_i[second] |->
          write_row_i[first] != write_row_i[second] || write_way_i[first] != write_way_i[second])
      else $error("two writes to one row and way in a cycle");
    end
  end

endmodule

bind ptr_ord_bank ptr_ord_bank_chk #(
    .Ways      (Ways),
    .Width     (Width),
    .Copies    (Copies),
    .WritePorts(WritePorts),
    .QueueDepth(QueueDepth),
    .RowWidth  (RowWidth)
) u_ord_bank_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_i       (init_i),
    .read_valid_i (read_valid_i),
    .read_data_o  (read_data_o),
    .write_valid_i(write_valid_i),
    .write_row_i  (write_row_i),
    .write_way_i  (write_way_i),
    .drain        (drain),
    .level        (level)
);

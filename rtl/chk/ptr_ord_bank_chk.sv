// Assertions for one open-order bank and its write queue
module ptr_ord_bank_chk #(
    parameter  int unsigned Ways       = 4,
    parameter  int unsigned Width      = 64,
    parameter  int unsigned QueueDepth = 16,
    localparam int unsigned LevelWidth = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             init_i,
    input logic                             read_valid_i,
    input logic [      Ways-1:0][Width-1:0] read_data_o,
    input logic                             write_valid_i,
    input logic                             drain,
    input logic                             push,
    input logic                             merge,
    input logic [QueueDepth-1:0]            queue_valid_q,
    input logic [QueueDepth-1:0]            write_match,
    input logic [LevelWidth-1:0]            level_q
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !read_valid_i && !write_valid_i)
  else $error("bank read or written during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !read_valid_i && !init_i)
  else $error("queue drained in a read cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_q) == $countones(queue_valid_q))
  else $error("queue level out of step with its entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> 32'(level_q) < QueueDepth || drain)
  else $error("write pushed into a full queue");

  // Each row and way has one entry at most, so a write merges into one
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge |-> $onehot(write_match))
  else $error("write matches several queue entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |=> !$isunknown(read_data_o))
  else $error("read data unknown");

endmodule

bind ptr_ord_bank ptr_ord_bank_chk #(
    .Ways      (Ways),
    .Width     (Width),
    .QueueDepth(QueueDepth)
) u_ord_bank_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_i       (init_i),
    .read_valid_i (read_valid_i),
    .read_data_o  (read_data_o),
    .write_valid_i(write_valid_i),
    .drain        (drain),
    .push         (push),
    .merge        (merge),
    .queue_valid_q(queue_valid_q),
    .write_match  (write_match),
    .level_q      (level_q)
);

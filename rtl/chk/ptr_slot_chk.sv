// Assertions for the slot table banks
module ptr_slot_chk #(
    parameter  int unsigned QueueDepth = 8,
    localparam int unsigned LevelWidth = $clog2(QueueDepth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  read_valid_i,
    input logic [LevelWidth-1:0] push_count,
    input logic                  drain,
    input logic [LevelWidth-1:0] level_q
);

  // The ingress hold keeps every queue from overflowing
  queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(level_q) + 32'(push_count) - 32'(drain) <= QueueDepth);

  queue_level_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_q) <= QueueDepth);

  // Drain only in cycles without a read
  queue_drain_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !read_valid_i);

  queue_drains_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_valid_i && level_q != '0 |-> drain);

endmodule

bind ptr_slot_bank ptr_slot_chk #(.QueueDepth(QueueDepth)) ptr_slot_chk_i (.*);

// Assertions of the account fence
module ptr_fence_chk
  import ptr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic trigger,
    input logic match_any,
    input logic [23:0] slot_free
);

  // A new fence always finds a slot
  slot_available_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger && !match_any |-> |slot_free);

endmodule

bind ptr_fence ptr_fence_chk u_ptr_fence_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .trigger  (trigger),
    .match_any(match_any),
    .slot_free(slot_free)
);

// Assertions for the headroom returns of the slot table
module ptr_slot_return_chk
  import ptr_slot_pkg::*;
#(
    parameter int unsigned ReturnDepth = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input loop_credit_t [ReturnDepth-1:0] return_q,
    // Only the valid flag of the new return is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_credit_t                   return_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           return_issue
);

  // A returned charge is never dropped
  return_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_new.valid && return_q[0].valid && return_q[1].valid |-> return_issue);

endmodule

bind ptr_slot_return ptr_slot_return_chk #(.ReturnDepth(ReturnDepth)) ptr_slot_return_chk_i (.*);

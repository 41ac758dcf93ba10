// Assertions for the headroom returns of the slot table
module ptr_slot_return_chk
  import ptr_slot_pkg::*;
#(
    parameter int unsigned ReturnDepth = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input loop_credit_t [ReturnDepth-1:0] return_q,
    input loop_credit_t [ReturnDepth+1:0] return_list,
    input logic         [            1:0] return_taken
);

  // A returned charge is never dropped
  return_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_list[ReturnDepth].valid |-> return_taken != 2'd0);

  // Waiting returns fill the queue from its head
  for (genvar index = 1; index < ReturnDepth; index++) begin : g_packed
    return_packed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        return_q[index].valid |-> return_q[index-1].valid);
  end

endmodule

bind ptr_slot_return ptr_slot_return_chk #(.ReturnDepth(ReturnDepth)) ptr_slot_return_chk_i (.*);

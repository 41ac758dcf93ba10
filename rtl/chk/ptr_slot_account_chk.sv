// Assertions for the account limits of the slot table
module ptr_slot_account_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the kind of the update and the valid flag of the credit are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t ing_account_update_s1_i,
    input loop_credit_t account_loop_credit_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_busy_q,
    input logic slot_account_read_s1_i,
    input logic gross_read_s1
);

  // The ingress pops no update before the tables are cleared
  no_update_in_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_q |-> ing_account_update_s1_i.kind != UpdAccount);

  no_read_in_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !slot_account_read_s1_i);

  // Every account update gives its credit three edges later, and nothing else does
  credit_follows_update_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gross_read_s1 |-> ##3 account_loop_credit_o.valid);

  credit_has_update_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) account_loop_credit_o.valid |-> $past(
      gross_read_s1, 3
  ));

endmodule

bind ptr_slot_account ptr_slot_account_chk ptr_slot_account_chk_i (.*);

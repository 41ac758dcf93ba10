// Assertions for the account limits of the slot table
module ptr_slot_account_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the kind of the update is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t ing_account_update_s1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic held_valid_q,
    input logic init_busy_q,
    input logic write_ready,
    input logic slot_account_read_s1_i
);

  // The ingress pops no update while one is held
  held_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_account_update_s1_i.kind == UpdAccount |-> !held_valid_q);

  // A held update is written within a few cycles, because the header copy
  // leaves each bank free in most cycles
  held_drains_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q && !init_busy_q |-> ##[0:16] write_ready);

  no_read_in_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !slot_account_read_s1_i);

endmodule

bind ptr_slot_account ptr_slot_account_chk ptr_slot_account_chk_i (.*);

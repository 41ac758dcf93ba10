// Assertions of the throttle
module ptr_thr_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic init_busy_q,
    input logic thr_init_done_o,
    input logic thr_acct_reject_s4_o,
    input logic eligible_s4,
    input logic take_s4,
    input logic rate_write,
    input logic state_write,
    input beat_t ing_thr_beat_s1_i,
    input update_t ing_thr_update_s1_i
);

  // Only the control fields of the beat and update are checked here
  logic unused_inputs;

  assign unused_inputs = ^{ing_thr_beat_s1_i, ing_thr_update_s1_i};

  // Init
  init_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) thr_init_done_o |=> thr_init_done_o);

  init_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_q |-> !ing_thr_beat_s1_i.valid && ing_thr_update_s1_i.kind == UpdNone);

  init_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_q |-> rate_write && state_write);

  // A verdict only for an eligible message, and never both outcomes
  reject_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    thr_acct_reject_s4_o |-> eligible_s4 && !take_s4);

  take_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_s4 |-> eligible_s4);

endmodule

bind ptr_thr ptr_thr_chk u_ptr_thr_chk (.*);

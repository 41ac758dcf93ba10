// Assertions for the account records and the select stage
module ptr_acct_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_busy_q,
    input logic                     acct_init_done_o,
    input logic                     header_read_s1,
    input logic                     update_valid_s1,
    input logic                     pending_valid_q,
    input logic                     acct_ing_update_ready_o,
    input logic                     select_valid_s5,
    input logic     [LaneCount-1:0] entry_valid_s5,
    input verdict_t                 acct_dec_verdict_s6_o
);

  // Init and updates
  assert property (@(posedge clk_i) disable iff (!rst_ni) acct_init_done_o |=> acct_init_done_o)
  else $error("init done fell outside reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !header_read_s1)
  else $error("header read during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !update_valid_s1)
  else $error("account update during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q |-> !update_valid_s1)
  else $error("account update while a write is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !acct_ing_update_ready_o |=> !update_valid_s1)
  else $error("account update taken while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q && !header_read_s1 |=>
      !pending_valid_q)
  else $error("pending write not drained in a free cycle");

  // Verdict
  assert property (@(posedge clk_i) disable iff (!rst_ni) acct_dec_verdict_s6_o.valid == $past(
      select_valid_s5
  ))
  else $error("verdict valid out of step with the beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_valid_s5 |=> (acct_dec_verdict_s6_o.entry_reject & ~$past(
      entry_valid_s5
  )) == '0)
  else $error("entry rejected on a lane without an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_dec_verdict_s6_o.valid && acct_dec_verdict_s6_o.msg_reason != RsnNone |->
      acct_dec_verdict_s6_o.entry_reject == '0)
  else $error("entries judged in a message rejected at message level");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_dec_verdict_s6_o.valid |-> !$isunknown(
      acct_dec_verdict_s6_o
  ))
  else $error("verdict unknown");

endmodule

bind ptr_acct ptr_acct_chk u_acct_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .init_busy_q            (init_busy_q),
    .acct_init_done_o       (acct_init_done_o),
    .header_read_s1         (header_read_s1),
    .update_valid_s1        (update_valid_s1),
    .pending_valid_q        (pending_valid_q),
    .acct_ing_update_ready_o(acct_ing_update_ready_o),
    .select_valid_s5        (select_valid_s5),
    .entry_valid_s5         (select_in_s5.entry_valid),
    .acct_dec_verdict_s6_o  (acct_dec_verdict_s6_o)
);

// Assertions for the decision unit
module ptr_dec_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    localparam int unsigned CreditWidth = $clog2(EgressDepth) + 2,
    parameter int unsigned NoticeQueueDepth = 32,
    localparam int unsigned NoticeCountWidth = $clog2(NoticeQueueDepth + 1)
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input beat_t                                              top_dec_beat_s6_i,
    input verdict_t                                           acct_dec_verdict_s6_i,
    input logic                                               egr_tvalid_o,
    input logic                                               egr_tready_i,
    input logic     [       DataWidth-1:0]                    egr_tdata_o,
    input logic     [       KeepWidth-1:0]                    egr_tkeep_o,
    input logic                                               egr_tlast_o,
    input logic                                               egr_tuser_o,
    input logic                                               ntc_tvalid_o,
    input logic                                               ntc_tready_i,
    input logic     [     NoticeWidth-1:0]                    ntc_tdata_o,
    input logic     [   NoticeWidth/8-1:0]                    ntc_tkeep_o,
    input logic                                               ntc_tlast_o,
    input logic     [       StatCount-1:0][StatStepWidth-1:0] dec_aud_stat_o,
    input logic                                               dec_aud_valid_o,
    input logic                                               open_q,
    input logic                                               dead_q,
    input logic                                               ends,
    input logic                                               cut_now,
    input logic                                               release_now,
    input logic                                               bypass_valid,
    input logic                                               held_open_q,
    input logic     [     CreditWidth-1:0]                    credit_q,
    input logic     [NoticeCountWidth-1:0]                    notice_count_q
);

  // Lint without assertions enabled sees no reader for most fields of these, and the checker
  // reads only a few fields of each anyway
  // verilator lint_off UNUSEDSIGNAL
  beat_t    beat;
  verdict_t verdict;
  logic [StatCount-1:0][StatStepWidth-1:0] stat;
  // verilator lint_on UNUSEDSIGNAL

  assign beat = top_dec_beat_s6_i;
  assign verdict = acct_dec_verdict_s6_i;
  assign stat = dec_aud_stat_o;

  // Cycle 6 inputs
  verdict_with_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict.valid == beat.valid);

  first_when_closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat.valid && beat.first && !beat.inject |-> !open_q);

  // A mass cancel is injected only outside a message or among the discarded beats of a dropped one
  inject_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat.valid && beat.inject |-> beat.first && beat.last);

  inject_past_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat.valid && beat.inject && open_q |-> dead_q);

  inject_keeps_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat.valid && beat.inject && open_q |=> open_q);

  // Entry reasons are stored as nibbles, so only the entry codes are allowed
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    entry_reason_code_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat.valid && verdict.entry_reject[lane] && beat.entry_valid[lane]
        |-> verdict.entry_reason[lane] inside {[RsnInstrument : RsnGross], RsnSide, RsnReference});
  end

  // Egress stream
  egr_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      egr_tvalid_o && !egr_tready_i |=> egr_tvalid_o);

  egr_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) egr_tvalid_o && !egr_tready_i |=> $stable(
      {egr_tdata_o, egr_tkeep_o, egr_tlast_o, egr_tuser_o}
  ));

  egr_user_with_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) egr_tvalid_o && egr_tuser_o |-> egr_tlast_o);

  egr_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) egr_tvalid_o |-> !$isunknown(
      {egr_tdata_o, egr_tkeep_o, egr_tlast_o, egr_tuser_o}
  ));

  // Notice stream
  ntc_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ntc_tvalid_o && !ntc_tready_i |=> ntc_tvalid_o);

  ntc_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ntc_tvalid_o && !ntc_tready_i |=> $stable(
      {ntc_tdata_o, ntc_tkeep_o, ntc_tlast_o}
  ));

  ntc_first_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ntc_tvalid_o |-> ntc_tkeep_o[0]);

  // Held messages and cuts
  release_closes_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_now |-> ends && !cut_now);

  bypass_only_on_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_valid |-> release_now);

  held_only_while_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_open_q |-> open_q);

  // Credits keep the buffers from overflowing
  credit_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) < EgressDepth);

  notice_count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(notice_count_q) <= NoticeQueueDepth);

  // One audit record per message
  record_per_message_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_aud_valid_o == ends);

  // Statistics
  outcome_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stat[StatMsgIn] != '0) == $onehot(
      {stat[StatMsgPassed] != '0, stat[StatMsgDropped] != '0, stat[StatMsgAborted] != '0}
  ));

endmodule

bind ptr_dec ptr_dec_chk #(
    .NoticeQueueDepth(NoticeQueueDepth)
) u_ptr_dec_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .top_dec_beat_s6_i    (top_dec_beat_s6_i),
    .acct_dec_verdict_s6_i(acct_dec_verdict_s6_i),
    .egr_tvalid_o         (egr_tvalid_o),
    .egr_tready_i         (egr_tready_i),
    .egr_tdata_o          (egr_tdata_o),
    .egr_tkeep_o          (egr_tkeep_o),
    .egr_tlast_o          (egr_tlast_o),
    .egr_tuser_o          (egr_tuser_o),
    .ntc_tvalid_o         (ntc_tvalid_o),
    .ntc_tready_i         (ntc_tready_i),
    .ntc_tdata_o          (ntc_tdata_o),
    .ntc_tkeep_o          (ntc_tkeep_o),
    .ntc_tlast_o          (ntc_tlast_o),
    .dec_aud_stat_o       (dec_aud_stat_o),
    .dec_aud_valid_o      (dec_aud_valid_o),
    .open_q               (open_q),
    .dead_q               (dead_q),
    .ends                 (ends),
    .cut_now              (cut_now),
    .release_now          (release_now),
    .bypass_valid         (bypass_valid),
    .held_open_q          (held_open_q),
    .credit_q             (credit_q),
    .notice_count_q       (notice_count_q)
);

// Framer handshake and beat invariants
module ptr_ing_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 ing_tvalid_i,
    input logic                 ing_tready_o,
    input logic [DataWidth-1:0] ing_tdata_i,
    input logic [KeepWidth-1:0] ing_tkeep_i,
    input logic                 ing_tlast_i,

    input logic top_ing_init_done_i,
    input logic top_ing_hold_i,

    input logic    csr_ing_update_valid_i,
    input update_t csr_ing_update_i,
    input logic    ing_csr_update_pop_o,
    input logic    ref_ing_update_ready_i,
    input logic    acct_ing_update_ready_i,

    input logic kill_ing_inject_valid_i,
    input logic ing_kill_inject_ready_o,
    input logic kill_ing_abort_i,
    input logic ing_kill_open_o,

    input beat_t   ing_beat_s1_o,
    input update_t ing_update_s1_o,
    input logic    ing_stat_frame_error_o,
    input logic    ing_stat_stall_o,

    input logic open_q,
    input logic ended_q
);

  // Only the control fields of the beat are checked here
  logic unused_beat;

  assign unused_beat = ^ing_beat_s1_o;

  logic                         reset_active;
  logic [DataWidth+KeepWidth:0] ingress_payload;
  logic                         accept;
  logic                         inject_fire;
  logic                         abort_open;

  assign reset_active = !rst_ni;
  assign ingress_payload = {ing_tdata_i, ing_tkeep_i, ing_tlast_i};
  assign accept = ing_tvalid_i && ing_tready_o;
  assign inject_fire = kill_ing_inject_valid_i && ing_kill_inject_ready_o;
  assign abort_open = kill_ing_abort_i && ing_kill_open_o;

  // Ingress handshake
  ingress_hold_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_tvalid_i && !ing_tready_o |=> ing_tvalid_i && $stable(
      ingress_payload
  ));

  ready_init_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !top_ing_init_done_i |=> !ing_tready_o);

  ready_hold_a :
  assert property (@(posedge clk_i) disable iff (reset_active) top_ing_hold_i |=> !ing_tready_o);

  // Kill unit handshakes
  inject_ready_low_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_kill_inject_ready_o |-> !ing_tready_o && !ing_kill_open_o);

  // The kill unit may drop a request before its slot, and then the slot injects nothing
  inject_whole_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ##1 (ing_beat_s1_o.valid && ing_beat_s1_o.inject) == $past(
      inject_fire
  ));

  kill_open_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_kill_open_o == (open_q && !ended_q));

  // Update markers
  pop_between_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_csr_update_pop_o |-> ing_tready_o && !open_q && csr_ing_update_valid_i
        && ref_ing_update_ready_i && acct_ing_update_ready_i);

  pop_taken_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_csr_update_pop_o |=> ing_update_s1_o == $past(
      csr_ing_update_i
  ));

  pop_none_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !ing_csr_update_pop_o |=> ing_update_s1_o.kind == UpdNone);

  // Beat production
  beat_accept_a :
  assert property (@(posedge clk_i) disable iff (reset_active) accept |=> ing_beat_s1_o.valid);

  beat_source_a :
  assert property (@(posedge clk_i) disable iff (reset_active) ##1 ing_beat_s1_o.valid |-> $past(
      accept || inject_fire || abort_open
  ));

  inject_alone_a :
  assert property (@(posedge clk_i) disable iff (reset_active) !(accept && inject_fire));

  // Beat fields
  first_fields_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.first |-> ing_beat_s1_o.index == '0
        && !ing_beat_s1_o.discard);

  discard_fields_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.discard |-> !ing_beat_s1_o.frame_error
        && ing_beat_s1_o.entry_valid == '0);

  // Only a received beat that reveals a kill abort keeps its entries with the error flag
  error_entries_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.frame_error && ing_beat_s1_o.entry_valid != '0
        |-> !ing_stat_frame_error_o && $past(
      abort_open && accept
  ));

  header_lane_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.first |-> !ing_beat_s1_o.entry_valid[0]);

  inject_fields_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.inject |-> ing_beat_s1_o.first
        && ing_beat_s1_o.last && ing_beat_s1_o.msg_reason == RsnNone
        && ing_beat_s1_o.msg.header.msg_type == MsgMassCancel
        && ing_beat_s1_o.msg.header.flags == HeaderFlagInjected);

  // Running message tag
  logic [MsgTagWidth-1:0] tag_next_q;
  logic                   tag_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_next_q <= '0;
      tag_seen_q <= 1'b0;
    end else if (ing_beat_s1_o.valid && ing_beat_s1_o.first) begin
      tag_next_q <= ing_beat_s1_o.msg.tag + MsgTagWidth'(1);
      tag_seen_q <= 1'b1;
    end
  end

  tag_step_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_beat_s1_o.valid && ing_beat_s1_o.first && tag_seen_q |->
        ing_beat_s1_o.msg.tag == tag_next_q);

  // Statistics
  // The previous edge must have been out of reset too, because the statistics
  // flop is still held at that edge while the ports already show a stall.
  stall_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    $past(rst_ni) |-> ing_stat_stall_o == $past(ing_tvalid_i && !ing_tready_o));

  frame_error_stat_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ing_stat_frame_error_o |-> ing_beat_s1_o.valid && ing_beat_s1_o.frame_error);

endmodule

bind ptr_ing ptr_ing_chk u_ptr_ing_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ing_tvalid_i           (ing_tvalid_i),
    .ing_tready_o           (ing_tready_o),
    .ing_tdata_i            (ing_tdata_i),
    .ing_tkeep_i            (ing_tkeep_i),
    .ing_tlast_i            (ing_tlast_i),
    .top_ing_init_done_i    (top_ing_init_done_i),
    .top_ing_hold_i         (top_ing_hold_i),
    .csr_ing_update_valid_i (csr_ing_update_valid_i),
    .csr_ing_update_i       (csr_ing_update_i),
    .ing_csr_update_pop_o   (ing_csr_update_pop_o),
    .ref_ing_update_ready_i (ref_ing_update_ready_i),
    .acct_ing_update_ready_i(acct_ing_update_ready_i),
    .kill_ing_inject_valid_i(kill_ing_inject_valid_i),
    .ing_kill_inject_ready_o(ing_kill_inject_ready_o),
    .kill_ing_abort_i       (kill_ing_abort_i),
    .ing_kill_open_o        (ing_kill_open_o),
    .ing_beat_s1_o          (ing_beat_s1_o),
    .ing_update_s1_o        (ing_update_s1_o),
    .ing_stat_frame_error_o (ing_stat_frame_error_o),
    .ing_stat_stall_o       (ing_stat_stall_o),
    .open_q                 (open_q),
    .ended_q                (ended_q)
);

// Decision, egress buffer and reject notices
//
// Every beat arrives in cycle 6 with its verdict, and we decide there whether it is sent, held,
// dropped or ends its message with the abort flag. Sendable beats go into the egress buffer in
// ingress order, and the head leaves once due: a neutralize beat six cycles after it was
// written, a held beat when its message's last verdict passes. A drop always removes the newest
// message, so it is a cut of the buffer tail.
module ptr_dec
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input logic     top_dec_accept_i,
    input logic     top_dec_valid_s1_i,
    input beat_t    top_dec_beat_s5_i,
    input beat_t    top_dec_beat_s6_i,
    input verdict_t acct_dec_verdict_s6_i,

    output logic                 egr_tvalid_o,
    input  logic                 egr_tready_i,
    output logic [DataWidth-1:0] egr_tdata_o,
    output logic [KeepWidth-1:0] egr_tkeep_o,
    output logic                 egr_tlast_o,
    output logic                 egr_tuser_o,

    output logic                     ntc_tvalid_o,
    input  logic                     ntc_tready_i,
    output logic [  NoticeWidth-1:0] ntc_tdata_o,
    output logic [NoticeWidth/8-1:0] ntc_tkeep_o,
    output logic                     ntc_tlast_o,

    output logic dec_ing_hold_o,
    output logic dec_ing_egress_full_o,

    output logic                                                          dec_aud_valid_o,
    output logic [AuditRecordBeats*AuditDataWidth-1:0]                    dec_aud_record_o,
    output logic [                      StatCount-1:0][StatStepWidth-1:0] dec_aud_stat_o,
    output logic [                  StatStepWidth-1:0]                    dec_aud_reference_o
);

  localparam int unsigned DueStages = LatencyNeutralize - (StageSelect + 1);
  localparam int unsigned LateDropAge = LatencyNeutralize - (StageSelect + 1);
  localparam int unsigned AgeWidth = $clog2(LateDropAge + 2);
  localparam int unsigned PosWidth = $clog2(EgressDepth) + 1;
  localparam int unsigned CreditWidth = $clog2(EgressDepth) + 2;
  localparam int unsigned NoticeQueueDepth = 32;
  localparam int unsigned NoticeHoldLevel = 24;
  localparam int unsigned NoticeCountWidth = $clog2(NoticeQueueDepth + 1);
  localparam int unsigned JudgedWidth = $clog2(MaxEntries + 1);
  localparam int unsigned ReasonSetWidth = 16;
  localparam int unsigned RewriteOffset = 96;
  localparam int unsigned RewriteWidth = 32;

  if (LatencyRelease != StageSelect + 1) begin : g_bad_release
    $error("ptr_dec releases a held message in cycle 6, so LatencyRelease must be 6");
  end

  typedef struct packed {
    logic held;
    logic user;
    logic last;
    logic [KeepWidth-1:0] keep;
    logic [DataWidth-1:0] data;
  } egr_entry_t;

  // One written or dropped beat on its way to the due edge
  typedef struct packed {
    logic valid;
    logic push;
    logic [PosWidth-1:0] pos;
    logic neutral;
    logic drop;
    logic current;
  } due_entry_t;

  beat_t    beat;
  verdict_t verdict;

  assign beat = top_dec_beat_s6_i;
  assign verdict = acct_dec_verdict_s6_i;

  // Message state
  logic                         open_q;
  acct_mode_e                   mode_q;
  logic                         dead_q;
  reason_e                      msg_reason_q;
  logic                         entry_rejected_q;
  logic                         neutralized_q;
  logic       [   AgeWidth-1:0] age_q;
  logic       [   PosWidth-1:0] start_pos_q;
  logic                         held_open_q;
  logic       [CreditWidth-1:0] held_beats_q;

  // Beat classes
  logic                         message_beat;
  logic                         state_beat;
  logic                         shape_error;
  acct_mode_e                   mode;
  logic                         reject_mode;
  reason_e                      beat_reason;
  logic                         is_order;
  logic       [  LaneCount-1:0] lane_reject;
  logic                         judged;
  logic                         order_reject;
  logic                         entry_reject;
  logic       [   AgeWidth-1:0] age;
  logic                         late_ok;

  assign message_beat = beat.valid && (beat.first || open_q);

  // An injected mass cancel can arrive among the discarded beats of a message rejected at its
  // header, which stays open until its tlast. The mass cancel is judged as a message of its own
  // and leaves the open message's state alone, so that message still ends with its notice.
  assign state_beat = message_beat && !beat.inject;

  // A message with a type or count error is never held, whatever its account's mode, so that
  // its beats leave the egress count at t + L as the framer's other discards do. A header LENGTH
  // without the error flag is a count error.
  assign shape_error = (beat.msg_reason == RsnType)
      || (beat.msg_reason == RsnLength && !beat.frame_error);
  assign mode = beat.first ? (shape_error ? ModeNeutralize : verdict.mode) : mode_q;
  assign reject_mode = mode == ModeRejectMessage;
  assign is_order = (beat.msg.header.msg_type == MsgNewOrder)
      || (beat.msg.header.msg_type == MsgReplace);
  assign lane_reject = verdict.entry_reject & beat.entry_valid;
  assign age = beat.first ? '0 : age_q;
  assign late_ok = age <= AgeWidth'(LateDropAge);

  // Message reason of this beat, the lower code is the earlier check
  always_comb begin
    if (beat.msg_reason == RsnNone) begin
      beat_reason = verdict.msg_reason;
    end else if (verdict.msg_reason == RsnNone || beat.msg_reason < verdict.msg_reason) begin
      beat_reason = beat.msg_reason;
    end else begin
      beat_reason = verdict.msg_reason;
    end
    if (beat.frame_error && beat_reason == RsnNone) begin
      beat_reason = RsnLength;
    end
  end

  assign judged = message_beat && (beat_reason == RsnNone)
      && (beat.first || msg_reason_q == RsnNone);
  assign order_reject = judged && is_order && (lane_reject != '0);
  assign entry_reject = judged && (lane_reject != '0);

  // Decision
  logic    dead_d;
  logic    abort_now;
  logic    cut_now;
  logic    ends;
  logic    push_now;
  logic    release_now;
  reason_e msg_reason_d;

  always_comb begin
    dead_d = beat.first ? 1'b0 : dead_q;
    msg_reason_d = beat.first ? RsnNone : msg_reason_q;
    abort_now = 1'b0;
    if (message_beat) begin
      if (beat_reason != RsnNone && msg_reason_d == RsnNone) begin
        msg_reason_d = beat_reason;
      end
      if (!dead_d) begin
        if (beat_reason != RsnNone || order_reject) begin
          if (beat.first || reject_mode || late_ok) begin
            dead_d = 1'b1;
          end else begin
            abort_now = 1'b1;
          end
        end else if (reject_mode && entry_reject) begin
          dead_d = 1'b1;
        end
      end
    end
  end

  assign ends = message_beat && (beat.last || beat.frame_error || abort_now);
  assign cut_now = message_beat && !beat.first && !dead_q && dead_d;
  assign push_now = message_beat && !dead_d && !beat.discard;
  assign release_now = push_now && ends && reject_mode;

  // Egress entry of this beat, rejected quote entries lose their quantities
  egr_entry_t beat_entry;
  logic       rewrite_any;

  always_comb begin
    beat_entry.held = reject_mode;
    beat_entry.user = abort_now;
    beat_entry.last = beat.last || abort_now;
    beat_entry.keep = beat.keep;
    beat_entry.data = beat.data;
    if (!abort_now) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (lane_reject[lane]) begin
          beat_entry.data[lane*LaneWidth+RewriteOffset+:RewriteWidth] = '0;
        end
      end
    end
  end

  assign rewrite_any = push_now && !abort_now && (lane_reject != '0);

  // Egress buffer
  egr_entry_t                head_entry;
  logic                      head_valid;
  logic       [PosWidth-1:0] head_pos;
  logic       [PosWidth-1:0] tail_pos;
  logic                      unused_next_valid;
  logic                      next_from_push;
  egr_entry_t                next_entry;
  logic                      buf_empty;
  logic                      buf_empty_next;
  logic                      buf_push;
  logic                      buf_pop;
  logic                      bypass_valid;
  logic                      head_due;
  logic                      head_cut;
  logic                      head_send;

  ptr_dec_buf #(
      .Width($bits(egr_entry_t)),
      .Depth(EgressDepth)
  ) u_egress_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (buf_push),
      .push_data_i     (beat_entry),
      .cut_i           (cut_now),
      .cut_pos_i       (start_pos_q),
      .head_valid_o    (head_valid),
      .head_data_o     (head_entry),
      .head_pos_o      (head_pos),
      .pop_i           (buf_pop),
      .next_valid_o    (unused_next_valid),
      .next_from_push_o(next_from_push),
      .next_data_o     (next_entry),
      .tail_pos_o      (tail_pos),
      .empty_o         (buf_empty),
      .empty_next_o    (buf_empty_next)
  );

  // Due boundary, every neutralize beat below due_pos has reached its due edge
  due_entry_t [DueStages-1:0] due_q;
  due_entry_t                 due_in;
  logic       [ PosWidth-1:0] due_pos_q;
  logic       [ PosWidth-1:0] due_pos;
  logic       [ PosWidth-1:0] due_pos_d;
  logic       [ PosWidth-1:0] head_ahead;
  logic       [ PosWidth-1:0] due_over_cut;
  logic                       last_push;
  logic                       last_discard;

  assign last_push = due_q[DueStages-1].push && !(cut_now && due_q[DueStages-1].current);
  assign last_discard = due_q[DueStages-1].valid && due_q[DueStages-1].neutral
      && (due_q[DueStages-1].drop || (cut_now && due_q[DueStages-1].current));
  assign due_pos = last_push ? due_q[DueStages-1].pos + PosWidth'(1) : due_pos_q;
  assign due_over_cut = due_pos - start_pos_q;
  assign due_pos_d = (cut_now && !due_over_cut[PosWidth-1] && due_over_cut != '0)
      ? start_pos_q : due_pos;

  always_comb begin
    due_in.valid = beat.valid;
    due_in.push = buf_push;
    due_in.pos = tail_pos;
    due_in.neutral = !(message_beat && reject_mode);
    due_in.drop = !push_now;
    due_in.current = message_beat && !ends;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
      due_pos_q <= '0;
    end else begin
      due_pos_q <= due_pos_d;
      due_q[0]  <= due_in;
      for (int stage = 1; stage < DueStages; stage++) begin
        due_q[stage] <= due_q[stage-1];
        if (state_beat && beat.first) begin
          due_q[stage].current <= 1'b0;
        end else if (cut_now && due_q[stage-1].current) begin
          due_q[stage].push <= 1'b0;
          due_q[stage].drop <= 1'b1;
        end
      end
    end
  end

  // Head and bypass. A held head waits for its message's release, and a single-beat held
  // message released into an empty buffer leaves straight from cycle 6, as M allows no register.
  assign head_ahead = due_pos - head_pos;
  assign head_due = head_entry.held
      ? !(held_open_q && head_pos == start_pos_q && !release_now)
      : (!head_ahead[PosWidth-1] && head_ahead != '0);
  assign head_cut = cut_now && head_pos == start_pos_q;
  assign head_send = head_valid && head_due && !head_cut;
  assign bypass_valid = release_now && buf_empty;

  assign buf_pop = head_send && egr_tready_i;
  assign buf_push = push_now && !(bypass_valid && egr_tready_i);

  // The valid is decided in cycle 6 from the verdict and stays logic. A held message is released
  // at t_last + 6 and a late drop can take a beat due in the same cycle, so a registered valid
  // would need the verdict a cycle earlier.
  assign egr_tvalid_o = bypass_valid || head_send;

  // Payload port registers, loaded with what the next cycle offers. When the buffer is empty
  // after this edge only the bypass can send, and it sends the beat now in cycle 5, whose
  // release ends its message and carries no rewrite. Else the head of the next cycle is the
  // head kept, or the entry behind the one popped, which may be this cycle's push. The push
  // comes last in the choice, as its rewrite waits for the verdict. The RAM entries are not
  // reset, but last and user only ever take written entries and the beat pipeline, whose last
  // is taken under its valid because an idle beat carries whatever the ingress data held.
  egr_entry_t                 bypass_next;
  egr_entry_t                 out_stored;
  egr_entry_t                 out_next;
  logic                       head_kept;
  logic                       out_from_push;
  logic                       out_last_q;
  logic                       out_user_q;
  logic       [DataWidth-1:0] out_data_q;
  logic       [KeepWidth-1:0] out_keep_q;

  always_comb begin
    bypass_next.held = 1'b1;
    bypass_next.user = 1'b0;
    bypass_next.last = top_dec_beat_s5_i.valid && top_dec_beat_s5_i.last;
    bypass_next.keep = top_dec_beat_s5_i.keep;
    bypass_next.data = top_dec_beat_s5_i.data;
  end

  assign head_kept = head_valid && !buf_pop;
  assign out_from_push = !buf_empty_next && !head_kept && next_from_push;

  always_comb begin
    if (buf_empty_next) begin
      out_stored = bypass_next;
    end else if (head_kept) begin
      out_stored = head_entry;
    end else begin
      out_stored = next_entry;
    end
    out_next = out_from_push ? beat_entry : out_stored;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_last_q <= 1'b0;
      out_user_q <= 1'b0;
    end else begin
      out_last_q <= out_next.last;
      out_user_q <= out_next.user;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= out_next.data;
    out_keep_q <= out_next.keep;
  end

  assign egr_tdata_o = out_data_q;
  assign egr_tkeep_o = out_keep_q;
  assign egr_tlast_o = out_last_q;
  assign egr_tuser_o = out_user_q;

  // Message state update
  logic entry_rejected_d;
  logic neutralized_d;

  assign entry_rejected_d = (beat.first ? 1'b0 : entry_rejected_q) || entry_reject;
  assign neutralized_d = (beat.first ? 1'b0 : neutralized_q) || rewrite_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      mode_q <= ModeNeutralize;
      dead_q <= 1'b0;
      msg_reason_q <= RsnNone;
      entry_rejected_q <= 1'b0;
      neutralized_q <= 1'b0;
      age_q <= '0;
      start_pos_q <= '0;
      held_open_q <= 1'b0;
    end else begin
      if (state_beat) begin
        open_q <= !ends;
        mode_q <= mode;
        dead_q <= dead_d;
        msg_reason_q <= msg_reason_d;
        entry_rejected_q <= entry_rejected_d;
        neutralized_q <= neutralized_d;
      end
      if (state_beat && beat.first) begin
        age_q <= AgeWidth'(1);
      end else if (age_q <= AgeWidth'(LateDropAge)) begin
        age_q <= age_q + AgeWidth'(1);
      end
      if (state_beat && beat.first) begin
        start_pos_q <= tail_pos;
      end
      if (release_now || cut_now) begin
        held_open_q <= 1'b0;
      end else if (push_now && beat.first && reject_mode) begin
        held_open_q <= 1'b1;
      end
    end
  end

  // Held beats of the open reject-mode message, discarded together at t_last + 6 on a drop
  logic [CreditWidth-1:0] held_beats_d;
  logic [CreditWidth-1:0] held_discard;

  assign held_beats_d = (beat.first ? '0 : held_beats_q) + CreditWidth'(1);
  assign held_discard = (message_beat && reject_mode && ends && dead_d) ? held_beats_d : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_beats_q <= '0;
    end else if (state_beat && reject_mode) begin
      held_beats_q <= held_beats_d;
    end
  end

  // Egress credit, beats from acceptance until transfer or discard. The count takes beats in
  // at cycle 1, so credit_d lacks only the beat accepted at this edge.
  logic [CreditWidth-1:0] credit_q;
  logic [CreditWidth-1:0] credit_d;
  logic                   egr_transfer;

  assign egr_transfer = egr_tvalid_o && egr_tready_i;
  assign credit_d = credit_q + CreditWidth'(top_dec_valid_s1_i) - CreditWidth'(egr_transfer)
      - CreditWidth'(last_discard) - held_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // Entries judged, accepted entries and the reasons seen, for the notice and the audit record
  logic [   JudgedWidth-1:0] judged_q;
  logic [   JudgedWidth-1:0] judged_d;
  logic [    MaxEntries-1:0] accept_q;
  logic [    MaxEntries-1:0] accept_d;
  logic [ReasonSetWidth-1:0] reason_set_q;
  logic [ReasonSetWidth-1:0] reason_set_d;

  always_comb begin
    judged_d = beat.first ? '0 : judged_q;
    accept_d = beat.first ? '0 : accept_q;
    reason_set_d = beat.first ? '0 : reason_set_q;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (judged && beat.entry_valid[lane]) begin
        judged_d = judged_d + JudgedWidth'(1);
        if (lane_reject[lane]) begin
          reason_set_d[verdict.entry_reason[lane][3:0]] = 1'b1;
        end else begin
          accept_d[beat.entry_index[lane]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judged_q <= '0;
      accept_q <= '0;
      reason_set_q <= '0;
    end else if (state_beat) begin
      judged_q <= judged_d;
      accept_q <= accept_d;
      reason_set_q <= reason_set_d;
    end
  end

  // Notices
  logic                                  notice_now;
  logic                                  notice_done;
  notice_header_t                        notice_header;
  reason_e                               notice_reason;
  logic           [NoticeCountWidth-1:0] notice_count_q;
  logic           [NoticeCountWidth-1:0] notice_count_d;

  always_comb begin
    if (msg_reason_d != RsnNone) begin
      notice_reason = msg_reason_d;
    end else if (reject_mode && entry_rejected_d) begin
      notice_reason = RsnEntry;
    end else begin
      notice_reason = RsnNone;
    end
  end

  assign notice_now = ends && (notice_reason != RsnNone || entry_rejected_d || dead_d || abort_now);

  always_comb begin
    notice_header = '0;
    notice_header.msg_type = beat.msg.header.msg_type;
    notice_header.session = beat.msg.header.session;
    notice_header.count = beat.msg.header.count;
    notice_header.seq_num = beat.msg.header.seq_num;
    notice_header.account = beat.msg.header.account;
    notice_header.client_id = beat.msg.header.client_id;
    notice_header.reason = notice_reason;
    notice_header.flags[NoticeFlagNeutralized] = !reject_mode && !dead_d && neutralized_d;
    notice_header.flags[NoticeFlagDropped] = dead_d;
    notice_header.flags[NoticeFlagAborted] = abort_now;
  end

  ptr_dec_ntc #(
      .Depth(NoticeQueueDepth)
  ) u_ntc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rst_pin_ni      (rst_pin_ni),
      .dec_ntc_clear_i (state_beat && beat.first),
      .dec_ntc_write_i (judged ? lane_reject : '0),
      .dec_ntc_index_i (beat.entry_index),
      .dec_ntc_reason_i(verdict.entry_reason),
      .dec_ntc_push_i  (notice_now),
      .dec_ntc_header_i(notice_header),
      .dec_ntc_judged_i(judged_d),
      .ntc_tvalid_o    (ntc_tvalid_o),
      .ntc_tready_i    (ntc_tready_i),
      .ntc_tdata_o     (ntc_tdata_o),
      .ntc_tkeep_o     (ntc_tkeep_o),
      .ntc_tlast_o     (ntc_tlast_o),
      .ntc_dec_done_o  (notice_done)
  );

  assign notice_count_d = notice_count_q + NoticeCountWidth'(notice_now)
      - NoticeCountWidth'(notice_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_count_q <= '0;
    end else begin
      notice_count_q <= notice_count_d;
    end
  end

  // Ingress hold, the counts as they stand after this edge, for the framer's ready register
  logic egress_full;
  logic notice_full;

  assign egress_full = (credit_d + CreditWidth'(top_dec_accept_i))
      >= CreditWidth'(EgressCreditLimit);
  assign notice_full = notice_count_d >= NoticeCountWidth'(NoticeHoldLevel);
  assign dec_ing_hold_o = egress_full || notice_full;
  assign dec_ing_egress_full_o = egress_full;

  // Statistics
  logic [StatStepWidth-1:0] entries_judged;
  logic [StatStepWidth-1:0] entries_rejected;
  logic [StatStepWidth-1:0] entries_referenced;

  always_comb begin
    entries_judged = '0;
    entries_rejected = '0;
    entries_referenced = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      entries_judged += StatStepWidth'(judged && beat.entry_valid[lane]);
      entries_rejected += StatStepWidth'(judged && lane_reject[lane]);
      entries_referenced += StatStepWidth'(judged && lane_reject[lane]
          && verdict.entry_reason[lane] == RsnReference);
    end
  end

  always_comb begin
    dec_aud_stat_o = '0;
    dec_aud_stat_o[StatMsgIn] = StatStepWidth'(ends);
    dec_aud_stat_o[StatMsgPassed] = StatStepWidth'(ends && !dead_d && !abort_now);
    dec_aud_stat_o[StatMsgDropped] = StatStepWidth'(ends && dead_d);
    dec_aud_stat_o[StatMsgAborted] = StatStepWidth'(abort_now);
    dec_aud_stat_o[StatEntryIn] = entries_judged;
    dec_aud_stat_o[StatEntryReject] = entries_rejected;
    dec_aud_stat_o[StatNotices] = StatStepWidth'(notice_done);
  end

  assign dec_aud_reference_o = entries_referenced;

  // Audit record of every message, laid out byte for byte as it goes to the host
  always_comb begin
    dec_aud_record_o = '0;
    dec_aud_record_o[0+:64] = beat.msg.sof_time;
    dec_aud_record_o[64+:8] = beat.msg.header.msg_type;
    dec_aud_record_o[72+:8] = beat.msg.header.session;
    dec_aud_record_o[80+:16] = beat.msg.header.count;
    dec_aud_record_o[96+:32] = beat.msg.header.seq_num;
    dec_aud_record_o[128+:16] = beat.msg.header.account;
    dec_aud_record_o[144+:8] = notice_header.reason;
    dec_aud_record_o[152+:8] = notice_header.flags;
    dec_aud_record_o[160+:32] = beat.msg.header.client_id;
    dec_aud_record_o[192+:16] = reason_set_d;
    dec_aud_record_o[208+:MaxEntries] = accept_d;
  end

  assign dec_aud_valid_o = ends;

  // The tag and beat index serve other units, and the verdict valid mirrors the beat's
  logic unused_fields;
  assign unused_fields = ^{
    verdict.valid,
    beat.index,
    beat.msg.tag,
    unused_next_valid,
    next_entry.held,
    head_entry.held,
    out_next.held,
    top_dec_beat_s5_i
  };

endmodule

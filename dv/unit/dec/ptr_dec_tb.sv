// Unit testbench for the decision unit, checked against a model of the egress rules
module ptr_dec_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  // The model, the checks and the drive run in clock-edge processes and keep their own state
  // with blocking assignments, which builds no logic
  // verilator lint_off BLKSEQ

  localparam int unsigned MessageCount = 2500;
  localparam int unsigned PhaseLength = 250;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned CutPairs = 80;
  localparam longint NeutralDelay = longint'(LatencyNeutralize);
  localparam longint ReleaseDelay = longint'(LatencyRelease);
  localparam longint LateWindow = NeutralDelay - 6;
  localparam int unsigned WordBytes = 16;
  localparam int unsigned EgressPosWidth = $clog2(EgressDepth) + 1;
  localparam int unsigned SideWidth = 16;
  localparam int unsigned SideDepth = 16;
  localparam int unsigned SidePosWidth = $clog2(SideDepth) + 1;
  localparam int unsigned SideCycles = 60000;
  localparam int unsigned SideChunk = 400;
  localparam int NoticeHoldLevel = 24;
  localparam longint DecisionDelay = longint'(StageSelect + 1);

  // Corner counters, every one must be hit
  typedef enum int unsigned {
    CornerNeutralExact,
    CornerReleaseExact,
    CornerReleaseSingle,
    CornerHeldBehind,
    CornerLateDropEdge,
    CornerLateAbortEdge,
    CornerAbortEmpty,
    CornerRewrite,
    CornerDropFirst,
    CornerRejectDoom,
    CornerOrderDropNeutral,
    CornerOrderDropReject,
    CornerNoticeExact,
    CornerNoticeLong,
    CornerNoticeCountClamp,
    CornerNoticeErrorEnd,
    CornerNoticeHeaderTlast,
    CornerHoldEgress,
    CornerHoldNotice,
    CornerFullLoad,
    CornerBufferRamRead,
    CornerBufferQueueMove,
    CornerBufferCutDeep,
    CornerBufferCutQueueWrite,
    CornerSideCutAtTail,
    CornerNoticeRamRead,
    CornerInjectOpen,
    CornerInjectTail,
    CornerShapeNotHeld,
    CornerReference,
    CornerCount
  } corner_e;

  // Phases of ready behaviour
  typedef enum int unsigned {
    PhaseFullLoad,
    PhaseRandomReady,
    PhaseSlowEgress,
    PhaseSlowNotice,
    PhaseGaps,
    PhaseCount
  } phase_e;

  logic clk;
  // The bound checkers read the reset in disable iff, as with rst_ni in the lint configuration
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic accept;
  logic valid_s1;
  beat_t beat_s5;
  beat_t beat_s6;
  verdict_t verdict_s6;
  logic egr_tvalid;
  logic egr_tready;
  logic [DataWidth-1:0] egr_tdata;
  logic [KeepWidth-1:0] egr_tkeep;
  logic egr_tlast;
  logic egr_tuser;
  logic ntc_tvalid;
  logic ntc_tready;
  logic [NoticeWidth-1:0] ntc_tdata;
  logic [NoticeWidth/8-1:0] ntc_tkeep;
  logic ntc_tlast;
  logic hold;
  logic egress_full;
  logic [StatCount-1:0][StatStepWidth-1:0] stat;
  logic [StatStepWidth-1:0] reference;
  logic aud_valid;
  logic [AuditRecordBeats*AuditDataWidth-1:0] aud_record;

  ptr_dec u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .rst_pin_ni           (rst_n),
      .top_dec_accept_i     (accept),
      .top_dec_valid_s1_i   (valid_s1),
      .top_dec_beat_s5_i    (beat_s5),
      .top_dec_beat_s6_i    (beat_s6),
      .acct_dec_verdict_s6_i(verdict_s6),
      .egr_tvalid_o         (egr_tvalid),
      .egr_tready_i         (egr_tready),
      .egr_tdata_o          (egr_tdata),
      .egr_tkeep_o          (egr_tkeep),
      .egr_tlast_o          (egr_tlast),
      .egr_tuser_o          (egr_tuser),
      .ntc_tvalid_o         (ntc_tvalid),
      .ntc_tready_i         (ntc_tready),
      .ntc_tdata_o          (ntc_tdata),
      .ntc_tkeep_o          (ntc_tkeep),
      .ntc_tlast_o          (ntc_tlast),
      .dec_ing_hold_o       (hold),
      .dec_ing_egress_full_o(egress_full),
      .dec_aud_valid_o      (aud_valid),
      .dec_aud_record_o     (aud_record),
      .dec_aud_stat_o       (stat),
      .dec_aud_reference_o  (reference)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

  // A small buffer of its own, driven with cuts anywhere from the head to the tail. Inside the
  // decision unit every cut removes at least the dropped message's first beat, so only here
  // does a cut at the tail meet a busy write queue.
  logic side_push;
  logic [SideWidth-1:0] side_push_data;
  logic side_cut;
  logic [SidePosWidth-1:0] side_cut_pos;
  logic side_head_valid;
  logic [SideWidth-1:0] side_head_data;
  logic [SidePosWidth-1:0] side_head_pos;
  logic side_pop;
  logic [SidePosWidth-1:0] side_tail_pos;
  logic side_empty;

  ptr_dec_buf #(
      .Width(SideWidth),
      .Depth(SideDepth)
  ) u_side_buf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (side_push),
      .push_data_i (side_push_data),
      .cut_i       (side_cut),
      .cut_pos_i   (side_cut_pos),
      .head_valid_o(side_head_valid),
      .head_data_o (side_head_data),
      .head_pos_o  (side_head_pos),
      .pop_i       (side_pop),
      .tail_pos_o  (side_tail_pos),
      .empty_o     (side_empty)
  );

  // Stimulus, one beat with its verdict and the idle cycles before it
  typedef struct {
    beat_t    beat;
    verdict_t verdict;
    int       gap;
  } offer_t;

  offer_t offers[$];

  // Expected egress and notice beats
  typedef struct {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic last;
    logic user;
    longint due;
    int msg;
    longint accepted;
    longint first_edge;
    bit released;
  } egr_exp_t;

  typedef struct {
    logic [NoticeWidth-1:0] data;
    logic [NoticeWidth/8-1:0] keep;
    logic last;
    longint due;
  } ntc_exp_t;

  egr_exp_t egr_queue[$];
  ntc_exp_t ntc_queue[$];

  int errors;
  int corners[CornerCount];
  int sent_by_msg[int];
  longint discard_at[longint];
  longint notice_add_at[longint];

  // Expected statistics
  int exp_msg_in;
  int exp_msg_passed;
  int exp_msg_dropped;
  int exp_msg_aborted;
  int exp_entry_in;
  int exp_entry_reject;
  int exp_entry_reference;
  int exp_notices;
  int got_stat[StatCount];
  int got_reference;

  // Entry steps by the edge that must show them, the decision edge t + 6 of their beat
  int reject_step_at[longint];
  int reference_step_at[longint];

  // Model state of the open message
  bit m_open;
  bit m_reject;
  bit m_dead;
  bit m_any_reject;
  bit m_neutralized;
  int m_id;
  int msg_count;
  logic [7:0] m_reason;
  longint m_first_edge;
  longint m_beat_edges[$];
  egr_exp_t m_held[$];
  logic [7:0] m_reasons[MaxEntries];
  int m_judged;
  bit m_accepted[MaxEntries];

  // Audit records expected in message order
  logic [AuditRecordBeats*AuditDataWidth-1:0] aud_queue[$];
  int records_checked;

  // Accepted beats by edge, for the delayed drive of cycles 1 and 6
  offer_t accepted_at[longint];

  function automatic logic [7:0] min_reason(logic [7:0] a, logic [7:0] b);
    if (a == 0) return b;
    if (b == 0) return a;
    return (a < b) ? a : b;
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Notice beats of the finished message, built byte by byte from the format. The notice carries
  // every header field but the flags.
  // verilator lint_off UNUSEDSIGNAL
  task automatic add_notice(input msg_header_t header, input logic [7:0] reason,
                            input logic [7:0] flags, input longint due);
    logic [7:0] bytes[$];
    int words;
    int beats;
    int entries;
    int bitmap_bytes;
    entries = m_judged;
    bitmap_bytes = (entries + 7) / 8;
    words = 1 + (bitmap_bytes + entries + 15) / 16;
    if (int'(header.count) > MaxEntries) corners[CornerNoticeCountClamp]++;
    for (int word = 0; word < words; word++) begin
      for (int index = 0; index < WordBytes; index++) begin
        bytes.push_back(8'h00);
      end
    end
    bytes[0] = header.msg_type;
    bytes[1] = header.session;
    bytes[2] = header.count[7:0];
    bytes[3] = header.count[15:8];
    for (int index = 0; index < 4; index++) begin
      bytes[4+index]  = header.seq_num[index*8+:8];
      bytes[12+index] = header.client_id[index*8+:8];
    end
    bytes[8]  = header.account[7:0];
    bytes[9]  = header.account[15:8];
    bytes[10] = reason;
    bytes[11] = flags;
    for (int entry = 0; entry < entries; entry++) begin
      if (m_reasons[entry] != 0) begin
        bytes[WordBytes+entry/8][entry%8] = 1'b1;
        bytes[WordBytes+bitmap_bytes+entry] = m_reasons[entry];
      end
    end
    beats = (words + LaneCount - 1) / LaneCount;
    for (int beat = 0; beat < beats; beat++) begin
      ntc_exp_t expect_beat;
      expect_beat.data = '0;
      expect_beat.keep = '0;
      for (int lane = 0; lane < LaneCount; lane++) begin
        int word;
        word = beat * LaneCount + lane;
        if (word < words) begin
          expect_beat.keep[lane*WordBytes+:WordBytes] = '1;
          for (int index = 0; index < WordBytes; index++) begin
            expect_beat.data[(lane*WordBytes+index)*8+:8] = bytes[word*WordBytes+index];
          end
        end
      end
      expect_beat.last = beat == beats - 1;
      expect_beat.due  = due;
      ntc_queue.push_back(expect_beat);
    end
    if (words > LaneCount * 2) corners[CornerNoticeLong]++;
    notice_add_at[due-1]++;
  endtask
  // verilator lint_on UNUSEDSIGNAL

  // Audit record of the finished message, byte by byte from the Audit table
  task automatic add_record(input beat_t beat, input logic [7:0] reason, input logic [7:0] flags);
    logic [AuditRecordBeats*AuditDataWidth-1:0] record;
    logic [7:0] bytes[AuditRecordBeats*16];
    foreach (bytes[index]) bytes[index] = 8'h00;
    for (int index = 0; index < 8; index++) bytes[index] = beat.msg.sof_time[index*8+:8];
    bytes[8] = beat.msg.header.msg_type;
    bytes[9] = beat.msg.header.session;
    bytes[10] = beat.msg.header.count[7:0];
    bytes[11] = beat.msg.header.count[15:8];
    for (int index = 0; index < 4; index++) begin
      bytes[12+index] = beat.msg.header.seq_num[index*8+:8];
      bytes[20+index] = beat.msg.header.client_id[index*8+:8];
    end
    bytes[16] = beat.msg.header.account[7:0];
    bytes[17] = beat.msg.header.account[15:8];
    bytes[18] = reason;
    bytes[19] = flags;
    for (int entry = 0; entry < MaxEntries; entry++) begin
      if (m_reasons[entry] != 0) bytes[24+(m_reasons[entry]-8'h10)/8][(m_reasons[entry]-8'h10)%8] = 1'b1;
      if (m_accepted[entry]) bytes[26+entry/8][entry%8] = 1'b1;
    end
    foreach (bytes[index]) record[index*8+:8] = bytes[index];
    aud_queue.push_back(record);
  endtask

  // Model of one accepted beat, following the Verdicts and egress and Reject notices rules.
  // The beat index, tag, time and inject flag serve other units, and the verdict valid mirrors
  // the beat's.
  // verilator lint_off UNUSEDSIGNAL
  task automatic model_beat(input offer_t offer, input longint edge_now);
    beat_t beat;
    verdict_t verdict;
    logic [7:0] reason;
    logic [LaneCount-1:0] rejected;
    bit judged;
    bit is_order;
    bit message;
    bit abort;
    bit ends;
    bit newly_dead;
    bit shape_error;
    beat = offer.beat;
    verdict = offer.verdict;
    message = beat.first || m_open;
    if (!message) begin
      discard_at[edge_now+NeutralDelay]++;
      return;
    end

    if (beat.first) begin
      m_open = 1;
      // A type or count error is never held, so its beats are discarded at t + L
      shape_error = beat.msg_reason == RsnType
          || (beat.msg_reason == RsnLength && !beat.frame_error);
      m_reject = verdict.mode == ModeRejectMessage && !shape_error;
      if (shape_error && verdict.mode == ModeRejectMessage) corners[CornerShapeNotHeld]++;
      m_dead = 0;
      m_any_reject = 0;
      m_neutralized = 0;
      m_reason = 0;
      m_first_edge = edge_now;
      m_beat_edges.delete();
      m_held.delete();
      msg_count++;
      m_id = msg_count;
      for (int entry = 0; entry < MaxEntries; entry++) begin
        m_reasons[entry] = 0;
        m_accepted[entry] = 0;
      end
      m_judged = 0;
    end

    reason = min_reason(beat.msg_reason, verdict.msg_reason);
    if (beat.frame_error && reason == 0) reason = RsnLength;
    judged   = (reason == 0) && (beat.first || m_reason == 0);
    rejected = judged ? (verdict.entry_reject & beat.entry_valid) : '0;
    is_order = beat.msg.header.msg_type == MsgNewOrder || beat.msg.header.msg_type == MsgReplace;
    if (judged) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (beat.entry_valid[lane]) begin
          exp_entry_in++;
          m_judged++;
          if (!rejected[lane]) m_accepted[beat.entry_index[lane]] = 1;
        end
        if (rejected[lane]) begin
          exp_entry_reject++;
          reject_step_at[edge_now+DecisionDelay]++;
          if (verdict.entry_reason[lane] == RsnReference) begin
            exp_entry_reference++;
            reference_step_at[edge_now+DecisionDelay]++;
          end
          m_reasons[beat.entry_index[lane]] = verdict.entry_reason[lane];
          m_any_reject = 1;
        end
      end
    end
    if (m_reason == 0) m_reason = reason;

    abort = 0;
    newly_dead = 0;
    if (!m_dead) begin
      if (reason != 0 || (is_order && rejected != 0)) begin
        if (beat.first || m_reject || edge_now - m_first_edge <= LateWindow) begin
          newly_dead = 1;
          if (!beat.first && !m_reject && edge_now - m_first_edge == LateWindow) begin
            corners[CornerLateDropEdge]++;
          end
          if (is_order && rejected != 0) begin
            if (m_reject) corners[CornerOrderDropReject]++;
            else corners[CornerOrderDropNeutral]++;
          end
        end else begin
          abort = 1;
          if (edge_now - m_first_edge == LateWindow + 1) corners[CornerLateAbortEdge]++;
          if (beat.keep == '0) corners[CornerAbortEmpty]++;
        end
      end else if (m_reject && rejected != 0) begin
        newly_dead = 1;
        corners[CornerRejectDoom]++;
      end
    end
    if (newly_dead && beat.first) corners[CornerDropFirst]++;
    ends = beat.last || beat.frame_error || abort;
    if (ends && beat.frame_error && !beat.last && beat.keep != '0) corners[CornerNoticeErrorEnd]++;
    if (ends && beat.last && beat.discard) corners[CornerNoticeHeaderTlast]++;

    if (!m_reject) begin
      if (newly_dead) begin
        m_dead = 1;
        while (egr_queue.size() != 0 && egr_queue[$].msg == m_id) begin
          void'(egr_queue.pop_back());
        end
        if (sent_by_msg.exists(m_id)) begin
          $error("message %0d was dropped after part of it left", m_id);
          errors++;
        end
        foreach (m_beat_edges[index]) discard_at[m_beat_edges[index]+NeutralDelay]++;
        discard_at[edge_now+NeutralDelay]++;
      end else if (m_dead) begin
        discard_at[edge_now+NeutralDelay]++;
      end else begin
        egr_exp_t entry;
        entry.data = beat.data;
        entry.keep = beat.keep;
        entry.last = beat.last || abort;
        entry.user = abort;
        entry.due = edge_now + NeutralDelay;
        entry.msg = m_id;
        entry.accepted = edge_now;
        entry.first_edge = beat.first ? edge_now : -1;
        entry.released = 0;
        if (!abort) begin
          for (int lane = 0; lane < LaneCount; lane++) begin
            if (rejected[lane]) begin
              entry.data[lane*128+96+:32] = '0;
              m_neutralized = 1;
              corners[CornerRewrite]++;
            end
          end
        end
        egr_queue.push_back(entry);
        m_beat_edges.push_back(edge_now);
      end
    end else begin
      egr_exp_t entry;
      if (newly_dead) m_dead = 1;
      entry.data = beat.data;
      entry.keep = beat.keep;
      entry.last = beat.last;
      entry.user = 0;
      entry.msg = m_id;
      entry.accepted = edge_now;
      entry.first_edge = beat.first ? edge_now : -1;
      entry.released = 1;
      m_held.push_back(entry);
    end

    if (ends) begin
      logic [7:0] notice_reason;
      logic [7:0] flags;
      m_open = 0;
      exp_msg_in++;
      if (m_reject) begin
        if (m_dead) begin
          discard_at[edge_now+ReleaseDelay] += longint'(m_held.size());
        end else begin
          foreach (m_held[index]) begin
            m_held[index].due = edge_now + ReleaseDelay;
            egr_queue.push_back(m_held[index]);
          end
        end
      end
      if (m_dead) exp_msg_dropped++;
      else if (abort) exp_msg_aborted++;
      else exp_msg_passed++;

      notice_reason = m_reason;
      if (notice_reason == 0 && m_reject && m_any_reject) notice_reason = RsnEntry;
      flags = '0;
      flags[NoticeFlagNeutralized] = !m_reject && !m_dead && m_neutralized;
      flags[NoticeFlagDropped] = m_dead;
      flags[NoticeFlagAborted] = abort;
      if (notice_reason != 0 || m_any_reject || m_dead || abort) begin
        exp_notices++;
        add_notice(beat.msg.header, notice_reason, flags, edge_now + ReleaseDelay + 1);
      end
      add_record(beat, notice_reason, flags);
    end
  endtask
  // verilator lint_on UNUSEDSIGNAL

  // An injected mass cancel is a message of its own. It may come among the discarded beats of
  // another message, whose state it leaves as it was.
  task automatic model_offer(input offer_t offer, input longint edge_now);
    bit open;
    bit reject;
    bit dead;
    bit any_reject;
    bit neutralized;
    int id;
    logic [7:0] reason;
    longint first_edge;
    longint beat_edges[$];
    egr_exp_t held[$];
    logic [7:0] reasons[MaxEntries];
    int judged;
    bit accepted[MaxEntries];
    if (!offer.beat.inject) begin
      model_beat(offer, edge_now);
      return;
    end
    if (m_open) corners[CornerInjectOpen]++;
    else corners[CornerInjectTail]++;
    open = m_open;
    reject = m_reject;
    dead = m_dead;
    any_reject = m_any_reject;
    neutralized = m_neutralized;
    id = m_id;
    reason = m_reason;
    first_edge = m_first_edge;
    beat_edges = m_beat_edges;
    held = m_held;
    reasons = m_reasons;
    judged = m_judged;
    accepted = m_accepted;
    model_beat(offer, edge_now);
    m_open = open;
    m_reject = reject;
    m_dead = dead;
    m_any_reject = any_reject;
    m_neutralized = neutralized;
    m_id = id;
    m_reason = reason;
    m_first_edge = first_edge;
    m_beat_edges = beat_edges;
    m_held = held;
    m_reasons = reasons;
    m_judged = judged;
    m_accepted = accepted;
  endtask

  // Message generator
  int next_seq;
  int phase;

  // An entry reason, REFERENCE a quarter of the time so that beats carry it in several lanes
  function automatic logic [7:0] entry_reason();
    if ($urandom_range(0, 3) == 0) return RsnReference;
    return 8'($urandom_range(RsnInstrument, RsnReference));
  endfunction

  function automatic offer_t blank_offer(input msg_header_t header, input acct_mode_e mode);
    offer_t offer;
    offer.beat = '0;
    offer.verdict = '0;
    offer.beat.valid = 1'b1;
    offer.beat.msg.header = header;
    offer.verdict.valid = 1'b1;
    offer.verdict.mode = mode;
    offer.gap = 0;
    return offer;
  endfunction

  // A kill's mass cancel, injected while the framer discards the rest of a message
  function automatic offer_t inject_offer();
    msg_header_t header;
    offer_t offer;
    header = '0;
    header.msg_type = MsgMassCancel;
    header.session = 8'($urandom_range(0, SessionCount - 1));
    header.account = ($urandom_range(0, 1) == 0) ? 16'hffff :
        16'($urandom_range(0, AccountCount - 1));
    header.flags = HeaderFlagInjected;
    offer = blank_offer(header, ($urandom_range(0, 2) == 0) ? ModeRejectMessage : ModeNeutralize);
    offer.beat.first = 1'b1;
    offer.beat.last = 1'b1;
    offer.beat.inject = 1'b1;
    offer.beat.data = DataWidth'(header);
    offer.beat.keep = KeepWidth'({LaneBytes{1'b1}});
    return offer;
  endfunction

  task automatic maybe_inject();
    if ($urandom_range(0, 3) == 0) offers.push_back(inject_offer());
  endtask

  // Kinds of message ending
  typedef enum int unsigned {
    EndNormal,
    EndFrameError,
    EndAbortBeat
  } end_e;

  task automatic gen_message(input int reject_percent, input int late_gap);
    gen_message_of(reject_percent, late_gap, 0);
  endtask

  task automatic gen_message_of(input int reject_percent, input int late_gap, input bit late);
    msg_header_t header;
    acct_mode_e mode;
    logic [7:0] first_reason;
    int kind;
    int beats;
    int error_beat;
    int tail_beats;
    end_e ending;
    int reject_odds;
    bit header_framing;

    header = '0;
    kind   = $urandom_range(0, 99);
    if (kind < 15) header.msg_type = MsgNewOrder;
    else if (kind < 22) header.msg_type = MsgReplace;
    else if (kind < 30) header.msg_type = MsgCancel;
    else if (kind < 34) header.msg_type = MsgMassCancel;
    else header.msg_type = MsgMassQuote;
    case (header.msg_type)
      MsgNewOrder, MsgReplace:  header.count = 1;
      MsgCancel, MsgMassCancel: header.count = 0;
      default: begin
        if ($urandom_range(0, 9) == 0) header.count = 16'($urandom_range(100, 256));
        else header.count = 16'($urandom_range(1, 40));
      end
    endcase
    header.session = 8'($urandom_range(0, SessionCount - 1));
    header.seq_num = next_seq++;
    header.account = 16'($urandom_range(0, AccountCount - 1));
    header.flags = 16'($urandom);
    header.client_id = $urandom;
    mode = ($urandom_range(0, 2) == 0) ? ModeRejectMessage : ModeNeutralize;
    reject_odds = reject_percent;

    // A late rejection on beat 1, by a framing error or by the order entry of the small build
    if (late) begin
      if (LaneCount == 1 && $urandom_range(0, 1) == 0) begin
        header.msg_type = MsgNewOrder;
        header.count = 1;
      end else begin
        header.msg_type = MsgMassQuote;
        header.count = 16'($urandom_range(2 * LaneCount, 6 * LaneCount));
      end
    end

    first_reason = 0;
    if (!late && $urandom_range(0, 99) < reject_percent / 2) begin
      first_reason = 8'($urandom_range(1, 10));
    end

    // A LENGTH header is either a count error, which ends at tlast, or a framing error on the
    // header beat with a legal count, which ends there
    header_framing = first_reason == RsnLength && $urandom_range(0, 1) == 0;
    if (first_reason == RsnLength && !header_framing) header.count = 16'($urandom_range(257, 700));
    if (first_reason == RsnType) header.msg_type = 8'($urandom_range(6, 255));

    beats = (int'(header.count) + LaneCount) / LaneCount;
    if (first_reason == RsnLength || first_reason == RsnType) beats = $urandom_range(1, 3);

    ending = EndNormal;
    error_beat = beats;
    tail_beats = 0;
    if (first_reason == 0 && beats > 1 && (late ? header.msg_type == MsgMassQuote : $urandom_range(
            0, 99
        ) < reject_percent / 3)) begin
      ending = ($urandom_range(0, 2) == 0) ? EndAbortBeat : EndFrameError;
      error_beat = $urandom_range(1, beats - 1);
      if (late_gap >= 0) error_beat = 1;
      tail_beats = $urandom_range(0, 2);
    end
    if (header_framing) begin
      ending = EndFrameError;
      error_beat = 0;
      tail_beats = beats - 1;
    end

    for (int index = 0; index < beats && index <= error_beat; index++) begin
      offer_t offer;
      offer = blank_offer(header, mode);
      offer.beat.first = index == 0;
      offer.beat.index = BeatIndexWidth'(index);
      offer.beat.data = random_data();
      if (index == 0) offer.beat.data[127:0] = header;
      offer.beat.keep = '1;
      offer.beat.last = index == beats - 1;
      offer.gap = (index == 0 || phase == PhaseFullLoad) ? 0 : $urandom_range(0, 1);
      if (index == 1 && late_gap >= 0) offer.gap = late_gap;
      if (phase == PhaseGaps && $urandom_range(0, 7) == 0) offer.gap = $urandom_range(2, 9);

      if (first_reason != 0) begin
        offer.verdict.msg_reason = reason_e'(first_reason);
        if (first_reason <= RsnSequence) offer.beat.msg_reason = reason_e'(first_reason);
        if ((first_reason == RsnType || first_reason == RsnLength) && index > 0) begin
          offer.beat.discard = 1'b1;
          maybe_inject();
        end
        if (ending == EndFrameError && index == 0) begin
          offer.beat.frame_error = 1'b1;
          offer.beat.last = tail_beats == 0;
        end
      end

      if (index == error_beat && ending != EndNormal) begin
        offer.beat.frame_error = 1'b1;
        offer.beat.last = (ending == EndFrameError) && (tail_beats == 0);
        if (ending == EndAbortBeat) begin
          offer.beat.keep  = '0;
          offer.beat.data  = '0;
          offer.beat.first = 1'b0;
        end
      end else if (first_reason == 0) begin
        for (int lane = 0; lane < LaneCount; lane++) begin
          int position;
          position = index * LaneCount + lane;
          if (position != 0 && position <= int'(header.count)) begin
            offer.beat.entry_valid[lane] = 1'b1;
            offer.beat.entry_index[lane] = EntryIndexWidth'(position - 1);
            if ($urandom_range(
                    0, 99
                ) < reject_odds || (late && header.msg_type == MsgNewOrder)) begin
              offer.verdict.entry_reject[lane] = 1'b1;
              offer.verdict.entry_reason[lane] = entry_reason();
            end
          end
        end
      end
      if (offer.beat.last || index == beats - 1) begin
        int used;
        used = (int'(header.count) % LaneCount) + 1;
        if (offer.beat.keep != '0 && first_reason == 0 && ending == EndNormal) begin
          for (int lane = used; lane < LaneCount; lane++) offer.beat.keep[lane*16+:16] = '0;
        end
      end
      offers.push_back(offer);
    end

    // Rest of the message up to the ingress tlast, passed on with discard set
    if (ending != EndNormal && error_beat > 0) begin
      for (int index = 0; index < tail_beats; index++) begin
        offer_t offer;
        offer = blank_offer(header, mode);
        offer.beat.discard = 1'b1;
        offer.beat.data = random_data();
        offer.beat.keep = '1;
        offer.beat.last = index == tail_beats - 1;
        maybe_inject();
        offers.push_back(offer);
      end
    end else if (ending == EndFrameError && error_beat == 0) begin
      for (int index = 0; index < tail_beats; index++) begin
        offer_t offer;
        offer = blank_offer(header, mode);
        offer.beat.discard = 1'b1;
        offer.beat.msg_reason = RsnLength;
        offer.verdict.msg_reason = RsnLength;
        offer.beat.data = random_data();
        offer.beat.keep = '1;
        offer.beat.last = index == tail_beats - 1;
        maybe_inject();
        offers.push_back(offer);
      end
    end
  endtask

  // Boundary cases: a late rejection or a late order entry at distance 6 and 7
  task automatic gen_late(input int distance);
    int start;
    start = offers.size();
    gen_message_of(30, distance - 1, 1);
    for (int index = start; index < offers.size(); index++) begin
      if (index > start + 1) offers[index].gap = 0;
    end
  endtask

  // A clean message followed at once by one dropped on its second or third beat. Its cut comes
  // while the write queue may still hold the clean message's tail, which must stay.
  task automatic gen_cut_behind();
    int start;
    gen_message(0, -1);
    start = offers.size();
    gen_late($urandom_range(1, 3));
    offers[start].gap = 0;
  endtask

  // One rejected message of the given count, every entry rejected, or rejected at its header
  task automatic gen_rejected(input int count, input bit at_header);
    msg_header_t header;
    int beats;
    header = '0;
    header.msg_type = (count == 0) ? MsgCancel : MsgMassQuote;
    header.count = 16'(count);
    header.seq_num = next_seq++;
    header.account = 16'($urandom_range(0, AccountCount - 1));
    header.client_id = $urandom;
    beats = (count + LaneCount) / LaneCount;
    for (int index = 0; index < beats; index++) begin
      offer_t offer;
      offer = blank_offer(header, ModeNeutralize);
      offer.beat.first = index == 0;
      offer.beat.last = index == beats - 1;
      offer.beat.index = BeatIndexWidth'(index);
      offer.beat.data = random_data();
      if (index == 0) offer.beat.data[127:0] = header;
      offer.beat.keep = '1;
      if (at_header) offer.verdict.msg_reason = RsnUnknownId;
      for (int lane = 0; lane < LaneCount; lane++) begin
        int position;
        position = index * LaneCount + lane;
        if (position != 0 && position <= count) begin
          offer.beat.entry_valid[lane] = 1'b1;
          offer.beat.entry_index[lane] = EntryIndexWidth'(position - 1);
          offer.verdict.entry_reject[lane] = 1'b1;
          offer.verdict.entry_reason[lane] = entry_reason();
        end
      end
      offers.push_back(offer);
    end
  endtask

  // A long rejected message and then one-beat messages that are all rejected, at full load
  task automatic gen_reject_stream();
    gen_rejected(MaxEntries, 0);
    for (int message = 0; message < 300; message++) begin
      if (LaneCount > 1 && $urandom_range(0, 1) == 0) gen_rejected(LaneCount - 1, 0);
      else gen_rejected(0, 1);
    end
  endtask

  task automatic gen_messages(input int count);
    for (int message = 0; message < count; message++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 4) gen_late($urandom_range(5, 8));
      else if (pick < 10 && phase != PhaseFullLoad) gen_cut_behind();
      else if (phase == PhaseFullLoad) gen_message(3, -1);
      else gen_message(25, -1);
    end
  endtask

  // Clock-edge model and checks
  longint edge_now;
  bit     offer_valid;
  offer_t offer_now;
  int     offer_wait;
  int     held_count;
  int     notice_count;
  bit     expect_hold;
  bit     ready;
  bit     running;
  int     hold_in_full_load;

  function automatic bit egress_due(longint at);
    return egr_queue.size() != 0 && egr_queue[0].due <= at;
  endfunction

  function automatic bit notice_due(longint at);
    return ntc_queue.size() != 0 && ntc_queue[0].due <= at;
  endfunction

  always @(posedge clk) begin
    if (rst_n && running) begin
      edge_now++;

      // Egress
      if (egr_tvalid != egress_due(edge_now)) begin
        $error("edge %0d: egress valid %b, model %b", edge_now, egr_tvalid, egress_due(edge_now));
        errors++;
      end
      if (egr_tvalid && egr_tready && egr_queue.size() != 0) begin
        egr_exp_t expect_beat;
        expect_beat = egr_queue.pop_front();
        if (egr_tdata !== expect_beat.data || egr_tkeep !== expect_beat.keep
            || egr_tlast !== expect_beat.last || egr_tuser !== expect_beat.user) begin
          $error("edge %0d: egress beat of message %0d differs: last %b/%b user %b/%b keep %h/%h",
                 edge_now, expect_beat.msg, egr_tlast, expect_beat.last, egr_tuser,
                 expect_beat.user, egr_tkeep, expect_beat.keep);
          errors++;
        end
        sent_by_msg[expect_beat.msg] = 1;
        if (expect_beat.first_edge >= 0) begin
          if (!expect_beat.released && edge_now == expect_beat.first_edge + NeutralDelay) begin
            corners[CornerNeutralExact]++;
          end
          if (expect_beat.released && edge_now == expect_beat.due) begin
            corners[CornerReleaseExact]++;
            if (expect_beat.last) corners[CornerReleaseSingle]++;
          end
          if (expect_beat.released && expect_beat.last && edge_now > expect_beat.due) begin
            corners[CornerHeldBehind]++;
          end
        end
        held_count--;
      end

      // Notices
      if (ntc_tvalid != notice_due(edge_now)) begin
        $error("edge %0d: notice valid %b, model %b", edge_now, ntc_tvalid, notice_due(edge_now));
        errors++;
      end
      if (ntc_tvalid && ntc_tready && ntc_queue.size() != 0) begin
        ntc_exp_t expect_beat;
        expect_beat = ntc_queue.pop_front();
        if (ntc_tdata !== expect_beat.data || ntc_tkeep !== expect_beat.keep
            || ntc_tlast !== expect_beat.last) begin
          $error("edge %0d: notice beat differs: data %h expected %h, keep %h/%h, last %b/%b",
                 edge_now, ntc_tdata, expect_beat.data, ntc_tkeep, expect_beat.keep, ntc_tlast,
                 expect_beat.last);
          errors++;
        end
        if (expect_beat.last) notice_count--;
        if (edge_now == expect_beat.due) corners[CornerNoticeExact]++;
      end

      // Ingress, behind the framer's ready register
      if (accept) begin
        accepted_at[edge_now] = offer_now;
        model_offer(offer_now, edge_now);
        held_count++;
        offer_valid = 0;
        if (phase == PhaseFullLoad) corners[CornerFullLoad]++;
      end

      if (discard_at.exists(edge_now)) begin
        held_count -= int'(discard_at[edge_now]);
        discard_at.delete(edge_now);
      end
      if (notice_add_at.exists(edge_now)) begin
        notice_count += int'(notice_add_at[edge_now]);
        notice_add_at.delete(edge_now);
      end

      // Hold, the counts after this edge decide the ready of the next cycle
      expect_hold = (held_count >= int'(EgressCreditLimit))
          || (notice_count >= NoticeHoldLevel);
      if (hold !== expect_hold) begin
        $error("edge %0d: hold %b, model %b (held %0d, notices %0d)", edge_now, hold, expect_hold,
               held_count, notice_count);
        errors++;
      end
      if (egress_full !== (held_count >= int'(EgressCreditLimit))) begin
        $error("edge %0d: egress full %b, model held %0d", edge_now, egress_full, held_count);
        errors++;
      end
      if (hold && phase == PhaseFullLoad) hold_in_full_load++;
      if (held_count >= int'(EgressCreditLimit)) corners[CornerHoldEgress]++;
      if (notice_count >= NoticeHoldLevel) corners[CornerHoldNotice]++;

      // Audit records leave with the message end in cycle 6
      if (aud_valid) begin
        if (aud_queue.size() == 0) begin
          $error("edge %0d: audit record without a message", edge_now);
          errors++;
        end else begin
          logic [AuditRecordBeats*AuditDataWidth-1:0] expect_record;
          expect_record = aud_queue.pop_front();
          records_checked++;
          if (aud_record !== expect_record) begin
            $error("edge %0d: audit record differs:\n %h\n %h", edge_now, aud_record,
                   expect_record);
            errors++;
          end
        end
      end
      ready = !hold;

      for (int index = 0; index < StatCount; index++) begin
        got_stat[index] += int'(stat[index]);
      end
      got_reference += int'(reference);

      // ENTRY_REJECTED and MD_REFERENCE move together at the decision edge
      begin
        int expect_reject;
        int expect_reference;
        expect_reject = reject_step_at.exists(edge_now) ? reject_step_at[edge_now] : 0;
        expect_reference = reference_step_at.exists(edge_now) ? reference_step_at[edge_now] : 0;
        if (int'(stat[StatEntryReject]) != expect_reject || int'(reference) != expect_reference)
        begin
          $error("edge %0d: entry reject step %0d, reference step %0d, model %0d and %0d",
                 edge_now, stat[StatEntryReject], reference, expect_reject, expect_reference);
          errors++;
        end
        if (expect_reference != 0) corners[CornerReference]++;
        reject_step_at.delete(edge_now);
        reference_step_at.delete(edge_now);
      end

      // Buffer paths, looked up inside the design for coverage only
      if (u_dut.u_egress_buf.read_fire) corners[CornerBufferRamRead]++;
      if (u_dut.u_egress_buf.move) corners[CornerBufferQueueMove]++;
      if (u_dut.u_egress_buf.cut_i && u_dut.u_egress_buf.stored_count != 0) begin
        corners[CornerBufferCutDeep]++;
      end
      // An earlier message's beat goes from the write queue to its bank at the cut edge, and
      // the dropped beat behind it is removed
      if (u_dut.u_egress_buf.cut_i && u_dut.u_egress_buf.write_fire
          && u_dut.u_egress_buf.queue_kept != 0
          && u_dut.u_egress_buf.cut_pos_i == u_dut.u_egress_buf.queue_pos + EgressPosWidth'(1)) begin
        corners[CornerBufferCutQueueWrite]++;
      end
      if (u_dut.u_ntc.u_notice_buf.read_fire) corners[CornerNoticeRamRead]++;
    end
  end

  // Side buffer model and drive
  logic [SideWidth-1:0] side_model[$];
  int unsigned side_head;
  int side_next;
  int side_fill;
  int side_drain;
  int side_cut_odds;
  bit side_running;
  bit side_done;
  int side_errors;

  always @(posedge clk) begin
    if (rst_n && side_running) begin
      int keep;
      logic [SideWidth-1:0] model_head;
      model_head = (side_model.size() != 0) ? side_model[0] : '0;
      if (side_empty !== (side_model.size() == 0)
          || side_tail_pos !== SidePosWidth'(side_head + side_model.size())) begin
        $error("side buffer: empty %b tail %0d, model %0d entries from %0d", side_empty,
               side_tail_pos, side_model.size(), SidePosWidth'(side_head));
        side_errors++;
      end
      if (side_head_valid && (side_model.size() == 0 || side_head_data !== side_model[0]
          || side_head_pos !== SidePosWidth'(side_head))) begin
        $error("side buffer: head %h at %0d, model %h at %0d with %0d entries", side_head_data,
               side_head_pos, model_head, SidePosWidth'(side_head), side_model.size());
        side_errors++;
      end
      if (side_pop && side_model.size() != 0) begin
        void'(side_model.pop_front());
        side_head++;
      end
      if (side_cut) begin
        keep = int'(SidePosWidth'(side_cut_pos - SidePosWidth'(side_head)));
        if (u_side_buf.queue_kept != 0 && keep == side_model.size()) begin
          corners[CornerSideCutAtTail]++;
        end
        while (side_model.size() > keep) void'(side_model.pop_back());
      end
      if (side_push) side_model.push_back(side_push_data);
    end
  end

  always @(negedge clk) begin
    if (!rst_n || !side_running) begin
      side_push <= 1'b0;
      side_push_data <= '0;
      side_cut <= 1'b0;
      side_cut_pos <= '0;
      side_pop <= 1'b0;
    end else begin
      bit pop;
      bit cut;
      int kept;
      int keep;
      pop  = side_head_valid && $urandom_range(0, 99) < side_drain;
      kept = side_model.size() - int'(pop);
      cut  = $urandom_range(0, 99) < side_cut_odds;
      keep = kept;
      if ($urandom_range(0, 2) == 0) keep = $urandom_range(0, kept);
      else if ($urandom_range(0, 1) == 0 && kept > 0) keep = kept - 1;
      side_pop <= pop;
      side_cut <= cut;
      side_cut_pos <= SidePosWidth'(side_head + int'(pop) + keep);
      side_push <= !cut && side_model.size() < SideDepth && $urandom_range(0, 99) < side_fill;
      side_push_data <= SideWidth'(side_next);
      side_next++;
    end
  end

  initial begin
    side_running = 0;
    side_done = 0;
    side_errors = 0;
    side_head = 0;
    side_next = 0;
    side_fill = 0;
    side_drain = 0;
    side_cut_odds = 0;
    @(posedge rst_n);
    @(negedge clk);
    side_running = 1;

    // Directed first, a nearly full buffer that pushes every free cycle and is cut often, so
    // cuts meet the write queue and both banks at work
    side_fill = 100;
    side_drain = 40;
    side_cut_odds = 25;
    repeat (SideChunk) @(negedge clk);

    for (int chunk = 1; chunk < SideCycles / SideChunk; chunk++) begin
      side_fill = $urandom_range(30, 100);
      side_drain = $urandom_range(5, 100);
      side_cut_odds = $urandom_range(0, 15);
      repeat (SideChunk) @(negedge clk);
    end

    // Drain, every kept entry must reach the head
    side_fill = 0;
    side_cut_odds = 0;
    side_drain = 100;
    repeat (4 * SideDepth) @(negedge clk);
    if (side_model.size() != 0 || !side_empty) begin
      $error("side buffer: %0d model entries left, empty %b", side_model.size(), side_empty);
      side_errors++;
    end
    side_done = 1;
  end

  // Drive in the middle of the cycle
  always @(negedge clk) begin
    if (!rst_n || !running) begin
      accept <= 1'b0;
      valid_s1 <= 1'b0;
      beat_s5 <= '0;
      beat_s6 <= '0;
      verdict_s6 <= '0;
      egr_tready <= 1'b0;
      ntc_tready <= 1'b0;
    end else begin
      valid_s1 <= accepted_at.exists(edge_now);
      beat_s5 <= accepted_at.exists(edge_now - 4) ? accepted_at[edge_now-4].beat : '0;
      if (accepted_at.exists(edge_now - 5)) begin
        beat_s6 <= accepted_at[edge_now-5].beat;
        verdict_s6 <= accepted_at[edge_now-5].verdict;
        accepted_at.delete(edge_now - 5);
      end else begin
        beat_s6 <= '0;
        verdict_s6 <= '0;
      end

      case (phase)
        PhaseFullLoad: begin
          egr_tready <= 1'b1;
          ntc_tready <= 1'b1;
        end
        PhaseSlowEgress: begin
          egr_tready <= $urandom_range(0, 9) == 0;
          ntc_tready <= 1'b1;
        end
        PhaseSlowNotice: begin
          egr_tready <= $urandom_range(0, 3) != 0;
          ntc_tready <= $urandom_range(0, 15) == 0;
        end
        default: begin
          egr_tready <= $urandom_range(0, 2) != 0;
          ntc_tready <= $urandom_range(0, 2) != 0;
        end
      endcase

      if (!offer_valid && offers.size() != 0) begin
        if (offer_wait < offers[0].gap) begin
          offer_wait++;
        end else begin
          offer_now   = offers.pop_front();
          offer_valid = 1;
          offer_wait  = 0;
        end
      end
      accept <= offer_valid && ready;
    end
  end

  // Sequence
  initial begin
    int cycles;
    rst_n = 1'b0;
    running = 0;
    errors = 0;
    edge_now = 0;
    offer_valid = 0;
    offer_wait = 0;
    held_count = 0;
    notice_count = 0;
    expect_hold = 0;
    ready = 0;
    hold_in_full_load = 0;
    m_open = 0;
    m_id = 0;
    msg_count = 0;
    next_seq = 0;
    phase = PhaseFullLoad;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1;

    for (int chunk = 0; chunk < MessageCount / PhaseLength * 2; chunk++) begin
      phase = chunk % PhaseCount;
      gen_messages(PhaseLength / 2);
      cycles = 0;
      while (offers.size() != 0 || offer_valid) begin
        @(posedge clk);
        cycles++;
        if (cycles > MaxCycles) $fatal(1, "stimulus stuck in phase %0d", phase);
      end
    end

    // Directed, each clean message followed by one dropped early, with the egress slow
    phase = PhaseSlowEgress;
    for (int pair = 0; pair < CutPairs; pair++) gen_cut_behind();
    cycles = 0;
    while (offers.size() != 0 || offer_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > MaxCycles) $fatal(1, "directed stimulus stuck");
    end

    // One-beat messages, all rejected, behind a long rejected one must not hold the ingress
    phase = PhaseRandomReady;
    cycles = 0;
    while ((egr_queue.size() != 0 || ntc_queue.size() != 0 || hold) && cycles < DrainCycles) begin
      @(posedge clk);
      cycles++;
    end
    phase = PhaseFullLoad;
    for (int round = 0; round < 3; round++) gen_reject_stream();
    cycles = 0;
    while (offers.size() != 0 || offer_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > MaxCycles) $fatal(1, "reject stream stuck");
    end

    // Rejected one-beat messages against a slow notice port, so the notice backlog reaches
    // the hold level whatever the seed did before
    phase = PhaseSlowNotice;
    for (int message = 0; message < 2 * NoticeHoldLevel; message++) gen_rejected(0, 1);
    cycles = 0;
    while (offers.size() != 0 || offer_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > MaxCycles) $fatal(1, "notice burst stuck");
    end

    // Let the backlog leave before ready goes high for the final drain
    phase  = PhaseRandomReady;
    cycles = 0;
    while ((egr_queue.size() != 0 || ntc_queue.size() != 0) && cycles < DrainCycles) begin
      @(posedge clk);
      cycles++;
    end

    phase  = PhaseFullLoad;
    cycles = 0;
    while ((egr_queue.size() != 0 || ntc_queue.size() != 0) && cycles < DrainCycles) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    wait (side_done);
    errors += side_errors;

    if (egr_queue.size() != 0) begin
      $error("%0d egress beats never left", egr_queue.size());
      errors++;
    end
    if (ntc_queue.size() != 0) begin
      $error("%0d notice beats never left", ntc_queue.size());
      errors++;
    end
    if (held_count != 0) begin
      $error("model still holds %0d beats", held_count);
      errors++;
    end
    if (hold_in_full_load != 0) begin
      $error("ingress hold high for %0d cycles at full load", hold_in_full_load);
      errors++;
    end
    if (got_stat[StatMsgIn] != exp_msg_in || got_stat[StatMsgPassed] != exp_msg_passed
        || got_stat[StatMsgDropped] != exp_msg_dropped
        || got_stat[StatMsgAborted] != exp_msg_aborted) begin
      $error("message statistics %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d", got_stat[StatMsgIn],
             got_stat[StatMsgPassed], got_stat[StatMsgDropped], got_stat[StatMsgAborted],
             exp_msg_in, exp_msg_passed, exp_msg_dropped, exp_msg_aborted);
      errors++;
    end
    if (got_stat[StatEntryIn] != exp_entry_in || got_stat[StatEntryReject] != exp_entry_reject
        || got_stat[StatNotices] != exp_notices || got_reference != exp_entry_reference) begin
      $error("entry, reference and notice statistics %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
             got_stat[StatEntryIn], got_stat[StatEntryReject], got_reference, got_stat[StatNotices],
             exp_entry_in, exp_entry_reject, exp_entry_reference, exp_notices);
      errors++;
    end
    if (aud_queue.size() != 0 || records_checked != exp_msg_in) begin
      $error("%0d audit records checked for %0d messages, %0d left", records_checked, exp_msg_in,
             aud_queue.size());
      errors++;
    end
    for (int corner = 0; corner < CornerCount; corner++) begin
      corner_e name;
      name = corner_e'(corner);
      $display("corner %s hit %0d times", name.name(), corners[corner]);
      if (corners[corner] == 0) begin
        $error("corner %s never hit", name.name());
        errors++;
      end
    end
    $display("messages %0d, passed %0d, dropped %0d, aborted %0d, notices %0d, edges %0d",
             exp_msg_in, exp_msg_passed, exp_msg_dropped, exp_msg_aborted, exp_notices, edge_now);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "time-out");
  end

endmodule

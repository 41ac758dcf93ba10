// Framer: checks, time stamp, lane unpacking and update markers
//
// We check each header at its handshake edge, so the message reason is ready with the first beat
// in cycle 1, and then follow the open message beat by beat against the length the header gave.
// After any error the rest of the message up to the ingress tlast is passed on with discard set.
// Update markers are popped between messages, and kill unit mass cancels are inserted between
// messages in cycles where ready is held low for them.
module ptr_ing
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input  logic                 ing_tvalid_i,
    output logic                 ing_tready_o,
    input  logic [DataWidth-1:0] ing_tdata_i,
    input  logic [KeepWidth-1:0] ing_tkeep_i,
    input  logic                 ing_tlast_i,

    input logic [TimeWidth-1:0] tod_ns_i,
    input logic                 top_ing_init_done_i,
    input logic                 top_ing_hold_i,
    input logic                 dec_ing_egress_full_i,

    input  logic    [SessionCount-1:0] csr_ing_session_enable_i,
    input  logic    [SessionCount-1:0] csr_ing_seq_resync_i,
    input  logic                       csr_ing_update_valid_i,
    input  update_t                    csr_ing_update_i,
    output logic                       ing_csr_update_pop_o,
    input  logic                       ref_ing_update_ready_i,
    input  logic                       acct_ing_update_ready_i,

    input  logic        kill_ing_inject_valid_i,
    input  logic [ 7:0] kill_ing_inject_session_i,
    input  logic [15:0] kill_ing_inject_account_i,
    output logic        ing_kill_inject_ready_o,
    input  logic        kill_ing_abort_i,
    output logic        ing_kill_open_o,

    output beat_t   ing_beat_s1_o,
    output update_t ing_update_s1_o,
    output logic    ing_stat_frame_error_o,
    output logic    ing_stat_stall_o
);

  localparam int unsigned LaneShift = $clog2(LaneCount);
  localparam int unsigned LaneIndexWidth = (LaneCount > 1) ? LaneShift : 1;
  localparam int unsigned PositionWidth = BeatIndexWidth + LaneIndexWidth;
  localparam logic [CountWidth-1:0] QuoteCountMax = CountWidth'(MaxEntries);
  localparam logic [KeepWidth-1:0] KeepAll = '1;

  // Control state
  logic                                ready_q;
  logic                                open_q;
  logic                                ended_q;
  logic                                inject_slot_q;
  logic     [BeatIndexWidth-1:0]       index_q;
  logic     [BeatIndexWidth-1:0]       last_index_q;
  logic     [     KeepWidth-1:0]       last_keep_q;
  reason_e                             reason_q;
  logic     [   MsgTagWidth-1:0]       tag_q;
  msg_ctx_t                            ctx_q;

  logic     [  SessionCount-1:0]       seq_known_q;
  logic     [  SessionCount-1:0][31:0] seq_expected_q;

  // Handshake
  logic                                accept;
  logic                                first;
  logic                                inject_fire;
  logic                                abort_take;
  logic                                abort_beat;

  assign accept = ing_tvalid_i && ready_q;
  assign first = !open_q;
  assign inject_fire = inject_slot_q && kill_ing_inject_valid_i;

  // An abort in the cycle that brings the message's tlast comes too late, so the message ends
  // normally. An abort with no beat accepted emits a keep-zero beat to carry the error.
  assign abort_take = kill_ing_abort_i && open_q && !ended_q && !(accept && ing_tlast_i);
  assign abort_beat = abort_take && !accept;

  // A kill abort ends the message with reason KILL unless its header already gave one
  reason_e abort_reason;

  assign abort_reason = (reason_q == RsnNone) ? RsnKill : reason_q;

  // Header fields
  msg_header_t                      header;
  logic                             type_ok;
  logic                             count_ok;
  logic                             shape_ok;
  logic        [BeatIndexWidth-1:0] header_last_index;
  logic        [     LaneCount-1:0] header_last_lanes;
  logic        [     KeepWidth-1:0] header_last_keep;
  logic                             header_frame_error;

  assign header = msg_header_t'(ing_tdata_i[LaneWidth-1:0]);

  always_comb begin
    type_ok  = 1'b1;
    count_ok = 1'b0;
    unique case (header.msg_type)
      MsgNewOrder, MsgReplace:  count_ok = header.count == CountWidth'(1);
      MsgCancel, MsgMassCancel: count_ok = header.count == '0;
      MsgMassQuote:             count_ok = header.count != '0 && header.count <= QuoteCountMax;
      default:                  type_ok = 1'b0;
    endcase
  end

  assign shape_ok = type_ok && count_ok;
  assign header_last_index = BeatIndexWidth'(header.count >> LaneShift);

  // Lanes used by the last beat
  logic [CountWidth-1:0] header_last_lane;

  assign header_last_lane = header.count & CountWidth'(LaneCount - 1);

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      header_last_lanes[lane] = CountWidth'(lane) <= header_last_lane;
      header_last_keep[lane*LaneBytes+:LaneBytes] = {LaneBytes{header_last_lanes[lane]}};
    end
  end

  assign header_frame_error = shape_ok
      && ((ing_tlast_i != (header_last_index == '0))
          || (ing_tkeep_i != ((header_last_index == '0) ? header_last_keep : KeepAll)));

  // Session and sequence. A header's sequence write lands one edge late, through a pending
  // register, so that the subtract that decides it runs from flops and not from the port. The
  // header behind it sees the pending write forwarded, and checks only for equality.
  logic [SessionWidth-1:0] session;
  logic                    session_ok;
  logic                    pending_valid_q;
  logic [SessionWidth-1:0] pending_session_q;
  logic [            31:0] pending_seq_q;
  logic                    pending_known_q;
  logic [            31:0] pending_expected_q;
  logic                    pending_advance;
  logic [            31:0] pending_next;

  assign session = header.session[SessionWidth-1:0];
  assign session_ok = header.session < 8'(SessionCount) && csr_ing_session_enable_i[session];

  assign pending_advance = pending_valid_q
      && (!pending_known_q || (pending_seq_q - pending_expected_q) < 32'h8000_0000);
  assign pending_next = pending_seq_q + 32'd1;

  // Sequence state as the header in this cycle sees it
  logic [SessionCount-1:0]       seq_known_now;
  logic [SessionCount-1:0][31:0] seq_expected_now;
  logic [SessionCount-1:0]       seq_match_now;

  always_comb begin
    for (int s = 0; s < SessionCount; s++) begin
      if (pending_advance && pending_session_q == SessionWidth'(s)) begin
        seq_known_now[s] = 1'b1;
        seq_expected_now[s] = pending_next;
      end else begin
        seq_known_now[s] = seq_known_q[s];
        seq_expected_now[s] = seq_expected_q[s];
      end
      seq_match_now[s] = header.seq_num == seq_expected_now[s];
    end
  end

  logic seq_ok;
  logic seq_candidate;

  assign seq_ok = !seq_known_now[session] || seq_match_now[session];
  assign seq_candidate = accept && first && type_ok && session_ok
      && !csr_ing_seq_resync_i[session];

  // Message reason, first failing check
  reason_e header_reason;

  always_comb begin
    if (!type_ok) begin
      header_reason = RsnType;
    end else if (!count_ok || header_frame_error) begin
      header_reason = RsnLength;
    end else if (!session_ok) begin
      header_reason = RsnSession;
    end else if (!seq_ok) begin
      header_reason = RsnSequence;
    end else begin
      header_reason = RsnNone;
    end
  end

  // Body beat checks
  logic body_last;
  logic body_frame_error;
  logic check_error;
  logic beat_error;
  logic header_error;

  assign body_last = index_q == last_index_q;
  assign body_frame_error = !ended_q
      && ((ing_tlast_i != body_last) || (ing_tkeep_i != (body_last ? last_keep_q : KeepAll)));

  assign check_error = accept && (first ? header_frame_error : body_frame_error);
  assign beat_error = check_error || abort_take;
  assign header_error = !shape_ok || header_frame_error;

  // Entry positions
  logic [BeatIndexWidth-1:0]                      beat_index;
  logic [    CountWidth-1:0]                      beat_count;
  logic                                           beat_entries;
  logic [     LaneCount-1:0]                      entry_valid;
  logic [     LaneCount-1:0][EntryIndexWidth-1:0] entry_index;

  // The beat that reveals a kill abort keeps its entries. They are never judged, because the beat
  // carries the message reason, but they still touch their slots.
  assign beat_index   = first ? '0 : index_q;
  assign beat_count   = first ? header.count : ctx_q.header.count;
  assign beat_entries = (first ? shape_ok : !ended_q) && !check_error;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [PositionWidth-1:0] position;
      position = (PositionWidth'(beat_index) << LaneShift) | PositionWidth'(lane);
      entry_valid[lane] = beat_entries && position != '0 && CountWidth'(position) <= beat_count;
      entry_index[lane] = EntryIndexWidth'(position - PositionWidth'(1));
    end
  end

  // Injected mass cancel
  msg_header_t inject_header;

  always_comb begin
    inject_header = '0;
    inject_header.msg_type = MsgMassCancel;
    inject_header.session = kill_ing_inject_session_i;
    inject_header.account = kill_ing_inject_account_i;
    inject_header.flags = HeaderFlagInjected;
  end

  // Next beat
  logic  beat_load;
  beat_t beat_d;
  beat_t beat_q;
  logic  beat_valid_q;

  assign beat_load = accept || inject_fire || abort_beat;

  always_comb begin
    beat_d = '0;
    beat_d.valid = 1'b1;
    if (inject_fire) begin
      beat_d.first = 1'b1;
      beat_d.last = 1'b1;
      beat_d.inject = 1'b1;
      beat_d.msg_reason = RsnNone;
      beat_d.msg.tag = tag_q;
      beat_d.msg.sof_time = tod_ns_i;
      beat_d.msg.header = inject_header;
      beat_d.keep = KeepWidth'({LaneBytes{1'b1}});
      beat_d.data = DataWidth'(inject_header);
    end else if (abort_beat) begin
      beat_d.frame_error = 1'b1;
      beat_d.msg_reason = abort_reason;
      beat_d.index = index_q;
      beat_d.msg = ctx_q;
    end else begin
      beat_d.first = first;
      beat_d.last = ing_tlast_i;
      beat_d.discard = !first && ended_q;
      beat_d.frame_error = beat_error;
      beat_d.msg_reason = first ? header_reason
          : ((abort_take && !check_error) ? abort_reason : reason_q);
      beat_d.index = beat_index;
      beat_d.msg = ctx_q;
      if (first) begin
        beat_d.msg.tag = tag_q;
        beat_d.msg.sof_time = tod_ns_i;
        beat_d.msg.header = header;
      end
      beat_d.entry_valid = entry_valid;
      beat_d.entry_index = entry_index;
      beat_d.keep = ing_tkeep_i;
      beat_d.data = ing_tdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_q <= beat_d;
    end
  end

  always_comb begin
    ing_beat_s1_o = beat_q;
    ing_beat_s1_o.valid = beat_valid_q;
  end

  // Message state
  logic open_d;
  logic ended_d;

  assign open_d  = accept ? !ing_tlast_i : open_q;
  assign ended_d = open_d && ((accept && first) ? header_error : ended_q || beat_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      open_q  <= open_d;
      ended_q <= ended_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      last_index_q <= '0;
      last_keep_q <= '0;
      reason_q <= RsnNone;
    end else if (accept) begin
      index_q <= first ? BeatIndexWidth'(1) : index_q + BeatIndexWidth'(1);
      if (first) begin
        last_index_q <= header_last_index;
        last_keep_q <= header_last_keep;
        reason_q <= header_reason;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && first) begin
      ctx_q.tag <= tag_q;
      ctx_q.sof_time <= tod_ns_i;
      ctx_q.header <= header;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if ((accept && first) || inject_fire) begin
      tag_q <= tag_q + MsgTagWidth'(1);
    end
  end

  // Pending sequence write. A resync at the header's own edge cancels it, as it would win there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= seq_candidate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_candidate) begin
      pending_session_q <= session;
      pending_seq_q <= header.seq_num;
      pending_known_q <= seq_known_now[session];
      pending_expected_q <= seq_expected_now[session];
    end
  end

  // Sequence state, a resync wins over a pending write at the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_known_q <= '0;
    end else begin
      for (int s = 0; s < SessionCount; s++) begin
        if (csr_ing_seq_resync_i[s]) begin
          seq_known_q[s] <= 1'b0;
        end else if (pending_advance && pending_session_q == SessionWidth'(s)) begin
          seq_known_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SessionCount; s++) begin
      if (pending_advance && pending_session_q == SessionWidth'(s)) begin
        seq_expected_q[s] <= pending_next;
      end
    end
  end

  // Ready and kill injection slot. Injection waits only for room in the egress path, because a
  // mass cancel adds no notice or slot write, and account kills can queue far more of them than
  // the egress credit margin holds.
  logic inject_slot_d;

  assign inject_slot_d = top_ing_init_done_i && kill_ing_inject_valid_i && !dec_ing_egress_full_i
      && (!open_d || ended_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_slot_q <= 1'b0;
    end else begin
      inject_slot_q <= inject_slot_d;
    end
  end

  // The ready drives the port, so it is cleared by the reset pin at once and held clear until
  // the internal reset ends. The units reach their reset only at the first edge when the
  // synchronizer starts out asserted, and the port must be low before that edge.
  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rst_ni && top_ing_init_done_i && !top_ing_hold_i && !inject_slot_d;
    end
  end

  assign ing_tready_o = ready_q;
  assign ing_kill_inject_ready_o = inject_slot_q;
  assign ing_kill_open_o = open_q && !ended_q;

  // Update markers
  logic                      update_pop;
  update_kind_e              update_kind_q;
  logic         [15:0]       update_index_q;
  logic         [ 7:0][31:0] update_data_q;

  assign update_pop = ready_q && !open_q && csr_ing_update_valid_i && ref_ing_update_ready_i
      && acct_ing_update_ready_i;
  assign ing_csr_update_pop_o = update_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_kind_q <= UpdNone;
    end else begin
      update_kind_q <= update_pop ? csr_ing_update_i.kind : UpdNone;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_pop) begin
      update_index_q <= csr_ing_update_i.index;
      update_data_q  <= csr_ing_update_i.data;
    end
  end

  always_comb begin
    ing_update_s1_o.kind  = update_kind_q;
    ing_update_s1_o.index = update_index_q;
    ing_update_s1_o.data  = update_data_q;
  end

  // Statistics
  logic stat_frame_error_q;
  logic stat_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_frame_error_q <= 1'b0;
      stat_stall_q <= 1'b0;
    end else begin
      stat_frame_error_q <= check_error;
      stat_stall_q <= ing_tvalid_i && !ready_q;
    end
  end

  assign ing_stat_frame_error_o = stat_frame_error_q;
  assign ing_stat_stall_o = stat_stall_q;

endmodule

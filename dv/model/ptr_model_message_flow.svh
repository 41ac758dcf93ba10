// Ingress framing, message checks, verdicts, notices and audit records
virtual class ptr_model_message_flow extends ptr_model_entry;

  function void process_ingress(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep,
                                bit last, bit [63:0] tod);
    if (discard_to_last) begin
      if (last) discard_to_last = 1'b0;
      framer_discard(e);
      return;
    end
    if (current == null) start_message(e, data, keep, last, tod);
    else continue_message(e, data, keep, last);
  endfunction

  // Keep pattern of beat index, all ones but in the last expected beat
  function bit [KeepWidth-1:0] expected_keep(int index);
    int lanes;
    if (index < current.expected_beats - 1) return '1;
    lanes = int'(current.count) + 1 - (current.expected_beats - 1) * LaneCount;
    return lanes_keep(lanes);
  endfunction

  function bit framing_ok(int index, bit [KeepWidth-1:0] keep, bit last);
    bit is_last;
    is_last = index == current.expected_beats - 1;
    return (last == is_last) && (keep == expected_keep(index));
  endfunction

  function void start_message(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep,
                              bit last, bit [63:0] tod);
    bit [WordBits-1:0] header;
    bit type_ok;
    bit count_ok;
    bit session_ok;
    bit framing_error;
    bit [7:0] reason;
    ptr_model_message msg;

    msg = new();
    current = msg;
    message_number++;
    msg.id = message_number;
    msg.t_first = e;
    msg.beat_edges.push_back(e);
    msg.tod = tod;
    msg.beats_taken = 1;
    header = word_of(data, 0);
    msg.msg_type = header[7:0];
    msg.session = header[15:8];
    msg.count = header[31:16];
    msg.seq_number = header[63:32];
    msg.account = header[79:64];
    msg.flags = header[95:80];
    msg.client = header[127:96];
    msg.single_order = msg.msg_type == TypeNewOrder || msg.msg_type == TypeReplace;
    if (msg.single_order || msg.msg_type == TypeCancel) begin
      order_edges.push_back(e);
      if (order_edges.size() > 16) void'(order_edges.pop_front());
    end
    msg.reject_mode = account_valid(msg.account) && account_row(msg.account).reject_mode;
    if (msg.msg_type >= TypeNewOrder && msg.msg_type <= TypeReplace) begin
      order_banks.read(0, int'(order_set(msg.account, msg.client) % 4), e + 1);
    end

    // Type and count
    type_ok = msg.msg_type >= TypeNewOrder && msg.msg_type <= TypeMassCancel;
    case (msg.msg_type)
      TypeNewOrder, TypeReplace: count_ok = msg.count == 1;
      TypeCancel, TypeMassCancel: count_ok = msg.count == 0;
      TypeMassQuote: count_ok = msg.count >= 1 && int'(msg.count) <= MaxEntries;
      default: count_ok = 1'b0;
    endcase
    reason = ReasonNone;
    framing_error = 1'b0;
    if (!type_ok) reason = ReasonType;
    else if (!count_ok) reason = ReasonLength;
    if (reason != ReasonNone) begin
      msg.discarding = 1'b1;
    end else begin
      msg.expected_beats = (int'(msg.count) + LaneCount) / LaneCount;
      if (!framing_ok(0, keep, last)) begin
        reason = ReasonLength;
        count(CountFramingErrors, e + FramingCountDelay);
        framing_error = 1'b1;
      end
    end

    // Session and sequence, the sequence state moves whatever else happens
    session_ok = int'(msg.session) < SessionCount && eff_session_enable[int'(msg.session)];
    if (reason == ReasonNone && !session_ok) reason = ReasonSession;
    if (type_ok && session_ok) begin
      if (!sequence_step(msg) && reason == ReasonNone) reason = ReasonSequence;
    end

    // Remaining header checks in table order
    if (reason == ReasonNone && !account_valid(msg.account)) reason = ReasonAccount;
    if (reason == ReasonNone && kill_seen.in_scope(msg.session, msg.account)) reason = ReasonKill;
    if (reason == ReasonNone && !throttle_take(msg)) reason = ReasonThrottle;
    if (reason == ReasonNone && fenced(msg)) reason = ReasonFence;
    // Open-order checks, on the table as of edge f and the single orders still in flight
    begin
      bit open;
      bit open_or_new;
      bit [7:0] order_reason;
      open = orders.exists(order_key(msg.account, msg.client));
      open_or_new = open || order_in_flight(e, 1, 1'b0, msg.account, msg.client);
      order_reason = ReasonNone;
      case (msg.msg_type)
        TypeNewOrder: begin
          msg.order_set_full = order_set_full(
              msg.account, msg.client, set_ways_in_flight(e, msg.account, msg.client)
          );
          if (open_or_new) order_reason = ReasonDuplicate;
        end
        TypeCancel: if (!open_or_new) order_reason = ReasonUnknownId;
        TypeReplace: begin
          if (!open || order_in_flight(e, 2, 1'b1, msg.account, msg.client)) begin
            order_reason = ReasonUnknownId;
          end
        end
        default: ;
      endcase
      msg.order_checks_ok = order_reason == ReasonNone && !msg.order_set_full;
      if (reason == ReasonNone) reason = order_reason;
    end
    msg.header_reason = reason;
    held_at_header(e);
    if (msg.msg_type == TypeMassQuote &&
        !(reason inside {ReasonType, ReasonLength, ReasonSession, ReasonSequence})) begin
      quote_message_t quote_message;
      quote_message = '{
          id: msg.id,
          account: msg.account,
          session: msg.session,
          sequence_bits: msg.seq_number[23:0],
          t_first: e,
          t_last: -1
      };
      quote_messages.push_back(quote_message);
      if (quote_messages.size() > 8) void'(quote_messages.pop_front());
    end

    // A framing error ends the message at the beat that shows it, the rest is discarded
    if (framing_error) begin
      finish(e);
      discard_to_last = !last;
      return;
    end
    if (msg.discarding) begin
      if (last) finish(e);
      return;
    end
    if (e == kill_abort_edge && msg.expected_beats > 1) begin
      kill_reveal(e, data, keep, 1'b1);
      return;
    end
    take_beat(e, 0, data, keep);
    if (current != null && msg.beats_seen == msg.expected_beats) finish(e);
  endfunction

  function void continue_message(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep,
                                 bit last);
    int index;
    current.beats_taken++;
    current.beat_edges.push_back(e);
    held_at_header(e);
    if (current.discarding) begin
      if (last) finish(e);
      return;
    end
    index = current.beats_seen;
    if (!framing_ok(index, keep, last)) begin
      count(CountFramingErrors, e + FramingCountDelay);
      current.beats_seen++;
      late_reject(e, ReasonLength, data, keep);
      finish(e);
      discard_to_last = !last;
      return;
    end
    if (e == kill_abort_edge && index < current.expected_beats - 1) begin
      kill_reveal(e, data, keep, 1'b1);
      return;
    end
    take_beat(e, index, data, keep);
    if (current != null && current.beats_seen == current.expected_beats) finish(e);
  endfunction

  // Judge the entries of a good beat and keep it for egress
  function void take_beat(longint e, int index, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep);
    bit [DataWidth-1:0] out;
    out = data;
    current.beats_seen++;
    note_pool_reads(e, index, data);

    if (current.single_order && index * LaneCount <= 1 && index * LaneCount + LaneCount > 1) begin
      note_flight_order(e);
    end

    // A replace must keep its order's instrument and side and meet no report on its order,
    // known at the order entry's beat. Its entry passed the framer, so it still touches or
    // creates its slot for the way rule, also when it comes a beat after the header.
    if (replace_refused(e, index, data)) begin
      if (index == 0) begin
        current.header_reason = ReasonUnknownId;
      end else begin
        note_way_touches(e, index, data);
        late_reject(e, ReasonUnknownId, data, keep);
        return;
      end
    end
    collect_writes = 1'b1;
    beat_write_list.delete();
    if (current.header_reason != ReasonNone || current.late) note_way_touches(e, index, data);
    if (current.header_reason == ReasonNone && !current.late) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        int position;
        position = index * LaneCount + lane;
        if (position >= 1 && position <= int'(current.count)) begin
          bit [7:0] reason;
          reason = judge_entry(position - 1, word_of(data, lane));
          if (reason != ReasonNone && current.msg_type == TypeMassQuote && !current.reject_mode) begin
            out[WordBits*lane+96+:32] = '0;
          end
        end
      end
    end
    collect_writes = 1'b0;
    if (current.beat_row != null) begin
      current.beat_row.number = row_count;
      row_count++;
      current.rows.push_back(current.beat_row);
      current.beat_row = null;
    end
    pool.beat_writes(e, beat_write_list);
    note_beat_touches(e, index, data);
    current.out_data.push_back(out);
    current.out_keep.push_back(keep);
    current.out_edge.push_back(e);

    // A rejected single order is dropped whole in neutralize mode, or aborted if committed
    if (current.single_order && !current.reject_mode && current.header_reason == ReasonNone &&
        index == current.expected_beats - 1 && current.entry_reason[0] != ReasonNone) begin
      void'(current.out_data.pop_back());
      void'(current.out_keep.pop_back());
      void'(current.out_edge.pop_back());
      late_reject(e, ReasonNone, data, keep);
    end
  endfunction

  // An order entry beat that passed the framer and its own open-order checks holds its key for
  // the next two messages, whatever its later outcome
  function void note_flight_order(longint l);
    flight_order_t order;
    if (current.header_reason inside {ReasonType, ReasonLength, ReasonSession, ReasonSequence}) return;
    if (!current.order_checks_ok) return;
    order.l = l;
    order.msg_type = current.msg_type;
    order.account = current.account;
    order.client = current.client;
    flight_orders.push_back(order);
    while (flight_orders.size() > 0 && flight_orders[0].l < l - 2) void'(flight_orders.pop_front());
  endfunction

  function bit replace_refused(longint l, int index, bit [DataWidth-1:0] data);
    bit [WordBits-1:0] entry;
    order_t order;
    if (current.msg_type != TypeReplace || current.header_reason != ReasonNone || current.late)
      return 1'b0;
    if (index * LaneCount > 1 || index * LaneCount + LaneCount <= 1) return 1'b0;
    if (!orders.exists(order_key(current.account, current.client))) return 1'b0;

    // A fill, cancel or exchange reject of its order from l - 1 to l + 2
    foreach (pending_reports[i]) begin
      bit [255:0] packet;
      packet = pending_reports[i].data;
      if (pending_reports[i].r < l - 1 || pending_reports[i].r > l + 2) continue;
      if (packet[79:72] == 8'd0 || !(packet[7:0] inside {ReportFill, ReportCancel, ReportReject}))
        continue;
      if (packet[31:16] == current.account && packet[159:128] == current.client) return 1'b1;
    end
    entry = word_of(data, 1 - index * LaneCount);
    order = orders[order_key(current.account, current.client)];
    return entry[31:0] != order.instrument || entry[87:80] != {7'd0, order.sell};
  endfunction

  // Lane reads of the slot table at ingest, for the write pool, and of the instrument table
  function void note_pool_reads(longint e, int index, bit [DataWidth-1:0] data);
    int banks[LaneCount];
    int instruments[LaneCount];
    bit framer_passed;
    bit slot_message;
    framer_passed = current.header_reason != ReasonType && current.header_reason != ReasonLength &&
        current.header_reason != ReasonSession && current.header_reason != ReasonSequence;
    slot_message = current.msg_type == TypeMassQuote || current.single_order;
    for (int lane = 0; lane < LaneCount; lane++) begin
      int position;
      bit [WordBits-1:0] entry;
      banks[lane] = -1;
      instruments[lane] = -1;
      position = index * LaneCount + lane;
      entry = word_of(data, lane);
      if (position >= 1 && position <= int'(current.count) &&
          longint'(entry[31:0]) < longint'(InstrumentCount)) begin
        instruments[lane] = int'(entry[31:0]);
      end
      if (!framer_passed || !slot_message || position < 1 || position > int'(current.count))
        continue;
      entry = word_of(data, lane);
      if (longint'(entry[31:0]) >= longint'(InstrumentCount)) continue;
      banks[lane] = int'(slot_set(current.account, entry[31:0]) & (SlotBankCount - 1));
    end
    pool.beat_reads(e, banks);
    instrument_store.beat_reads(e, instruments);
    if (instruments[0] >= 0) md_lane0_read[e+1] = 1'b1;
  endfunction

  // Entries not judged still touch their slots' ways when they passed the framer
  function void note_way_touches(longint e, int index, bit [DataWidth-1:0] data);
    if (current.header_reason inside {ReasonType, ReasonLength, ReasonSession, ReasonSequence}) return;
    if (!account_valid(current.account)) return;
    for (int lane = 0; lane < LaneCount; lane++) begin
      int position;
      bit [WordBits-1:0] entry;
      position = index * LaneCount + lane;
      if (position < 1 || position > int'(current.count)) continue;
      entry = word_of(data, lane);
      if (!instrument_valid(entry[31:0])) continue;
      touch_way(slot_key(current.account, entry[31:0]), e, lane);
    end
  endfunction

  // Quote entries that touch their slots for the in-flight rule of reports, whatever their
  // message's later outcome
  function void note_beat_touches(longint e, int index, bit [DataWidth-1:0] data);
    bit framer_passed;
    if (current.msg_type != TypeMassQuote || !account_valid(current.account)) return;
    framer_passed = current.header_reason == ReasonNone || current.header_reason == ReasonKill ||
        current.header_reason == ReasonThrottle || current.header_reason == ReasonFence;
    if (!framer_passed) return;
    for (int lane = 0; lane < LaneCount; lane++) begin
      int position;
      bit [WordBits-1:0] entry;
      position = index * LaneCount + lane;
      if (position < 1 || position > int'(current.count)) continue;
      entry = word_of(data, lane);
      if (!instrument_valid(entry[31:0])) continue;
      if (current.entry_judged[position-1] && current.entry_reason[position-1] == ReasonCapacity)
        continue;
      note_touch(slot_key(current.account, entry[31:0]), e);
    end
  endfunction

  // Kill abort at k + 8 of a message still open after that edge. The beat taken at k + 8 reveals
  // it and leaves as received, or with no such beat the framer ends the message with a zero-keep
  // beat of its own, counted as taken at k + 8. The entries of the revealing beat are not judged,
  // but the beat has no framing error, so its lanes still read the slot and instrument tables,
  // and its entries touch their slots for the way rule and for reports in flight. The framer's
  // own beat carries no entry.
  function void kill_reveal(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep,
                            bit from_ingress);
    if (from_ingress) begin
      note_pool_reads(e, current.beats_seen, data);
      note_way_touches(e, current.beats_seen, data);
      note_beat_touches(e, current.beats_seen, data);
      current.beats_seen++;
    end
    late_reject(e, ReasonKill, data, keep, from_ingress);
    finish(e);
    discard_to_last = 1'b1;
  endfunction

  // A message-level rejection found after the first beat
  function void late_reject(longint e, bit [7:0] reason, bit [DataWidth-1:0] data,
                            bit [KeepWidth-1:0] keep, bit from_ingress = 1'b1);
    current.late = 1'b1;
    current.late_reason = reason;
    current.t_reveal = e;
    if (current.header_reason != ReasonNone) return;
    if (!current.reject_mode && e - current.t_first > CommitThreshold) begin
      exp_beat_t beat;
      commit_current();
      current.aborted = 1'b1;
      beat = '{
          due: e + LatencyL,
          deadline: 0,
          data: data,
          keep: keep,
          compare: keep,
          last: 1'b1,
          user: 1'b1,
          message: current.id,
          first: current.flushed == 0,
          held: 1'b0,
          t_first: current.t_first,
          t_last: e
      };
      egress_q.push_back(beat);
      if (from_ingress) current.beats_out++;
    end
    restore(current, e);
  endfunction

  // Hand neutralize beats to the expected egress queue
  function void commit_current();
    if (current.header_reason != ReasonNone || current.reject_mode || current.late) return;
    current.committed = 1'b1;
    while (current.flushed < current.out_data.size()) begin
      exp_beat_t beat;
      int i;
      i = current.flushed;
      beat = '{
          due: current.out_edge[i] + LatencyL,
          deadline: 0,
          data: current.out_data[i],
          keep: current.out_keep[i],
          compare: current.out_keep[i],
          last: 1'b0,
          user: 1'b0,
          message: current.id,
          first: i == 0,
          held: 1'b0,
          t_first: current.t_first,
          t_last: -1
      };
      beat.last = current.beats_seen == current.expected_beats && i == current.out_data.size() - 1;
      egress_q.push_back(beat);
      current.beats_out++;
      current.flushed++;
    end
  endfunction

  // Verdict at the end of the message
  function void finish(longint e);
    ptr_model_message msg;
    bit [7:0] reason;
    bit [7:0] flags;
    bit dropped;
    bit rejected_entries;

    msg = current;
    current = null;
    msg.t_last = e;
    foreach (quote_messages[i]) if (quote_messages[i].id == msg.id) quote_messages[i].t_last = e;
    if (msg.msg_type == TypeMassQuote) begin
      quote_end_edges.push_back(e);
      if (quote_end_edges.size() > 16) void'(quote_end_edges.pop_front());
    end
    count(CountMsgIn, e + MessageCountDelay);
    rejected_entries = msg.any_entry_rejected();
    flags = 8'h00;
    dropped = 1'b0;

    if (msg.header_reason != ReasonNone) begin
      reason  = msg.header_reason;
      dropped = 1'b1;
    end else if (msg.late) begin
      reason = msg.late_reason;
      if (msg.reject_mode && reason == ReasonNone) reason = ReasonEntry;
      dropped = !msg.aborted;
      if (msg.aborted && rejected_entries && msg.msg_type == TypeMassQuote)
        flags |= FlagNeutralized;
    end else if (msg.reject_mode && rejected_entries) begin
      reason  = ReasonEntry;
      dropped = 1'b1;
      restore(msg, e);
    end else begin
      reason = ReasonNone;
      if (rejected_entries) flags |= FlagNeutralized;
      release_message(msg);
    end

    if (dropped) flags |= FlagDropped;
    if (msg.aborted) flags |= FlagAborted;
    // Counted at the decision, t_last + 6, whenever egress takes the beats
    if (dropped) count(CountMsgDropped, e + MessageCountDelay);
    else if (msg.aborted) count(CountMsgAborted, e + MessageCountDelay);
    else count(CountMsgPassed, e + MessageCountDelay);

    // Fence after a mass quote dropped for its entries or for a framing error past its first
    // beat, and after any abort. A single order dropped for its entry and a message rejected at
    // its header wrote nothing, so they fence nothing.
    if (sets_fence(msg, reason, dropped)) begin
      fence_after[int'(msg.account)] = msg.t_first;
      fence_until[int'(msg.account)] = e + SelectDelay + FenceBase + fence_beats(msg.count);
    end

    if (reason != ReasonNone || flags != 8'h00) begin
      emit_notice(msg, reason, flags);
    end
    if (verbose) begin
      $display(
          "[model] message %0d type %0d session %0d seq %0d account %0d count %0d edges %0d to %0d: reason %h flags %h",
          msg.id, msg.msg_type, msg.session, msg.seq_number, msg.account, msg.count, msg.t_first,
          e, reason, flags);
    end
    emit_audit(msg, reason, flags);
    held_drops(msg, dropped);
  endfunction

  // The beat of the current message taken at e leaves the egress count as soon as its fate is
  // known from the header: at t + L when the framer discards it after a type or count error, and
  // at its due edge t + L when a neutralize-mode message is dropped at its header. A message held
  // in reject-message mode is discarded at t_last + M, known only at its end.
  function void held_at_header(longint e);
    if (current.discarding) begin
      framer_discard(e);
    end else if (current.header_reason != ReasonNone && !current.reject_mode) begin
      dropped_beat(e + LatencyL);
      current.dropped_early = 1'b1;
    end
  endfunction

  // Beats of a message that leave no egress. A dropped message's beats are discarded at their due
  // edge, t + L or, held, t_last + M, the beat that revealed a framing error or a kill abort with
  // them. The framer's zero-keep beat counts from k + 9.
  function void held_drops(ptr_model_message msg, bit dropped);
    if (msg.late && msg.late_reason == ReasonKill && msg.beat_edges[$] != msg.t_last) begin
      held_change(msg.t_last + 1, 1);
      if (dropped) dropped_beat(msg.t_last + (msg.reject_mode ? LatencyM : LatencyL));
    end
    if (msg.discarding || msg.dropped_early) return;
    if (msg.beats_out != 0) begin
      if (msg.beats_taken > msg.beats_out) begin
        $error("[model] message %0d: %0d beats taken and %0d sent", msg.id, msg.beats_taken,
               msg.beats_out);
      end
      return;
    end
    if (!dropped) return;
    foreach (msg.beat_edges[i]) begin
      dropped_beat(msg.reject_mode ? msg.t_last + LatencyM : msg.beat_edges[i] + LatencyL);
    end
  endfunction

  function void release_message(ptr_model_message msg);
    if (msg.reject_mode) begin
      for (int i = 0; i < msg.out_data.size(); i++) begin
        exp_beat_t beat;
        beat = '{
            due: msg.t_last + LatencyM,
            deadline: 0,
            data: msg.out_data[i],
            keep: msg.out_keep[i],
            compare: msg.out_keep[i],
            last: i == msg.out_data.size() - 1,
            user: 1'b0,
            message: msg.id,
            first: i == 0,
            held: 1'b1,
            t_first: msg.t_first,
            t_last: msg.t_last
        };
        egress_q.push_back(beat);
        msg.beats_out++;
      end
    end else begin
      ptr_model_message saved;
      saved = current;
      current = msg;
      msg.committed = 1'b1;
      commit_current();
      current = saved;
    end
  endfunction

  // Notice words packed into beats like a message
  function void emit_notice(ptr_model_message msg, bit [7:0] reason, bit [7:0] flags);
    bit [WordBits-1:0] words[$];
    bit [WordBits-1:0] word;
    int entries;
    int beats;
    int judged;
    int bitmap_bytes;
    entries = (int'(msg.count) > MaxEntries) ? MaxEntries : int'(msg.count);

    word = '0;
    word[7:0] = msg.msg_type;
    word[15:8] = msg.session;
    word[31:16] = msg.count;
    word[63:32] = msg.seq_number;
    word[79:64] = msg.account;
    word[87:80] = reason;
    word[95:88] = flags;
    word[127:96] = msg.client;
    words.push_back(word);

    // Bitmap bytes, then one reason byte per judged entry
    judged = 0;
    for (int j = 0; j < entries; j++) if (msg.entry_judged[j]) judged = j + 1;
    bitmap_bytes = (judged + 7) / 8;
    for (int w = 0; w < (bitmap_bytes + judged + 15) / 16; w++) begin
      word = '0;
      for (int b = 0; b < 16; b++) begin
        int at;
        at = 16 * w + b;
        if (at < bitmap_bytes) begin
          for (int k = 0; k < 8; k++) word[8*b+k] = msg.entry_reason[8*at+k] != ReasonNone;
        end else if (at < bitmap_bytes + judged) begin
          word[8*b+:8] = msg.entry_reason[at-bitmap_bytes];
        end
      end
      words.push_back(word);
    end

    beats = (words.size() + LaneCount - 1) / LaneCount;
    for (int i = 0; i < beats; i++) begin
      exp_beat_t beat;
      int used;
      beat = '{
          due: msg.t_last + NoticeDelay,
          deadline: 0,
          data: '0,
          keep: '0,
          compare: '0,
          last: i == beats - 1,
          user: 1'b0,
          message: msg.id,
          first: i == 0,
          held: 1'b0,
          t_first: msg.t_first,
          t_last: msg.t_last
      };
      used = 0;
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (i * LaneCount + lane < words.size()) begin
          beat.data[WordBits*lane+:WordBits] = words[i*LaneCount+lane];
          used++;
        end
      end
      beat.keep = lanes_keep(used);
      beat.compare = beat.keep;
      notice_q.push_back(beat);
    end
  endfunction

  function void emit_audit(ptr_model_message msg, bit [7:0] reason, bit [7:0] flags);
    exp_audit_t record;
    bit [15:0] reason_set;
    int entries;
    entries = (int'(msg.count) > MaxEntries) ? MaxEntries : int'(msg.count);
    reason_set = '0;
    record.data = '0;
    record.data[63:0] = msg.tod;
    record.data[71:64] = msg.msg_type;
    record.data[79:72] = msg.session;
    record.data[95:80] = msg.count;
    record.data[127:96] = msg.seq_number;
    record.data[143:128] = msg.account;
    record.data[151:144] = reason;
    record.data[159:152] = flags;
    record.data[191:160] = msg.client;
    for (int j = 0; j < entries; j++) begin
      if (msg.entry_reason[j] >= ReasonInstrument && msg.entry_reason[j] <= ReasonReference) begin
        reason_set[int'(msg.entry_reason[j])-int'(ReasonInstrument)] = 1'b1;
      end
      if (msg.entry_judged[j] && msg.entry_reason[j] == ReasonNone) record.data[208+j] = 1'b1;
    end
    record.data[207:192] = reason_set;
    record.length = (entries > 176) ? 64 : (entries > 48) ? 48 : 32;
    record.time_known = 1'b1;
    record.number = audit.make(msg.t_last + LatencyM, int'(record.length));
    exp_audit_q.push_back(record);
  endfunction

  // Sequence rule, returns 1 when the message passes
  function bit sequence_step(ptr_model_message msg);
    int s;
    int difference;
    s = int'(msg.session);
    if (!sequence_known[s]) begin
      sequence_known[s] = 1'b1;
      sequence_expected[s] = msg.seq_number + 1;
      return 1'b1;
    end
    if (msg.seq_number == sequence_expected[s]) begin
      sequence_expected[s] = msg.seq_number + 1;
      return 1'b1;
    end
    difference = int'(msg.seq_number - sequence_expected[s]);
    if (difference > 0) sequence_expected[s] = msg.seq_number + 1;
    return 1'b0;
  endfunction

  static function bit sets_fence(ptr_model_message msg, bit [7:0] reason, bit dropped);
    bit late_framing;
    if (msg.header_reason != ReasonNone) return 1'b0;
    if (msg.aborted) return 1'b1;

    // A kill abort counts as an abort in either mode, dropped whole or not
    if (msg.late && msg.late_reason == ReasonKill) return 1'b1;
    if (msg.msg_type != TypeMassQuote || !dropped) return 1'b0;
    late_framing = msg.late && msg.late_reason == ReasonLength;
    return reason == ReasonEntry || late_framing;
  endfunction

  function bit fenced(ptr_model_message msg);
    int account;
    account = int'(msg.account);
    if (!fence_until.exists(account)) return 1'b0;
    return msg.t_first > fence_after[account] && msg.t_first <= fence_until[account];
  endfunction

  // Throttle buckets
  static function void refill(ref bucket_t bucket, input longint t);
    longint elapsed;
    if (!bucket.enabled) return;
    if (bucket.fresh) begin
      bucket.fresh = 1'b0;
      bucket.last  = t;
      return;
    end
    elapsed = (t > bucket.last) ? t - bucket.last : 0;
    if (elapsed > RefillCapNs) elapsed = RefillCapNs;
    bucket.level = bucket.level + elapsed * bucket.rate;
    if (bucket.level > bucket.rate * MicroPerToken) bucket.level = bucket.rate * MicroPerToken;
    if (t > bucket.last) bucket.last = t;
  endfunction

  static function bit bucket_holds(bucket_t bucket, longint tokens);
    return !bucket.enabled || bucket.level >= tokens * MicroPerToken;
  endfunction

  static function void bucket_take(ref bucket_t bucket, input longint tokens);
    if (bucket.enabled) bucket.level -= tokens * MicroPerToken;
  endfunction

  function bit throttle_take(ptr_model_message msg);
    bucket_t session_message;
    bucket_t session_entry;
    bucket_t account_message;
    bucket_t account_entry;
    longint t;
    longint entries;
    int s;
    int a;
    bit pass;
    s = int'(msg.session);
    a = int'(msg.account);
    t = longint'(msg.tod);
    entries = longint'(msg.count);
    session_message = '{default: 0};
    session_entry = '{default: 0};
    account_message = '{default: 0};
    account_entry = '{default: 0};
    if (session_message_buckets.exists(s)) begin
      session_message = session_message_buckets[s];
      session_entry   = session_entry_buckets[s];
    end
    if (account_message_buckets.exists(a)) begin
      account_message = account_message_buckets[a];
      account_entry   = account_entry_buckets[a];
    end
    refill(session_message, t);
    refill(session_entry, t);
    refill(account_message, t);
    refill(account_entry, t);
    pass = bucket_holds(session_message, 1) && bucket_holds(account_message, 1) &&
        bucket_holds(session_entry, entries) && bucket_holds(account_entry, entries);
    if (pass) begin
      bucket_take(session_message, 1);
      bucket_take(account_message, 1);
      bucket_take(session_entry, entries);
      bucket_take(account_entry, entries);
    end
    if (session_message_buckets.exists(s)) begin
      session_message_buckets[s] = session_message;
      session_entry_buckets[s]   = session_entry;
    end
    if (account_message_buckets.exists(a)) begin
      account_message_buckets[a] = account_message;
      account_entry_buckets[a]   = account_entry;
    end
    return pass;
  endfunction

endclass

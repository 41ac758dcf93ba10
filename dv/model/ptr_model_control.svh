// Edge handling, register file, updates and kill
virtual class ptr_model_control extends ptr_model_message_flow;

  // A direct write at edge w reaches the headers and entries of the beats accepted from
  // w + direct_seen_lag on. The specification lets that edge lie anywhere from w - 2 to w + 2,
  // so a test may set it and try another after a disagreement.
  int direct_seen_lag = DirectDelay;

  // While a trial runs, the scoreboard counts its disagreements here instead of failing
  bit trial;
  int trial_errors;

  // The last W handshake of each address
  longint write_edge_of[int];

  // Edge e as seen at the ports. Register state, the framer and the marker rule follow the edge
  // itself, and the judging of beats and reports runs JudgeLag edges behind.
  function void tick(longint e, bit ing_tready);
    input_edge = e;
    held_edge_of = e;
    level_held = update_q.size();
    applied_held = updates_applied;
    if (reset_flag) begin
      last_reset_edge = e;
      stepped_edge = e - JudgeLag;

      // The internal reset ends two edges after the last one that saw rst_ni low
      md.reset_at(e + 1);
    end
    reset_flag = 1'b0;
    if (ing_tready && !init_seen) init_edge = e - 1;
    if (ing_tready) init_seen = 1'b1;
    ready_at[e] = ing_tready;

    // Watchdog expiry is judged for the previous edge, so a heartbeat at that edge wins. With no
    // heartbeat since, an all-scope unkill clears the watchdog kill and it is set again at once.
    if (reg_watchdog_period != 0 && !kill_now.all_watchdog &&
        (e - 1 - watchdog_start) >= longint'(reg_watchdog_period)) begin
      kill_event_t expiry;
      expiry = '{
          set_edge: e - 1,
          kill: 1'b1,
          scope: 2'd0,
          session: 8'd0,
          account: 16'd0,
          from_pin: 1'b0,
          from_watchdog: 1'b1
      };
      raise_kill(expiry);
    end

    // A message still open at k + 8 is cut there, the rest discarded up to its tlast
    while (framer_abort_q.size() > 0 && framer_abort_q[0].set_edge + KillAbortDelay < e) begin
      void'(framer_abort_q.pop_front());
      framer.abort();
    end

    // A commit at this edge sees the queue as it was before the edge
    update_level_edge = update_q.size();

    // Marker rule, the tables change when the judging reaches this edge
    if (ing_tready && !framer.busy() && update_q.size() > 0 &&
        update_q[0].commit_edge <= e - MarkerDelay) begin
      update_t update;
      update = update_q.pop_front();
      scheduled_updates[e] = update;
      updates_applied++;
      if (update.kind == KindInstrument && int'(update.index) < InstrumentCount) begin
        instrument_store.add_update(int'(update.index) % 4, e + 1);
      end
      if (update.kind == KindMdClear) begin
        md.clear_at(e);
        count(CountMdClears, e + MdClearCountDelay);
      end
      if (verbose) begin
        $display("[model] update kind %0d index %0d committed at edge %0d applied at edge %0d",
                 update.kind, update.index, update.commit_edge, e);
      end
    end

    catch_up(e - JudgeLag);
    check_late_reads();
  endfunction

  // Judge every edge up to x, once all of its port events are in
  function void catch_up(longint x);
    while (stepped_edge < x) begin
      stepped_edge++;
      step(stepped_edge);
    end
  endfunction

  function void step(longint x);
    bit [31:0] enabled_after;
    now = x;
    order_banks.step(x);
    instrument_store.step(x);
    pool.step(x);
    if (pool.hold(x - 1)) pool_held_at[x] = 1'b1;
    peek_before_reports[x] = peek_view();
    apply_due_reports(x);
    peek_after_reports[x] = peek_view();
    peek_free_step[x] = takebacks.size() != 0 || scheduled_updates.exists(x);
    apply_restore_writes(x + 1);

    // Direct registers, in write order among those due
    for (int i = 0; i < direct_q.size(); i++) begin
      if (direct_q[i].effect_edge <= x) begin
        apply_direct(direct_q[i]);
        direct_q.delete(i);
        i--;
      end
    end

    // Kills reach new messages
    while (kill_pending_q.size() > 0 && kill_pending_q[0].set_edge + KillDelay <= x) begin
      kill_seen.apply(kill_pending_q.pop_front());
    end

    // Neutralize beats are committed once no late rejection can drop them whole
    if (current != null && x > current.t_first + CommitThreshold) commit_current();

    // Mass cancels: one enters at x when some waited after x - 2 and no message was open after
    // x - 1, and a kill's cancels wait from k + 6
    // Injection pauses with the egress path near full
    if (cancel_waiting_after.exists(x - 2) && cancel_waiting_after[x-2] && !message_open() &&
        egress_held(x - 1) < longint'(EgressBeats) - 32) begin
      inject_mass_cancel(x);
    end
    while (kill_join_q.size() > 0 && kill_join_q[0].set_edge + KillJoinDelay <= x) begin
      join_mass_cancels(kill_join_q.pop_front(), x);
    end

    // With no session enabled after x every waiting account is dropped at x, not when its
    // group would start, so ready is high again from the cycle after. This is the only drop:
    // the groups and joins of x come ahead of it, and every edge is stepped.
    enabled_after = session_enable_at(x);
    if (enabled_after[SessionCount-1:0] == '0) cancel_account.delete();
    cancel_waiting_after[x] = cancels_waiting();
    if (cancel_waiting_after.exists(x - 8)) cancel_waiting_after.delete(x - 8);

    if (scheduled_updates.exists(x)) begin
      apply_update(scheduled_updates[x]);
      scheduled_updates.delete(x);
    end

    // Kill abort at k + 8 of a message still open after that edge, revealed by the beat taken
    // there or by a zero-keep beat of the framer's own
    kill_abort_edge = -1;
    while (kill_abort_q.size() > 0 && kill_abort_q[0].set_edge + KillAbortDelay <= x) begin
      void'(kill_abort_q.pop_front());
      kill_abort_edge = x;
    end
    while (ingress_buffer.size() > 0 && ingress_buffer[0].edge_taken <= x) begin
      ingress_beat_t beat;
      beat = ingress_buffer.pop_front();
      process_ingress(beat.edge_taken, beat.data, beat.keep, beat.last, beat.tod);
    end
    if (kill_abort_edge == x && message_open()) kill_reveal(x, '0, '0, 1'b0);
    md_lanes_known = x + 1;
    md_peek_resolve();
    if (md_lane0_read.exists(x - MdLaneHistory)) md_lane0_read.delete(x - MdLaneHistory);

    restore_step(x);
    predict_ready(x);
    peek_after_step[x] = peek_view();
    if (peek_exact && !peek_result_made && x == peek_read_edge) make_peek_result();
    if (peek_after_step.exists(x - PeekHistory)) begin
      peek_after_step.delete(x - PeekHistory);
      peek_before_reports.delete(x - PeekHistory);
      peek_after_reports.delete(x - PeekHistory);
      peek_free_step.delete(x - PeekHistory);
    end
  endfunction

  // A message is open at the ingress, and not being discarded
  function bit message_open();
    return current != null && !current.discarding;
  endfunction

  // Time of day at edge e, which the audit records of injected mass cancels carry
  function void time_of_day(longint e, bit [63:0] tod);
    tod_at[e] = tod;
    if (tod_at.exists(e - 64)) tod_at.delete(e - 64);
  endfunction

  // Beats taken at the ingress are framed now and judged later
  function void ingress(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep, bit last,
                        bit [63:0] tod);
    ingress_beat_t beat;
    last_activity = e;
    last_ingress_edge = e;
    held_change(e, 1);
    framer.beat(data, keep, last);
    beat = '{edge_taken: e, data: data, keep: keep, last: last, tod: tod};
    ingress_buffer.push_back(beat);
  endfunction

  // Holds of ingress ready in the cycle that starts at x, certain and possible
  function void predict_ready(longint x);
    bit certain;
    bit possible;
    string why;
    certain = 1'b0;
    possible = 1'b0;
    why = "";
    if (x <= pool_inexact_until) begin
      possible = 1'b1;
    end else if (pool.hold(x)) begin
      certain = 1'b1;
      why = {why, " write pool"};
    end
    if (order_banks.hold(x)) begin
      certain = 1'b1;
      why = {why, " open-order bank"};
    end
    if (cancel_waiting_after.exists(x - 1) && cancel_waiting_after[x-1] && !message_open()) begin
      certain = 1'b1;
      why = {why, " mass cancels"};
    end
    if (restore_hold_at.exists(x) && restore_hold_at[x]) begin
      certain = 1'b1;
      why = {why, " restore"};
    end
    if (list_count_at.exists(x) && list_count_at[x] + quote_ends(x - 6, x - 1) >= 14) begin
      certain = 1'b1;
      why = {why, " restore list"};
    end
    if (init_seen && x >= init_edge && egress_held(x) >= longint'(EgressBeats) - 32) begin
      certain = 1'b1;
      why = {why, " egress path"};
    end
    if (instrument_store.hold_certain(x)) begin
      certain = 1'b1;
      why = {why, " instrument store"};
    end else if (instrument_store.hold_possible(x)) begin
      possible = 1'b1;
    end

    // Reset and init are not timed exactly
    if (!init_seen || x < init_edge) possible = 1'b1;
    hold_certain_at[x] = certain;
    hold_possible_at[x] = certain || possible;
    hold_reason_at[x] = why;
    if (hold_certain_at.exists(x - 64)) begin
      hold_certain_at.delete(x - 64);
      hold_possible_at.delete(x - 64);
      hold_reason_at.delete(x - 64);
    end
    if (ready_at.exists(x - 64)) ready_at.delete(x - 64);
  endfunction

  // Kill pin as sampled at edge e, two synchronizer flops
  function void kill_pin(longint e, bit level);
    bit pin_level;
    kill_pin_known = 1'b1;
    pin_level = pin_history[0];
    pin_history[0] = level;
    if (pin_level != kill_now.pin) begin
      kill_event_t pin_event;
      pin_event = '{
          set_edge: e,
          kill: pin_level,
          scope: 2'd0,
          session: 8'd0,
          account: 16'd0,
          from_pin: 1'b1,
          from_watchdog: 1'b0
      };
      if (pin_level) raise_kill(pin_event);
      else begin
        kill_change(pin_event);
        kill_pending_q.push_back(pin_event);
        kill_change_edge = e;
      end
    end
    pin_history[1] = pin_level;
  endfunction

  function void kill_change(kill_event_t kill_in);
    kill_now.apply(kill_in);
    kill_read_q.push_back(kill_in);
  endfunction

  // A read taken at edge a sees the kill fields as they stood after edge a - 1, and they change
  // one edge after the kill or unkill
  function void kill_read_at(longint a);
    while (kill_read_q.size() > 0 && kill_read_q[0].set_edge + 1 <= a - 1) begin
      kill_read.apply(kill_read_q.pop_front());
    end
  endfunction

  // Update queue level and count after edge a - 1. The testbench ticks edge a before the read.
  function int level_read_at(longint a);
    return (held_edge_of == a) ? level_held : update_q.size();
  endfunction

  function longint applied_read_at(longint a);
    return (held_edge_of == a) ? applied_held : updates_applied;
  endfunction

  function void raise_kill(kill_event_t kill_in);
    if (verbose) begin
      $display("[model] kill scope %0d session %0d account %0d set at edge %0d", kill_in.scope,
               kill_in.session, kill_in.account, kill_in.set_edge);
    end
    kill_change(kill_in);
    kill_pending_q.push_back(kill_in);
    kill_abort_q.push_back(kill_in);
    kill_join_q.push_back(kill_in);
    framer_abort_q.push_back(kill_in);
    kill_change_edge = kill_in.set_edge;
  endfunction

  function void apply_direct(direct_t write);
    case (write.addr)
      RegControl: eff_control = write.data;
      RegSessionEnable: eff_session_enable = write.data;
      RegSeqResync: begin
        foreach (sequence_known[s]) begin
          if (write.data[s]) sequence_known[s] = 1'b0;
        end
      end
      default: begin
        if (write.addr >= RegTickThreshold0 && write.addr <= RegTickShift3) begin
          int index;
          index = (int'(write.addr) - int'(RegTickThreshold0)) >> 3;
          if (write.addr[2]) eff_tick_shift[index] = write.data;
          else eff_tick_threshold[index] = write.data;
        end
      end
    endcase
  endfunction

  // Register map
  static function bit listed(bit [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= RegKillQueryResult) return 1'b1;
    if (addr >= RegTickThreshold0 && addr <= RegTickShift3) return 1'b1;
    if (addr >= RegStageIndex && addr <= RegUpdatesApplied) return 1'b1;
    if (addr >= RegAuditControl && addr <= RegAuditDrops) return 1'b1;
    if (addr >= RegMsgIn && addr <= RegFillsSaturated) return 1'b1;
    if (addr >= RegPeekAccount && addr <= RegPeekFlags) return 1'b1;
    if (addr >= RegMdRecords && addr <= RegMdPeekAge) return 1'b1;
    return 1'b0;
  endfunction

  static function bit [31:0] field_mask(bit [11:0] addr);
    case (addr)
      RegControl: return 32'h0000_0001;
      RegSessionEnable: return 32'((64'd1 << SessionCount) - 1);
      RegWatchdogPeriod: return 32'hffff_ffff;
      RegKillQuery: return 32'h0000_ffff;
      RegStageIndex: return 32'h0000_ffff;
      RegAuditControl: return 32'h0000_0001;
      RegAuditBaseLow: return 32'hffff_fff0;
      RegAuditBaseHigh: return 32'hffff_ffff;
      RegAuditSize: return 32'hffff_ffff;
      RegAuditTail: return 32'hffff_ffff;
      RegPeekAccount: return 32'h0000_ffff;
      RegPeekInstrument: return 32'hffff_ffff;
      RegMdPeekInstrument: return 32'hffff_ffff;
      default: begin
        if (addr >= RegTickThreshold0 && addr <= RegTickShift3) begin
          return addr[2] ? 32'h0000_1f1f : 32'hffff_ffff;
        end
        if (addr >= RegStageData0 && addr <= RegStageData7) return 32'hffff_ffff;
        return 32'h0;
      end
    endcase
  endfunction

  function bit [31:0] stored(bit [11:0] addr);
    case (addr)
      RegControl: return reg_control;
      RegSessionEnable: return reg_session_enable;
      RegWatchdogPeriod: return reg_watchdog_period;
      RegKillQuery: return reg_kill_query;
      RegStageIndex: return reg_stage_index;
      RegAuditControl: return reg_audit_control;
      RegAuditBaseLow: return reg_audit_base_low;
      RegAuditBaseHigh: return reg_audit_base_high;
      RegAuditSize: return reg_audit_size;
      RegAuditTail: return reg_audit_tail;
      RegPeekAccount: return reg_peek_account;
      RegPeekInstrument: return reg_peek_instrument;
      RegMdPeekInstrument: return reg_md_peek_instrument;
      default: begin
        if (addr >= RegTickThreshold0 && addr <= RegTickShift3) begin
          int index;
          index = (int'(addr) - int'(RegTickThreshold0)) >> 3;
          return addr[2] ? reg_tick_shift[index] : reg_tick_threshold[index];
        end
        if (addr >= RegStageData0 && addr <= RegStageData7) begin
          return reg_stage_data[(int'(addr)-int'(RegStageData0))>>2];
        end
        return 32'h0;
      end
    endcase
  endfunction

  function void store(longint e, bit [11:0] addr, bit [31:0] data);
    reg_previous[int'(addr)]   = stored(addr);
    reg_write_edge[int'(addr)] = e;
    case (addr)
      RegControl: reg_control = data;
      RegSessionEnable: reg_session_enable = data;
      RegWatchdogPeriod: reg_watchdog_period = data;
      RegKillQuery: reg_kill_query = data;
      RegStageIndex: reg_stage_index = data;
      RegAuditControl: reg_audit_control = data;
      RegAuditBaseLow: reg_audit_base_low = data;
      RegAuditBaseHigh: reg_audit_base_high = data;
      RegAuditSize: reg_audit_size = data;
      RegAuditTail: reg_audit_tail = data;
      RegPeekAccount: reg_peek_account = data;
      RegPeekInstrument: reg_peek_instrument = data;
      RegMdPeekInstrument: reg_md_peek_instrument = data;
      default: begin
        if (addr >= RegTickThreshold0 && addr <= RegTickShift3) begin
          int index;
          index = (int'(addr) - int'(RegTickThreshold0)) >> 3;
          if (addr[2]) reg_tick_shift[index] = data;
          else reg_tick_threshold[index] = data;
        end
        if (addr >= RegStageData0 && addr <= RegStageData7) begin
          reg_stage_data[(int'(addr)-int'(RegStageData0))>>2] = data;
        end
      end
    endcase
  endfunction

  // A register as it stood before a write at edge e
  function bit [31:0] held_before(longint e, bit [11:0] addr);
    if (reg_write_edge.exists(int'(addr)) && reg_write_edge[int'(addr)] == e) begin
      return reg_previous[int'(addr)];
    end
    return stored(addr);
  endfunction

  // The audit port at edge e, after the register writes of that edge. A start in the cycle
  // after e compares with the tail held in the cycle before it.
  function void audit_port(longint e, bit awvalid, bit awready, bit [63:0] awaddr, bit [7:0] awlen,
                           bit wvalid, bit wready, bit bvalid, bit bready, bit [1:0] bresp);
    bit [31:0] control;
    control = held_before(e, RegAuditControl);
    audit.edge_step(e, control[0], {reg_audit_base_high, reg_audit_base_low[31:4], 4'h0},
                    reg_audit_size, held_before(e, RegAuditTail), awvalid, awready, awaddr,
                    awlen, wvalid, wready, bvalid, bready, bresp);
  endfunction

  function bit [1:0] csr_write(longint e, bit [11:0] addr, bit [31:0] data);
    direct_t write;
    if (!listed(addr)) return RespSlverr;
    write_edge_of[int'(addr)] = e;
    write = '{effect_edge: e + direct_seen_lag, addr: addr, data: data};
    case (addr)
      RegControl, RegSessionEnable: begin
        store(e, addr, data);
        direct_q.push_back(write);
        if (addr == RegSessionEnable) session_enable_log.push_back('{edge_written: e, value: data});
        if (session_enable_log.size() > 16) void'(session_enable_log.pop_front());
      end
      RegSeqResync: direct_q.push_back(write);
      RegKill: begin
        kill_event_t kill_in;
        kill_in = '{
            set_edge: e,
            kill: data[0],
            scope: data[2:1],
            session: data[15:8],
            account: data[31:16],
            from_pin: 1'b0,
            from_watchdog: 1'b0
        };
        // A write takes effect at its W handshake, so a refusal counts from that edge
        if (kill_refused(kill_in)) begin
          count(CountKillsRefused, e);
          return RespSlverr;
        end
        if (kill_in.kill) raise_kill(kill_in);
        else begin
          kill_change(kill_in);
          kill_pending_q.push_back(kill_in);
          kill_change_edge = e;
        end
      end
      RegWatchdogPeriod: begin
        if (data != reg_watchdog_period) watchdog_start = e;
        store(e, addr, data);
      end
      RegHeartbeat: watchdog_start = e;
      RegPeekStart: start_peek(e);
      RegMdPeekStart: start_md_peek(e);
      RegAuditControl: begin
        store(e, addr, data);
        audit.control_written(e);
      end
      RegAuditSize: begin
        store(e, addr, data);
        audit.size_written(e);
      end
      RegCommit: begin
        update_t update;
        if (data[2:0] == KindAccount && (reg_stage_data[2][31] || reg_stage_data[3][31])) begin
          count(CountLimitsRefused, e);
          return RespSlverr;
        end
        if (!(data[2:0] inside {KindInstrument, KindAccount, KindThrottle, KindMdMaxAge,
                                KindMdClear}) || update_level_edge >= UpdateQueueDepth)
          return RespSlverr;
        update.commit_edge = e;
        update.kind = data[2:0];
        update.index = reg_stage_index[15:0];
        foreach (update.data[i]) update.data[i] = reg_stage_data[i];
        update_q.push_back(update);
      end
      default: begin
        store(e, addr, data);
        if (addr >= RegTickThreshold0 && addr <= RegTickShift3) direct_q.push_back(write);
      end
    endcase
    return RespOkay;
  endfunction

  // A kill or unkill of scope 3, or of a session or account past the build's counts
  static function bit kill_refused(kill_event_t kill_in);
    case (kill_in.scope)
      2'd1: return int'(kill_in.session) >= SessionCount;
      2'd2: return int'(kill_in.account) >= AccountCount;
      2'd3: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit counters_quiet(longint e);
    if (!(current == null && !discard_to_last && report_state == 0 &&
          ingress_buffer.size() == 0 && pending_reports.size() == 0 && egress_q.size() == 0 &&
          notice_q.size() == 0 && !cancels_waiting() && kill_join_q.size() == 0 &&
          (e - last_activity) >= QuietEdges))
      return 1'b0;
    foreach (count_edges[c]) if (!edges_passed_by(count_edges[c], e - 1)) return 1'b0;
    return 1'b1;
  endfunction

  // No message, report or restore in flight, so a peek started now is exact
  function bit exposure_quiet(longint e);
    if (current != null || discard_to_last || report_state != 0 || pending_reports.size() != 0 ||
        ingress_buffer.size() != 0 || takebacks.size() != 0)
      return 1'b0;
    if (e - last_ingress_edge < QuietEdges || e - last_report_edge < QuietEdges) return 1'b0;
    foreach (fence_until[a]) begin
      if (fence_until[a] >= e) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A peek reads the report copy in the cycle that ends at x = w + 2, or w + 3 behind a report's
  // read, and busy holds from w until it clears at x + 2 with the results loaded. A start at or
  // before that edge is ignored and changes nothing.
  function void start_peek(longint e);
    longint x;
    int unsigned account;
    int unsigned instrument;
    if (e <= peek_clear_edge) return;
    account = reg_peek_account[15:0] % AccountCount;
    instrument = reg_peek_instrument % InstrumentCount;
    x = pool.report_read_at.exists(e + 2) ? e + 3 : e + 2;
    pool.report_read(x, int'(slot_set(16'(account), 32'(instrument)) & (SlotBankCount - 1)));
    peek_read_edge = x;
    peek_clear_edge = x + PeekDoneDelay;
    peek_start_edge = e;
    peek_clear_read = -1;
    peek_result.delete();
    peek_rooms.delete();
    peek_result_made = 1'b0;
    peek_exact = 1'b1;
    peek_quiet = exposure_quiet(e);
    peek_key = {reg_peek_account[15:0], reg_peek_instrument};
  endfunction

  // The first read that saw busy clear, for the log
  function void peek_status_seen(longint read_edge, bit busy);
    if (!busy && read_edge > peek_start_edge && peek_clear_read < 0) begin
      peek_clear_read = read_edge;
      if (verbose) begin
        $display("[model] peek started at edge %0d seen done by the read at edge %0d",
                 peek_start_edge, read_edge);
      end
    end
  endfunction

  // The peeked key as the registers hold it now
  function peek_view_t peek_view();
    peek_view_t view;
    longint key;
    key = slot_key(reg_peek_account[15:0], reg_peek_instrument);
    view.key = {reg_peek_account[15:0], reg_peek_instrument};
    view.found = slots.exists(key);
    view.slot = view.found ? slots[key] : empty_slot();
    view.room = 64'(headroom(int'(reg_peek_account[15:0])));
    return view;
  endfunction

  // The result of the peek that reads the report copy at x: the slot after the entries of the
  // beats accepted up to x - 6 and after the reports applied up to the step x - 3, and the
  // headroom after the same entries and the reports applied up to the step x - 6, with or
  // without those of the steps x - 5 and x - 4 in turn. The reports of the later steps are laid
  // over the view of step x - 6 as the changes they made. A take-back in the restore list or an
  // update near the read leaves the result free.
  function void make_peek_result();
    longint x;
    peek_view_t view;
    peek_result_made = 1'b1;
    x = peek_read_edge;
    for (longint y = x - 2 * PeekEntryLag; y <= x; y++) begin
      if (!peek_free_step.exists(y) || peek_free_step[y]) peek_exact = 1'b0;
    end

    // A key register written before the start is in every view from x - 6 on, because writes
    // come at least two edges apart. One written at w + 2, with the read at w + 3, reaches the
    // later views only, and the specification does not say which key the peek takes then.
    if (peek_exact && (peek_after_step[x-PeekEntryLag].key != peek_key ||
                       peek_after_reports[x-PeekSlotReportLag].key != peek_key)) begin
      peek_exact = peek_quiet && peek_after_step[x].key == peek_key;
      if (peek_exact) load_peek_result(peek_after_step[x]);
    end else if (peek_exact) begin
      view = peek_after_step[x-PeekEntryLag];
      peek_rooms.delete();
      peek_rooms.push_back(view.room);
      for (longint y = x - PeekEntryLag + 1; y <= x - PeekSlotReportLag; y++) begin
        peek_view_t prior;
        peek_view_t latter;
        prior = peek_before_reports[y];
        latter = peek_after_reports[y];
        view.slot.notional += latter.slot.notional - prior.slot.notional;
        view.slot.open_notional += latter.slot.open_notional - prior.slot.open_notional;
        view.slot.position += latter.slot.position - prior.slot.position;
        view.slot.bid_quantity += latter.slot.bid_quantity - prior.slot.bid_quantity;
        view.slot.ask_quantity += latter.slot.ask_quantity - prior.slot.ask_quantity;
        view.slot.open_buy += latter.slot.open_buy - prior.slot.open_buy;
        view.slot.open_sell += latter.slot.open_sell - prior.slot.open_sell;
        if (latter.found != prior.found) view.found = latter.found;
        if (latter.slot.version != prior.slot.version) view.slot.version = latter.slot.version;
        if (latter.slot.version_closed != prior.slot.version_closed) begin
          view.slot.version_closed = latter.slot.version_closed;
        end
        if (y >= x - PeekRoomReportFirst && y <= x - PeekRoomReportLast &&
            latter.room != prior.room) begin
          peek_rooms.push_back(peek_rooms[$] + latter.room - prior.room);
        end
      end
      load_peek_result(view);
    end
    if (peek_exact) peeks_exact++;
    else peeks_free++;
  endfunction

  // The headroom registers take the first value of peek_rooms, which the others may replace
  function void load_peek_result(peek_view_t view);
    if (peek_rooms.size() == 0) peek_rooms.push_back(view.room);
    for (bit [11:0] addr = RegPeekStatus; addr <= RegPeekFlags; addr += 4) begin
      peek_result[int'(addr)] = peek_field(view, addr);
    end
  endfunction

  // A headroom word read while the reports near the peek's read leave more than one value. The
  // read is judged when it returns, and the values it rules out are dropped so that both words
  // come from one of them.
  function bit peek_room_open(longint e, bit [11:0] addr);
    return (addr == RegPeekHeadroomLow || addr == RegPeekHeadroomHigh) && peek_known(e) &&
        peek_rooms.size() > 1;
  endfunction

  function void peek_room_returned(bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    int kept;
    kept = -1;
    for (int i = peek_rooms.size() - 1; i >= 0; i--) begin
      bit [31:0] word;
      word = (addr == RegPeekHeadroomHigh) ? peek_rooms[i][63:32] : peek_rooms[i][31:0];
      if (resp != RespOkay || word != data) peek_rooms.delete(i);
      else kept = i;
    end
    if (peek_rooms.size() == 0) begin
      read_errors++;
      $error("[model] read of 0x%03h after the peek started at edge %0d returned 0x%08h, which no order of the reports near its read gives",
             addr, peek_start_edge, data);
      return;
    end
    if (verbose) begin
      $display("[model] peek reading the report copy at edge %0d: 0x%03h takes %0d of the reports near the read",
               peek_read_edge, addr, kept);
    end
    if (!peek_rooms_seen.exists(kept)) peek_rooms_seen[kept] = 0;
    peek_rooms_seen[kept]++;
  endfunction

  // Results are loaded at x + 2 and made once the step x is judged
  function bit peek_known(longint e);
    return peek_exact && peek_result_made && e - 1 >= peek_clear_edge;
  endfunction

  // Counted registers: the counter's index, CounterCount for AUDIT_DROPS, or -1
  static function int counted(bit [11:0] addr);
    if (addr == RegAuditDrops) return CounterCount;
    if (addr >= RegMsgIn && addr <= RegFillsSaturated) return (int'(addr) - int'(RegMsgIn)) >> 2;
    if (addr >= RegMdRecords && addr <= RegMdReference) begin
      return CountMdRecords + ((int'(addr) - int'(RegMdRecords)) >> 2);
    end
    return -1;
  endfunction

  // Register of a counted index
  static function bit [11:0] counted_register(int index);
    if (index == CounterCount) return RegAuditDrops;
    if (index >= CountMdRecords) return 12'(int'(RegMdRecords) + 4 * (index - CountMdRecords));
    return 12'(int'(RegMsgIn) + 4 * index);
  endfunction

  // Events of a counted register counted after edge x
  function longint count_after(int index, longint x);
    if (index == CounterCount) return audit.drops_folded + edges_counted(audit.drop_edges, x);
    return count_folded[index] + edges_counted(count_edges[index], x);
  endfunction

  // Every event that may move the register after edge a - 1 is in its log. The audit port and
  // refused writes are logged at their own edge, the rest once judging has passed a - 1.
  function bit read_settled(longint a, bit [11:0] addr);
    if (addr == RegAuditDrops || addr == RegKillsRefused || addr == RegLimitsRefused) return 1'b1;

    // Records and clears are logged at the port edge, before any read that counts them
    if (addr == RegMdRecords || addr == RegMdDrops || addr == RegMdClears) return 1'b1;
    if (current != null && current.t_first <= a - 1) return 1'b0;
    foreach (pending_reports[i]) if (pending_reports[i].r <= a - 1) return 1'b0;
    if (stepped_edge >= a - 1) return 1'b1;
    if (cancels_waiting() || kill_join_q.size() != 0 || framer_abort_q.size() != 0) return 1'b0;
    foreach (ingress_buffer[i]) if (ingress_buffer[i].edge_taken <= a - 1) return 1'b0;
    return 1'b1;
  endfunction

  // The value of a read taken at a is known now
  function bit read_decided(longint a, bit [11:0] addr);
    if (counted(addr) < 0) return 1'b1;
    return read_settled(a, addr);
  endfunction

  // A read of a counted register taken at a. It returns 1 when the model gives the value only
  // once its events are known, and the testbench then hands the read back with the value it
  // returned. The read is kept from here, so that no event it may count is folded.
  function bit read_taken(longint a, bit [11:0] addr);
    late_read_t read;
    if (peek_room_open(a, addr)) begin
      read = '{taken: a, addr: addr, returned: 1'b0, data: '0, resp: '0};
      late_reads.push_back(read);
      return 1'b1;
    end
    if (counted(addr) < 0) return 1'b0;
    if (read_decided(a, addr)) begin
      reads_exact++;
      return 1'b0;
    end
    read = '{taken: a, addr: addr, returned: 1'b0, data: '0, resp: '0};
    late_reads.push_back(read);
    return 1'b1;
  endfunction

  function void read_returned(longint a, bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    foreach (late_reads[i]) begin
      if (!late_reads[i].returned && late_reads[i].taken == a && late_reads[i].addr == addr) begin
        if (counted(addr) < 0) begin
          peek_room_returned(addr, data, resp);
          late_reads.delete(i);
          break;
        end
        late_reads[i].returned = 1'b1;
        late_reads[i].data = data;
        late_reads[i].resp = resp;
        break;
      end
    end
    check_late_reads();
  endfunction

  function void check_late_reads();
    longint floor;
    for (int i = 0; i < late_reads.size(); i++) begin
      late_read_t read;
      longint want;
      read = late_reads[i];
      if (!read.returned || !read_settled(read.taken, read.addr)) continue;
      want = count_after(counted(read.addr), read.taken - 1);
      reads_exact++;
      note_lags(counted(read.addr), read.taken - 1, read.data);

      if (verbose) begin
        $display("[model] read of 0x%03h taken at edge %0d returned %0d, expected %0d",
                 read.addr, read.taken, read.data, want);
      end

      // Counts wrap at 32 bits
      if (read.resp != RespOkay || read.data != 32'(want)) begin
        read_errors++;
        $error("[model] read of 0x%03h taken at edge %0d returned %0d resp %0d, expected %0d",
               read.addr, read.taken, read.data, read.resp, want);
      end
      late_reads.delete(i);
      i--;
    end

    // A read still to come is taken at the next edge or later
    floor = input_edge - 1;
    foreach (late_reads[i]) if (late_reads[i].taken - 1 < floor) floor = late_reads[i].taken - 1;
    foreach (count_edges[c]) count_folded[c] += edges_fold(count_edges[c], floor);
    audit.drops_folded += edges_fold(audit.drop_edges, floor);
  endfunction

  // Which offsets from the counter's edges agree with a value read after edge x, so that a
  // counter that moves at another fixed edge is named in the log with its offset
  function void note_lags(int index, longint x, bit [31:0] value);
    for (int step = 0; step <= LagSpan; step++) begin
      longint count;
      int lag;
      lag = LagFirst + step;
      count = (index == CounterCount) ? audit.drops_folded : count_folded[index];
      if (index == CounterCount) begin
        foreach (audit.drop_edges[i]) if (audit.drop_edges[i] + lag <= x) count++;
      end else begin
        foreach (count_edges[index][i]) if (count_edges[index][i] + lag <= x) count++;
      end
      if (32'(count) != value) lags_seen[index][step] = 1'b0;
    end
    lags_read[index] = 1'b1;
  endfunction

  // Reads whose check has not been made yet
  function bit reads_open();
    return late_reads.size() != 0;
  endfunction

  // Judge every open read whose events are known, at the end of a test or at a reset. A read
  // that returned a value and is still open fails, since its check can no longer be made. One
  // that a reset cut before its data came back returned nothing to check.
  function void end_reads(string moment);
    check_late_reads();
    foreach (late_reads[i]) begin
      if (!late_reads[i].returned && moment == "reset") begin
        reads_cut++;
        continue;
      end
      read_errors++;
      $error("[model] read of 0x%03h taken at edge %0d not judged by the %s: %s",
             late_reads[i].addr, late_reads[i].taken, moment,
             late_reads[i].returned ? "the events it may count were not all known" :
                                      "its data never came back");
    end
    late_reads.delete();
  endfunction

  // The read checks still open at the end of a test
  function void finish_reads();
    end_reads("end of the test");
    $display("[model] counted registers: %0d reads exact, %0d cut by a reset, %0d wrong",
             reads_exact, reads_cut, read_errors);
    $display("[model] peeks: %0d with results known, %0d left free", peeks_exact, peeks_free);
    $display("[model] market-data peeks: %0d started", md_peeks);
    foreach (peek_rooms_seen[k]) begin
      $display("[model] peek headroom with %0d of the reports near the read: %0d times", k,
               peek_rooms_seen[k]);
    end
    foreach (lags_read[c]) begin
      string lags;
      if (!lags_read[c]) continue;
      lags = "";
      for (int step = 0; step <= LagSpan; step++) begin
        if (lags_seen[c][step]) lags = {lags, $sformatf(" %0d", LagFirst + step)};
      end
      $display("[model] register 0x%03h read while its events were in flight: agrees with its edges moved by%s",
               counted_register(c), (lags == "") ? " no fixed offset" : lags);
    end
  endfunction

  static function bit [31:0] peek_field(peek_view_t view, bit [11:0] addr);
    slot_t slot;
    slot = view.found ? view.slot : '{default: '0};
    case (addr)
      RegPeekStatus: return {30'd0, view.found, 1'b0};
      RegPeekHeadroomLow: return view.room[31:0];
      RegPeekHeadroomHigh: return view.room[63:32];
      RegPeekNotionalLow: return slot.notional[31:0];
      RegPeekNotionalHigh: return slot.notional[63:32];
      RegPeekOpenLow: return slot.open_notional[31:0];
      RegPeekOpenHigh: return slot.open_notional[63:32];
      RegPeekPosition: return 32'(slot.position);
      RegPeekLive: return {slot.ask_quantity, slot.bid_quantity};
      RegPeekOpenBuy: return 32'(slot.open_buy);
      RegPeekOpenSell: return 32'(slot.open_sell);
      RegPeekVersion: return slot.version;
      RegPeekFlags: return {31'd0, slot.version_closed};
      default: return 32'd0;
    endcase
  endfunction

  // Report ready: high from the end of init, and in the large build low in the cycle after a
  // report beat was taken
  function bit report_ready_expected(bit taken_before);
    return !(LaneCount > 1 && taken_before);
  endfunction

  function bit csr_read(longint e, bit [11:0] addr, output bit [31:0] data, output bit [31:0] mask,
                        output bit [1:0] resp);
    data = '0;
    mask = '0;
    resp = RespOkay;
    if (!listed(addr)) begin
      resp = RespSlverr;
      return 1'b1;
    end
    case (addr)
      RegId: begin
        data = IdValue;
        mask = '1;
      end
      RegBuild: begin
        data = {16'(DataWidth), 8'(SessionCount), 8'(LaneCount)};
        mask = '1;
      end
      RegSize0: begin
        data = {16'(InstrumentCount), 16'(AccountCount)};
        mask = '1;
      end
      RegSize1: begin
        data = 32'(SlotCount);
        mask = '1;
      end
      RegStatus: begin
        int level;
        kill_read_at(e);
        level = level_read_at(e);
        if (init_seen) begin
          data[0] = 1'b1;
          mask[0] = 1'b1;
        end
        data[1] = kill_read.any();
        mask[1] = 1'b1;
        if (kill_pin_known) begin
          data[2] = kill_read.pin;
          mask[2] = 1'b1;
        end
        data[11:8] = 4'(level);
        data[12] = level >= UpdateQueueDepth;
        mask[12:8] = '1;
      end
      RegKillState: begin
        kill_read_at(e);
        data = kill_read.state_word();
        mask = 32'(((64'd1 << SessionCount) - 1) << 8) | 32'h5;
        if (kill_pin_known) mask[1] = 1'b1;
        else if (kill_read.pin) mask = '0;
      end
      RegKillQueryResult: begin
        kill_read_at(e);
        data[0] = kill_read.account_killed(int'(reg_kill_query[15:0]));
        mask[0] = 1'b1;
      end
      RegUpdatesApplied: begin
        data = 32'(applied_read_at(e));
        mask = '1;
      end
      RegSeqResync, RegKill, RegHeartbeat, RegCommit, RegPeekStart, RegMdPeekStart: mask = '1;
      RegMdPeekStatus: begin
        md_peek_view_t view;
        view = md_peek_loaded(e);
        data = {29'd0, view.saturated, view.valid, md_peek_busy(e)};
        mask = '1;
      end
      RegMdPeekPrice: begin
        data = md_peek_loaded(e).price;
        mask = '1;
      end
      RegMdPeekAge: begin
        data = {1'b0, md_peek_loaded(e).age};
        mask = '1;
      end
      RegPeekStatus: begin
        data[0] = e > peek_start_edge && e - 1 < peek_clear_edge;
        mask[0] = 1'b1;
        if (peek_known(e)) begin
          data[1] = peek_result[int'(addr)][1];
          mask[1] = 1'b1;
        end
      end
      RegAuditControl: begin
        data[0] = held_before(e, addr)[0];
        mask[0] = 1'b1;
        if (audit.error_known(e)) begin
          data[1] = audit.error;
          mask[1] = 1'b1;
        end
      end
      RegAuditHead: begin
        data = audit.head;
        mask = '1;
      end
      default: begin
        if (counted(addr) >= 0) begin
          if (read_decided(e, addr)) begin
            data = 32'(count_after(counted(addr), e - 1));
            mask = '1;
          end
        end else if (addr >= RegPeekHeadroomLow && addr <= RegPeekFlags) begin
          if (peek_known(e) && !peek_room_open(e, addr)) begin
            data = peek_result[int'(addr)];
            mask = '1;
          end
        end else begin
          mask = field_mask(addr);
          data = held_before(e, addr) & mask;
        end
      end
    endcase
    return mask != 0 || resp != RespOkay;
  endfunction

  // Table updates
  function void apply_update(update_t update);
    case (update.kind)
      KindInstrument: begin
        if (int'(update.index) < InstrumentCount) begin
          instrument_t row;
          row.reference_price = update.data[0];
          row.band = update.data[1];
          row.multiplier = update.data[2][15:0];
          row.max_quantity = update.data[2][31:16];
          row.max_notional = {update.data[4], update.data[3]};
          row.tick_class = update.data[5][1:0];
          row.restricted = update.data[5][8];
          row.configured = update.data[5][16];
          row.md_collar = update.data[5][24];
          instruments[int'(update.index)] = row;
        end
      end
      KindAccount: begin
        if (int'(update.index) < AccountCount) begin
          account_t row;
          wide_t new_limit;
          row = account_row(update.index);
          new_limit = wide_t'({update.data[1], update.data[0]});
          row.headroom = row.headroom + new_limit - wide_t'(row.gross_limit);
          row.gross_limit = {update.data[1], update.data[0]};
          row.long_limit = update.data[2];
          row.short_limit = update.data[3];
          row.reject_mode = update.data[4][0];
          row.configured = update.data[4][16];
          accounts[int'(update.index)] = row;
        end
      end
      KindThrottle: begin
        bucket_t message_bucket;
        bucket_t entry_bucket;
        int id;
        id = int'(update.index[14:0]);
        message_bucket = '{
            enabled: update.data[2][0],
            fresh: 1'b1,
            rate: longint'(update.data[0]),
            level: longint'(update.data[0]) * MicroPerToken,
            last: 0
        };
        entry_bucket = '{
            enabled: update.data[2][0],
            fresh: 1'b1,
            rate: longint'(update.data[1]),
            level: longint'(update.data[1]) * MicroPerToken,
            last: 0
        };
        if (update.index[15]) begin
          if (id < AccountCount) begin
            account_message_buckets[id] = message_bucket;
            account_entry_buckets[id]   = entry_bucket;
          end
        end else if (id < SessionCount) begin
          session_message_buckets[id] = message_bucket;
          session_entry_buckets[id]   = entry_bucket;
        end
      end
      KindMdMaxAge: md_max_age = longint'(update.data[0][30:0]);
      default: ;
    endcase
  endfunction

  // A kill's mass cancels start to wait at k + 6, one per session for the all-scope and session
  // kills and one per account for the account kills. A session still waiting in the group being
  // injected is not added again, while an account whose group is being injected waits for a new
  // turn.
  function void join_mass_cancels(kill_event_t kill_in, longint x);
    bit [31:0] enabled;
    if (!kill_in.kill) return;
    enabled = session_enable_at(x);
    case (kill_in.scope)
      2'd0: begin
        for (int s = 0; s < SessionCount; s++) begin
          if (enabled[s] && !(group_account == InjectedAccount && s inside {group_sessions})) begin
            cancel_session[s] = 1'b1;
          end
        end
      end
      2'd1: begin
        if (!(group_account == InjectedAccount && int'(kill_in.session) inside {group_sessions})) begin
          cancel_session[int'(kill_in.session)] = 1'b1;
        end
      end
      2'd2: cancel_account[int'(kill_in.account)] = 1'b1;
      default: ;
    endcase
  endfunction

  // One mass cancel enters at edge x. A group is injected to its end before the next starts: a
  // session group when sessions wait and either no account waits or the last group was an
  // account group, else an account group of the next waiting account after the last one served,
  // over the sessions enabled before the edge at which it starts.
  function void inject_mass_cancel(longint x);
    int session;
    if (group_sessions.size() == 0) begin
      bit sessions_wait;
      bit [31:0] enabled;
      enabled = session_enable_at(x - 1);
      sessions_wait = 1'b0;
      foreach (cancel_session[s]) if (cancel_session[s]) sessions_wait = 1'b1;
      if (sessions_wait && (cancel_account.size() == 0 || last_group_account)) begin
        foreach (cancel_session[s]) begin
          if (cancel_session[s]) group_sessions.push_back(s);
          cancel_session[s] = 1'b0;
        end
        group_account = InjectedAccount;
        last_group_account = 1'b0;
      end else if (cancel_account.size() > 0) begin
        int account;
        account = -1;
        foreach (cancel_account[a]) begin
          if (a > last_account_served) begin
            account = a;
            break;
          end
        end
        if (account < 0) void'(cancel_account.first(account));
        cancel_account.delete(account);
        last_account_served = account;
        last_group_account = 1'b1;
        group_account = 16'(account);
        for (int s = 0; s < SessionCount; s++) if (enabled[s]) group_sessions.push_back(s);
      end
    end
    if (group_sessions.size() == 0) return;
    session = group_sessions.pop_front();
    if (verbose) begin
      $display("[model] mass cancel of session %0d account %0d enters at edge %0d", session,
               group_account, x);
    end
    emit_mass_cancel(x, session, group_account);
  endfunction

  // The header's account gives the mode as for any message, so the cancel of an account kill in
  // reject-message mode is held and leaves at x + M
  function void emit_mass_cancel(longint x, int session, bit [15:0] account);
    exp_beat_t beat;
    exp_audit_t record;
    bit [WordBits-1:0] header;
    bit held;
    held = account_valid(account) && account_row(account).reject_mode;
    header = '0;
    header[7:0] = TypeMassCancel;
    header[15:8] = 8'(session);
    header[79:64] = account;
    header[95:80] = InjectedFlags;
    beat = '{
        due: x + (held ? LatencyM : LatencyL),
        deadline: 0,
        data: '0,
        keep: lanes_keep(1),
        compare: lanes_keep(1),
        last: 1'b1,
        user: 1'b0,
        message: -1,
        first: 1'b1,
        held: held,
        t_first: x,
        t_last: x
    };
    beat.data[WordBits-1:0] = header;
    egress_q.push_back(beat);
    held_change(x + 1, 1);
    count(CountMsgIn, x + MessageCountDelay);
    count(CountMsgPassed, x + MessageCountDelay);
    record.data = '0;
    record.data[79:64] = {8'(session), TypeMassCancel};
    record.data[143:128] = account;
    record.length = 32;
    record.time_known = tod_at.exists(x);
    if (record.time_known) record.data[63:0] = tod_at[x];
    record.number = audit.make(x + LatencyM, 32);
    exp_audit_q.push_back(record);
  endfunction

  // Market-data port at edge e. A record past the instrument count is dropped, and every other
  // one replaces its instrument's word, stamped with the counter at e.
  function void md_port(longint e, bit valid, bit ready, bit [63:0] data);
    if (!(valid && ready)) return;
    if (longint'(data[23:0]) >= longint'(InstrumentCount)) begin
      count(CountMdDrops, e + MdRecordCountDelay);
      return;
    end
    md.take(e, int'(data[23:0]), !data[24], data[63:32]);
    count(CountMdRecords, e + MdRecordCountDelay);
  endfunction

  // Age unit and saturation value of the build
  function void md_counter(int unsigned unit_log2, longint stamp_limit);
    md.unit_log2   = unit_log2;
    md.stamp_limit = stamp_limit;
  endfunction

  // md_tready_o is predicted from the first reset on
  function bit md_ready_known();
    return md.known;
  endfunction

  function bit md_ready_expected(longint n);
    return md.ready(n);
  endfunction

  // A start at or before the edge at which the last peek clears busy is ignored. One whose read
  // is not decided yet reads at w - 1 or later, so it still holds busy at w.
  function void start_md_peek(longint w);
    if (md_peek_active) begin
      md_peek_resolve();
      if (md_peek_x < 0 || w <= md_peek_x + MdPeekReadDelay) return;
      md_peek_previous = md_peek_current;
    end
    md_peek_active = 1'b1;
    md_peek_w = w;
    md_peek_x = -1;
    md_peek_next = w + 2;
    md_peek_instrument = reg_md_peek_instrument;
    md_peeks++;
    md_peek_resolve();
  endfunction

  // The read ends at the first edge from w + 2 at which lane 0 reads nothing, as far as the
  // judged beats tell
  function void md_peek_resolve();
    if (!md_peek_active || md_peek_x >= 0) return;
    while (md_peek_next <= md_lanes_known) begin
      if (!md_lane0_read.exists(md_peek_next)) begin
        md_peek_x = md_peek_next;
        md_peek_current = md_peek_result(md_peek_instrument, md_peek_x - 1);
        if (verbose) begin
          $display("[model] market-data peek of instrument %0d started at %0d reads at %0d: valid %0b price %0d age %0d saturated %0b",
                   md_peek_instrument, md_peek_w, md_peek_x, md_peek_current.valid,
                   $signed(md_peek_current.price), md_peek_current.age,
                   md_peek_current.saturated);
        end
        return;
      end
      md_peek_next++;
    end
  endfunction

  // The word as an entry of a beat accepted at t sees it
  function md_peek_view_t md_peek_result(bit [31:0] instrument, longint t);
    md_peek_view_t view;
    longint stamp;
    longint now_count;
    bit signed [31:0] price;
    view = '{default: '0};
    now_count = md.counter(t);
    view.saturated = now_count == md.stamp_limit;
    if (longint'(instrument) < longint'(InstrumentCount) &&
        md.view(int'(instrument), t, price, stamp)) begin
      view.valid = 1'b1;
      view.price = price;
      view.age = 31'(now_count - stamp);
    end
    return view;
  endfunction

  // Busy and the results after edge a - 1, for a read taken at a
  function bit md_peek_busy(longint a);
    md_peek_resolve();
    if (!md_peek_active || a - 1 < md_peek_w) return 1'b0;
    return md_peek_x < 0 || a - 1 < md_peek_x + MdPeekReadDelay;
  endfunction

  function md_peek_view_t md_peek_loaded(longint a);
    md_peek_resolve();
    if (md_peek_active && md_peek_x >= 0 && md_peek_x + MdPeekReadDelay <= a - 1) begin
      return md_peek_current;
    end
    return md_peek_previous;
  endfunction

endclass

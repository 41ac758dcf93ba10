// Restore, kill-abort report and side byte tests

localparam int unsigned RowInstrumentBase = 40;
localparam int unsigned NoVersion = 32'h00ab_cdef;
localparam int PausedBeatPeriod = 8;

// Instruments of reference 10, band 5 and multiplier 1
task automatic cfg_small_instruments(ptr_env env, int unsigned first, int count);
  for (int i = 0; i < count; i++)
    env.host.cfg_instr(first + i, 10, 5, 1, 1000, 64'd1 << 40, 3, 1'b0);
endtask

// One restore case: a quote of every row but the last, then a reject-mode message over the
// same rows whose last entry names an unconfigured instrument, with a fill of 3 for the target
// row's version taken at the given edge offset from the doomed message's last beat. Position
// is the row's position after the fill. Returns whether the fill came to a live quote.
task automatic restore_window_case(ptr_env env, int unsigned account, int unsigned rows[$],
                                   int target, int offset, int position, output bit credited);
  ptr_msg msg = env.engine.mass_quote(0, account);
  ptr_msg doomed = env.engine.mass_quote(0, account);
  ptr_expect item;
  peek_t seen;
  int unsigned version;
  int last = rows.size() - 1;
  longint headroom_base;
  longint r;
  int waited = 0;

  for (int i = 0; i < last; i++) msg.add_quote(rows[i], 10, 0, 20, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  version = version_of(msg, target);
  settle(env);
  headroom_base = 100_000 - 200 * longint'(last);
  env.check(env.model.headroom(account) == headroom_base, $sformatf(
            "model headroom %0d before the case, worked out %0d",
            env.model.headroom(
                account
            ),
            headroom_base
            ));

  // The doomed message quotes 15 on every row, and its last entry writes no slot
  foreach (rows[i]) doomed.add_quote(rows[i], 10, 0, 15, 0);
  launch_at_offset(env, quote_report(env, 2, account, rows[target], 0, 3, 10, version), doomed,
                   -(offset + doomed.beat_count() - 1));
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, rows.size(), last, ReasonInstrument);
  env.engine.wait_accepted(doomed, doomed.beat_count());
  while (!env.exchange.idle() && waited < ReportWaitLimit) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  r = env.exchange.taken_edges[$];
  env.check(r - doomed.last_edge == offset, $sformatf(
            "fill at edge %0d, last beat at %0d: offset %0d, wanted %0d",
            r,
            doomed.last_edge,
            r - doomed.last_edge,
            offset
            ));
  settle(env);

  // Either the fill found the doomed quote and moved only the position, or it found the
  // restored quote and took 3 off it
  env.host.peek(account, rows[target], seen, 1'b1);
  credited = seen.live_bid == 17;
  env.check(seen.answered && seen.found && (seen.live_bid == 17 || seen.live_bid == 20), $sformatf(
            "offset %0d: live bid %0d, expected 17 or 20", offset, seen.live_bid));
  env.check(
      seen.position == position && seen.version == version && !seen.closed &&
                seen.notional == 64'(10 * seen.live_bid),
      $sformatf(
      "offset %0d: position %0d version 0x%08h closed %0b notional %0d, expected %0d, 0x%08h, 0 and %0d",
      offset,
      seen.position,
      seen.version,
      seen.closed,
      seen.notional,
      position,
      version,
      10 * seen.live_bid
      ));
  env.check(seen.headroom == headroom_base + (credited ? 30 : 0), $sformatf(
            "offset %0d: headroom %0d with live bid %0d, expected %0d",
            offset,
            seen.headroom,
            seen.live_bid,
            headroom_base + (credited ? 30 : 0)
            ));
  env.cycles(16);
endtask

// Edge of the restore write of entry j's row, counted from the doomed message's last beat, when
// nothing else waits: the rows are the beats of entries 0 to count - 2, the take-back joins at
// d + 1 = t_last + 6, and from the cycle that ends at d + 2 on each cycle reads the two newest
// rows left, which are written an edge later
function automatic int restore_write_offset(int count, int j);
  int first_beat = 1 / LaneCount;
  int last_beat = (count - 1) / LaneCount;
  int row = (j + 1) / LaneCount - first_beat;
  int newest = last_beat - first_beat;
  return 8 + (newest - row) / 2;
endfunction

// A fill for a restored row in every cycle around the restore of a reject-mode drop, for the
// row written first and the row written last. The report reads its slot in the cycle that ends
// at r + 9, which sees the writes up to that edge. Before the row's restore write it reads the
// doomed quote and moves only the position, and from a restore write at r + 9 on it finds the
// old quote live again.
task automatic test_restore_fill_window(ptr_env env);
  int unsigned account = 21;
  int unsigned rows[$];
  int count = 32;
  int fence = 16 + (count + LaneCount - 1) / LaneCount;
  int targets[2] = '{0, count - 2};
  int position[2] = '{0, 0};

  // Rows on instruments of their own, so the restore takes 4 cycles (large) or 16 (small), and
  // the first row is written last
  for (int j = 0; j < count - 1; j++) rows.push_back(RowInstrumentBase + j);
  rows.push_back(39);
  probe_setup(env);
  cfg_small_instruments(env, RowInstrumentBase, count - 1);
  env.cfg_acct(account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(8);
  env.engine.set_gaps(0, 0);

  foreach (targets[t]) begin
    int first_credit = restore_write_offset(count, targets[t]) - 9;
    for (int offset = -9; offset <= fence + 2; offset++) begin
      bit credited;
      position[t] += 3;
      restore_window_case(env, account, rows, targets[t], offset, position[t], credited);
      $display("restore window, row %0d, fill at last beat %0d: %s", targets[t], offset,
               credited ? "credited" : "position only");
      env.check(credited == (offset >= first_credit), $sformatf(
                "row %0d: the fill at offset %0d %s, the restore writes the row at offset %0d",
                targets[t],
                offset,
                credited ? "reached the quote" : "moved only the position",
                first_credit + 9
                ));
    end
  end
  probe_headroom_reject(env, account);
  finish_checks(env);
  env.check_exposure();
endtask

// A reject-mode message long enough for a report to land while it is undecided
function automatic ptr_msg doomed_quote(ptr_env env, int unsigned account, int unsigned first_row,
                                        int unsigned filler_row);
  ptr_msg msg = env.engine.mass_quote(0, account);
  int count = 40 * LaneCount - 1;
  msg.add_quote(first_row, 10, 0, 5, 0);
  repeat (count - 2) msg.add_quote(filler_row, 10, 0, 1, 0);
  msg.add_quote(filler_row, 20, 0, 1, 0);
  msg.gap_before = 4;
  msg.gap_inside = 0;
  return msg;
endfunction

// Slots that a restored message created, or quoted just after an order created them, keep the
// position and the open order that reports and orders gave them, and only the quote goes. One
// left with nothing stays as an empty slot until a new key of its set takes its way.
task automatic test_restore_created_slot_holdings(ptr_env env);
  int unsigned reject_account = 22;
  int unsigned abort_account = 23;
  int unsigned order_account = 24;
  int unsigned client = 2401;
  int unsigned accounts[3] = '{reject_account, abort_account, order_account};
  int unsigned set_accounts[4] = '{5, 6, 17, 40};
  int unsigned set_instruments[4];
  int count = 40 * LaneCount - 1;
  longint taken;
  ptr_msg msg;
  ptr_msg doomed;
  ptr_expect item;
  probe_setup(env);
  cfg_small_instruments(env, RowInstrumentBase + 5, 3);
  env.host.cfg_instr(49, 10, 5, 1, 1000, 64'd1 << 40, 3, 1'b0);
  foreach (set_accounts[k]) begin
    set_instruments[k] = instrument_in_set(set_accounts[k], slot_set(reject_account, 49));
    env.host.cfg_instr(set_instruments[k], 10, 5, 1, 1000, 64'd1 << 40, 3, 1'b0);
    env.cfg_acct(set_accounts[k], 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  end
  env.cfg_acct(reject_account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cfg_acct(abort_account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(order_account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(8);
  env.engine.set_gaps(0, 4);

  // A bid of 1 on instrument 31 for each account, so the fillers create nothing
  foreach (accounts[i]) begin
    msg = env.engine.mass_quote(0, accounts[i]);
    msg.add_quote(31, 10, 0, 1, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  settle(env);

  // Reject mode: the doomed message creates the slot of instrument 45, a fill of another
  // version gives it a position of 4 while the message is undecided
  doomed = doomed_quote(env, reject_account, 45, 31);
  env.engine.send(doomed, 1);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, count, count - 1, ReasonCollar);
  env.engine.wait_accepted(doomed, 4);
  fill_now(env, reject_account, 45, 0, 4, 10, NoVersion, taken);
  settle(env);
  env.check(taken + 9 < doomed.last_edge, "the fill was not applied while the message was open");
  check_slot(env, reject_account, 45, slot_want(1'b1, 0, 0, 4, 0, 1'b1, 0),
             "slot created by a reject-mode drop");
  env.check(env.model.headroom(reject_account) == 100_000 - 10, $sformatf(
            "model headroom %0d, worked out 99990", env.model.headroom(reject_account)));

  // A sell fill brings the position back to 0, so that report frees the empty slot
  fill_now(env, reject_account, 45, 1, 4, 10, NoVersion, taken);
  settle(env);
  check_slot(env, reject_account, 45, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0),
             "emptied slot after the position went back to 0");

  // With nothing given to it meanwhile, a slot created by a restored message keeps its key,
  // empty, and the next new key of its set takes its way
  doomed = doomed_quote(env, reject_account, 49, 31);
  env.engine.send(doomed, 1);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, count, count - 1, ReasonCollar);
  settle(env);
  check_slot(env, reject_account, 49, slot_want(1'b1, 0, 0, 0, 0, 1'b1, 0),
             "empty slot created by a reject-mode drop");
  foreach (set_accounts[k]) begin
    quote_case_t cases[$];
    cases = '{quote_case(set_instruments[k], 10, 12, 1, 1, 0)};
    void'(send_cases(env, 0, set_accounts[k], cases));
    env.engine.wait_idle();
    env.cycles(8);
  end
  settle(env);
  check_slot(env, reject_account, 49, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0),
             "empty slot after a new key of its set took its way");
  check_slot(env, set_accounts[3], set_instruments[3], slot_want(
             1'b1, 1, 1, 0, version_of(env.engine.sent[$], 0), 1'b0, 22),
             "new key in the empty slot's way");

  // Neutralize mode: a message that creates the slot of instrument 46 is aborted by a short
  // tlast on its tenth beat, and a fill gives the slot a position of 4 meanwhile
  msg = env.engine.mass_quote(0, abort_account);
  msg.add_quote(46, 10, 0, 5, 0);
  repeat (12 * LaneCount - 2) msg.add_quote(31, 10, 0, 1, 0);
  msg.frame = FrameShort;
  msg.frame_beat = 9;
  msg.gap_before = 4;
  msg.gap_inside = 3;
  env.engine.send(msg, 1);
  item = expect_msg(msg, OutAborted, ReasonLength);
  item.abort_beat = 9;
  env.engine.wait_accepted(msg, 2);
  fill_now(env, abort_account, 46, 0, 4, 10, NoVersion, taken);
  settle(env);
  env.check(taken + 14 < msg.last_edge, "the fill was not applied before the abort was decided");
  check_slot(env, abort_account, 46, slot_want(1'b1, 0, 0, 4, 0, 1'b1, 0),
             "slot created by an aborted message");
  env.check(env.model.headroom(abort_account) == 100_000 - 10, $sformatf(
            "model headroom %0d, worked out 99990", env.model.headroom(abort_account)));

  // An order creates the slot of instrument 47 just before a doomed message quotes it, and a
  // fill of 3 of that order comes while the message is undecided
  msg = env.engine.new_order(0, order_account, client, 47, 10, 7, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  doomed = doomed_quote(env, order_account, 47, 31);
  env.engine.send(doomed, 1);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, count, count - 1, ReasonCollar);
  env.engine.wait_accepted(doomed, 4);
  report_now(env, order_report(env, 2, order_account, client, 47, 0, 3, 10), taken);
  settle(env);
  env.check(taken + 9 < doomed.last_edge,
            "the order fill was not applied while the message was open");
  check_slot(env, order_account, 47, slot_want(1'b1, 0, 0, 3, 0, 1'b1, 0, 4, 0, 40),
             "order's slot after the restore");
  env.check(env.model.headroom(order_account) == 100_000 - 10 - 40, $sformatf(
            "model headroom %0d, worked out 99950", env.model.headroom(order_account)));

  // The order's cancel empties its side and the position stays
  report_now(env, order_report(env, 3, order_account, client, 47, 0, 0, 10), taken);
  settle(env);
  check_slot(env, order_account, 47, slot_want(1'b1, 0, 0, 3, 0, 1'b1, 0),
             "order's slot after its cancel");
  finish_checks(env);
  env.check_exposure();
endtask

// Reports that name an aborted message's versions, around a kill abort: whatever the order,
// the restore leaves every row as it was and headroom at the limit less the live exposure
task automatic test_kill_mid_message_reports(ptr_env env);
  int unsigned account = 20;
  int rows = 8;
  int entries = 12 * LaneCount - 1;
  int report_types[3] = '{2, 3, 4};
  int unsigned versions[8];
  int position[8];
  int pin_wait = 8;
  longint limit = 100_000;
  ptr_msg msg;
  probe_setup(env);
  cfg_small_instruments(env, RowInstrumentBase, rows);
  env.cfg_acct(account, limit, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(8);

  // Old quotes: a bid of 10 at 10 on every row
  msg = env.engine.mass_quote(0, account);
  for (int j = 0; j < rows; j++) msg.add_quote(RowInstrumentBase + j, 10, 0, 10, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  for (int j = 0; j < rows; j++) begin
    versions[j] = version_of(msg, j);
    position[j] = 0;
  end
  settle(env);

  foreach (report_types[t]) begin
    for (int offset = -6; offset <= 14; offset++) begin
      int target = (offset + 6) % 3;
      int unsigned report_type = report_types[t];
      longint edge0;
      longint k;
      longint r;
      int waited = 0;
      report_t report;
      ptr_msg open_msg = env.engine.mass_quote(0, account);
      ptr_expect item;

      // Requotes of 5 on every row, a beat every 8 cycles so that it is open at the abort
      for (int j = 0; j < entries; j++)
      open_msg.add_quote(RowInstrumentBase + j % rows, 10, 0, 5, 0);
      open_msg.gap_before = 2;
      open_msg.gap_inside = PausedBeatPeriod - 1;
      env.engine.send(open_msg, 1);
      item = expect_msg(open_msg, OutAborted, ReasonKill);
      env.engine.wait_accepted(open_msg, 4);

      // The report names the aborted message's version of the target row and is taken at
      // edge k + offset, k being the second synchronizer flop of the pin. No beat comes from
      // k + 6 to k + 9, because which beat a kill abort marks is not specified.
      do begin
        @(posedge env.ctrl.clk);
        #1;
        edge0 = env.edge_now();
      end while ((edge0 - open_msg.first_edge) % PausedBeatPeriod != 2);
      report = quote_report(
          env,
          report_type,
          account,
          RowInstrumentBase + target,
          0,
          (report_type == 2) ? 3 : 0,
          10,
          version_of(
              open_msg, target)
      );
      report.delay = offset + pin_wait + 2 - int'(ReportBeats);
      env.exchange.push(report);
      drive_pin(env, edge0 + pin_wait, 1'b1);
      k = edge0 + pin_wait + 2;
      while (!env.exchange.idle() && waited < ReportWaitLimit) begin
        @(posedge env.ctrl.clk);
        waited++;
      end
      r = env.exchange.taken_edges[$];
      env.cycles(40);
      env.check(env.model.kill_change_edge == k, $sformatf(
                "pin kill at edge %0d, expected %0d", env.model.kill_change_edge, k));
      env.check(r - k == offset, $sformatf(
                "report at edge %0d, kill at %0d: offset %0d, wanted %0d", r, k, r - k, offset));
      env.check(open_msg.last_edge > k + 8, "the paused message ended before the abort edge");
      drive_pin(env, env.edge_now() + 2, 1'b0);
      env.cycles(8);
      env.host.unkill(ScopeAll);
      env.cycles(8);
      settle(env);

      // Fills always move the position, and every row is back as it was
      if (report_type == 2) position[target] += 3;
      check_slot(env, account, RowInstrumentBase + target, slot_want(
                 1'b1, 10, 0, position[target], versions[target], 1'b0, 100), $sformatf(
                 "report type %0d at kill %0d", report_type, offset));
      env.check(env.model.headroom(account) == limit - 100 * rows, $sformatf(
                "report type %0d at kill %0d: model headroom %0d, worked out %0d",
                report_type,
                offset,
                env.model.headroom(
                    account
                ),
                limit - 100 * rows
                ));
    end
    finish_checks(env);
  end
  env.check_exposure();
  probe_headroom(env, account);
endtask

// Side bytes 0, 1, 2 and 255 on new orders, replaces, cancels and reports
task automatic test_side_byte_values(ptr_env env);
  int unsigned accounts[2] = '{0, 2};
  int unsigned sides[4] = '{0, 1, 2, 255};
  int unsigned report_types[4] = '{1, 2, 3, 4};
  int unsigned client_base = 3000;
  int unsigned version;
  int bad_quote_reports = 0;
  bit [31:0] unknown_before;
  longint taken;
  ptr_msg msg;
  ptr_expect item;
  env.bring_up();
  env.host.cfg_instr(1, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b1);
  env.cycles(8);
  env.host.read(RegReportsUnknown, unknown_before);

  // Order messages of one client id at least four edges apart, outside the in-flight windows
  env.engine.set_gaps(0, 0);
  env.engine.min_gap = 4;
  foreach (accounts[i]) begin
    int unsigned account = accounts[i];
    int unsigned base = client_base + 100 * i;
    int drop_reason = (env.mode_of[account] == ModeReject) ? ReasonEntry : ReasonNone;

    // New orders: 0 and 1 open on instrument 12, 2 and 255 fail SIDE on instrument 13
    foreach (sides[s]) begin
      msg =
          env.engine.new_order(0, account, base + s, (sides[s] <= 1) ? 12 : 13, 1000, 5, sides[s]);
      env.engine.send(msg);
      if (sides[s] <= 1) void'(expect_msg(msg, OutPass));
      else begin
        item = expect_msg(msg, OutDropped, drop_reason);
        item.entry_reasons.push_back(ReasonSide);
      end
    end

    // SIDE comes after INSTRUMENT and RESTRICTED, and before QUANTITY and COLLAR
    msg = env.engine.new_order(0, account, base + 4, 40, 1000, 5, 2);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonInstrument);
    msg = env.engine.new_order(0, account, base + 5, 1, 1000, 5, 255);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonRestricted);
    msg = env.engine.new_order(0, account, base + 6, 13, 1000, 5000, 2);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonSide);
    msg = env.engine.new_order(0, account, base + 7, 13, 850, 5, 255);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonSide);

    // An order dropped for its side never opened, so its cancel finds nothing
    msg = env.engine.cancel(0, account, base + 2);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonUnknownId));

    // Replaces of the open buy: only side byte 0 matches it
    for (int s = 3; s >= 0; s--) begin
      msg = env.engine.replace(0, account, base, 12, 1000, 7, sides[s]);
      env.engine.send(msg);
      if (s == 0) void'(expect_msg(msg, OutPass));
      else void'(expect_msg(msg, OutDropped, ReasonUnknownId));
    end
    msg = env.engine.replace(0, account, base + 1, 12, 1000, 6, 2);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonUnknownId));
    msg = env.engine.replace(0, account, base + 1, 12, 1000, 6, 1);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  finish_checks(env);
  settle(env);
  foreach (accounts[i]) begin
    check_slot(env, accounts[i], 12, slot_want(1'b1, 0, 0, 0, 0, 1'b1, 0, 7, 6, 13_000),
               "orders of side bytes 0 and 1");
    check_slot(env, accounts[i], 13, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0),
               "instrument named only by orders that failed SIDE");
  end

  // Quote reports with side bytes 2 and 255 are counted and change nothing
  msg = env.engine.mass_quote(0, 0);
  msg.add_quote(14, 990, 1010, 10, 10);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  version = version_of(msg, 0);
  settle(env);
  foreach (report_types[t]) begin
    for (int s = 2; s < 4; s++) begin
      report_now(env, quote_report(env, report_types[t], 0, 14, sides[s], 3, 990, version), taken);
      bad_quote_reports++;
    end
  end
  settle(env);
  check_slot(env, 0, 14, slot_want(1'b1, 10, 10, 0, version, 1'b0, 20_000),
             "quote after reports with side bytes 2 and 255");

  // Single-order reports ignore the side byte and use the order's own side
  report_now(env, order_report(env, 2, 0, client_base, 12, 255, 2, 1000), taken);
  report_now(env, order_report(env, 2, 0, client_base + 1, 12, 2, 1, 1000), taken);
  settle(env);
  check_slot(env, 0, 12, slot_want(1'b1, 0, 0, 1, 0, 1'b1, 0, 5, 5, 10_000),
             "orders after fills with side bytes 255 and 2");
  report_now(env, order_report(env, 3, 0, client_base, 12, 2, 0, 1000), taken);
  settle(env);
  check_slot(env, 0, 12, slot_want(1'b1, 0, 0, 1, 0, 1'b1, 0, 0, 5, 5_000),
             "orders after a cancel with side byte 2");
  env.cycles(40);
  read_expect(env, RegReportsUnknown, unknown_before + bad_quote_reports, "REPORTS_UNKNOWN");
  finish_checks(env);
  env.check_exposure();
endtask

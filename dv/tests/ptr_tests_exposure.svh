// Slot, report and exposure tests

localparam int unsigned HotInstrumentBase = 64;

// Quote-slot bank of a key, the low bits of its set
function automatic int unsigned slot_bank(int unsigned account, int unsigned instrument);
  return slot_set(account, instrument) & (SlotBankCount - 1);
endfunction

// Open-order bank, the two low bits of the order set
function automatic int unsigned order_bank(int unsigned account, int unsigned client);
  return order_set(account, client) & 3;
endfunction

// Instrument k of the run that falls in a given slot bank for every account
function automatic int unsigned bank_instrument(int unsigned bank, int unsigned k);
  return HotInstrumentBase + bank + SlotBankCount * k;
endfunction

function automatic report_t quote_report(ptr_env env, int unsigned report_type,
                                         int unsigned account, int unsigned instrument,
                                         int unsigned side, int unsigned qty, int price,
                                         int unsigned version);
  report_t report = env.exchange.build(report_type, account % SessionCount, account, instrument,
                                       side, 0, qty, price, version);
  report.delay = 0;
  return report;
endfunction

function automatic report_t order_report(ptr_env env, int unsigned report_type,
                                         int unsigned account, int unsigned client,
                                         int unsigned instrument, int unsigned side,
                                         int unsigned qty, int price);
  report_t report = env.exchange.build(report_type, account % SessionCount, account, instrument,
                                       side, 1, qty, price, client);
  report.delay = 0;
  return report;
endfunction

function automatic int unsigned version_of(ptr_msg msg, int entry);
  return {msg.seq_num[23:0], 8'(entry)};
endfunction

// Slot fields worked out by hand, compared with a peek at a quiet point
function automatic peek_t slot_want(bit found, int unsigned live_bid, int unsigned live_ask,
                                    int position, int unsigned version, bit closed,
                                    longint unsigned notional, int unsigned open_buy = 0,
                                    int unsigned open_sell = 0,
                                    longint unsigned open_notional = 0);
  peek_t want = '{default: 0};
  want.found = found;
  want.live_bid = live_bid;
  want.live_ask = live_ask;
  want.position = position;
  want.version = version;
  want.closed = closed;
  want.notional = notional;
  want.open_buy = open_buy;
  want.open_sell = open_sell;
  want.open_notional = open_notional;
  return want;
endfunction

task automatic check_slot(ptr_env env, int unsigned account, int unsigned instrument, peek_t want,
                          string what);
  peek_t seen;
  env.host.peek(account, instrument, seen, 1'b1);
  if (!seen.answered) begin
    env.check(0, {what, ": the block does not answer peeks"});
    return;
  end
  env.check(seen.found == want.found, $sformatf(
            "%s: account %0d instrument %0d slot found %0b, expected %0b",
            what,
            account,
            instrument,
            seen.found,
            want.found
            ));
  if (!seen.found || !want.found) return;
  env.check(seen.live_bid == want.live_bid && seen.live_ask == want.live_ask, $sformatf(
            "%s: live %0d and %0d, expected %0d and %0d",
            what,
            seen.live_bid,
            seen.live_ask,
            want.live_bid,
            want.live_ask
            ));
  env.check(seen.position == want.position, $sformatf(
            "%s: position %0d, expected %0d", what, seen.position, want.position));
  env.check(seen.version == want.version && seen.closed == want.closed, $sformatf(
            "%s: version 0x%08h closed %0b, expected 0x%08h closed %0b",
            what,
            seen.version,
            seen.closed,
            want.version,
            want.closed
            ));
  env.check(seen.notional == want.notional, $sformatf(
            "%s: quote notional %0d, expected %0d", what, seen.notional, want.notional));
  env.check(seen.open_buy == want.open_buy && seen.open_sell == want.open_sell &&
                seen.open_notional == want.open_notional, $sformatf(
            "%s: open %0d buy, %0d sell, notional %0d, expected %0d, %0d and %0d",
            what,
            seen.open_buy,
            seen.open_sell,
            seen.open_notional,
            want.open_buy,
            want.open_sell,
            want.open_notional
            ));
endtask

// Nothing in flight: engine and exchange idle and the model quiet, where the exposure
// invariant is checked
task automatic settle(ptr_env env);
  int waited = 0;
  env.drain();
  while (!(env.exchange.idle() && env.model.exposure_quiet(env.edge_now())) && waited < 5000) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  env.check(env.model.exposure_quiet(env.edge_now()), "no quiet point reached");
  env.check_exposure();
endtask

// A report and a message started from one edge E. With both ports free, the report's last beat
// is taken at E + report_wait + ReportBeats and the message's first beat at E + 1 + gap.
task automatic launch(ptr_env env, report_t report, int report_wait, ptr_msg msg, int gap);
  env.engine.wait_idle();
  @(posedge env.ctrl.clk);
  report.delay = report_wait;
  env.exchange.push(report);
  msg.gap_before = gap;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
endtask

// Message first beat minus report last beat
task automatic launch_at_offset(ptr_env env, report_t report, ptr_msg msg, int offset);
  int spread = offset + int'(ReportBeats) - 1;
  if (spread >= 0) launch(env, report, 0, msg, spread);
  else launch(env, report, -spread, msg, 0);
endtask

task automatic check_offset(ptr_env env, ptr_msg msg, int offset);
  longint r;
  int waited = 0;
  env.engine.wait_accepted(msg, 1);
  while (!env.exchange.idle() && waited < ReportWaitLimit) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  if (!env.exchange.idle() || env.exchange.taken_edges.size() == 0) begin
    env.check(0, "the report of an offset case was not taken");
    return;
  end
  r = env.exchange.taken_edges[$];
  env.check(msg.first_edge - r == offset, $sformatf(
            "message at edge %0d, report at %0d: offset %0d, wanted %0d",
            msg.first_edge,
            r,
            msg.first_edge - r,
            offset
            ));
endtask

// The model's headroom of a neutralize-mode account made visible at the ports: a quote of
// headroom + 1 on the probe instrument gets GROSS, one of exactly headroom passes, and a
// zero-quantity requote gives it back
task automatic probe_headroom(ptr_env env, int unsigned account);
  longint headroom;
  ptr_msg msg;
  ptr_expect item;
  settle(env);
  headroom = env.model.headroom(account);
  if (headroom < 0 || headroom >= 2 * 65535) begin
    env.check(0, $sformatf("headroom %0d of account %0d out of the probe's range", headroom,
                           account));
    return;
  end
  msg = probe_quote(env, account, headroom + 1);
  env.engine.send(msg);
  item = expect_msg(msg, OutNeutralized, ReasonNone);
  item.entry_reasons.push_back(ReasonGross);
  msg = probe_quote(env, account, headroom);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = probe_quote(env, account, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  settle(env);
endtask

// Same for a reject-mode account, whose GROSS drop fences it for a while
task automatic probe_headroom_reject(ptr_env env, int unsigned account);
  longint headroom;
  ptr_msg msg;
  ptr_expect item;
  settle(env);
  env.cycles(40);
  headroom = env.model.headroom(account);
  if (headroom < 0 || headroom >= 2 * 65535) begin
    env.check(0, $sformatf("headroom %0d of account %0d out of the probe's range", headroom,
                           account));
    return;
  end
  msg = probe_quote(env, account, headroom + 1);
  env.engine.send(msg);
  item = expect_msg(msg, OutDropped, ReasonEntry);
  item.entry_reasons.push_back(ReasonGross);
  settle(env);
  env.cycles(40);
  msg = probe_quote(env, account, headroom);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = probe_quote(env, account, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  settle(env);
endtask

task automatic probe_setup(ptr_env env);
  exposure_setup(env);
  env.host.cfg_instr(ProbeInstrument, 1, 0, 1, 65535, 64'd1 << 40, 3, 1'b0);
endtask

// Instruments of one slot bank, reference 1000 and band 100
task automatic cfg_bank_instruments(ptr_env env, int unsigned bank, int count);
  for (int k = 0; k < count; k++) begin
    env.host.cfg_instr(bank_instrument(bank, k), 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  end
endtask

// From the first window on, a stall must fall inside a restore window, continue a hold that
// began there, be a write pool hold of the model, or come within one pool's worth of cycles
// after such a hold ends. A restore still running at the end of its fence holds the ingress
// until it is done, and its pool writes, which the model does not see, drain after it.
function automatic void check_stalls_within(ptr_env env, longint from_edge[$], longint to_edge[$],
                                            string what);
  localparam longint Grace = (LaneCount > 1) ? 80 : 38;
  int outside = 0;
  longint held_until = -1;
  foreach (env.stall_edges[i]) begin
    longint stall = env.stall_edges[i];
    bit covered = stall < from_edge[0] || stall == held_until + 1 ||
        env.model.pool_held_at.exists(stall);
    foreach (from_edge[w]) begin
      if (stall >= from_edge[w] && stall <= to_edge[w]) covered = 1;
    end
    if (!covered && held_until >= 0 && stall <= held_until + Grace) begin
      $display("%s: ingress stall at edge %0d taken as restore writes draining", what, stall);
      covered = 1;
    end
    if (covered && stall >= from_edge[0]) held_until = stall;
    if (!covered) begin
      if (outside < 4) $display("%s: ingress stall at edge %0d", what, stall);
      outside++;
    end
  end
  env.check(outside == 0, $sformatf("%s: %0d ingress stall cycles outside the restore holds",
                                    what, outside));
endfunction

// Every entry of a long run of beats in one slot bank, each on its own slot
task automatic test_bank_hammer(ptr_env env);
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  int accounts = 32;
  int instruments = 16;
  longint stalls_before;
  env.bring_up();
  cfg_bank_instruments(env, bank, instruments);

  // Neutralize mode throughout, so no restore pauses the exact check of the pool hold
  for (int a = 0; a < accounts; a++) begin
    env.cfg_acct(a, 64'(150_000 + $urandom_range(150_000)), 32'h7fff_ffff, 32'h7fff_ffff,
                 ModeNeutralize);
  end
  env.cycles(16);
  env.engine.set_full_load();
  stalls_before = env.stall_cycles;
  for (int pass = 0; pass < 2; pass++) begin
    for (int a = 0; a < accounts; a++) begin
      ptr_msg msg = env.engine.mass_quote(a % SessionCount, a);
      for (int k = 0; k < instruments; k++) begin
        int bid = 905 + $urandom_range(90);
        int unsigned instrument = bank_instrument(bank, (k + pass * 5) % instruments);
        env.check(slot_bank(a, instrument) == bank, "hammer key outside its bank");
        msg.add_quote(instrument, bid, bid + $urandom_range(20, 1), $urandom_range(20, 1),
                      $urandom_range(20, 1));
      end
      env.engine.send(msg);
    end
  end
  settle(env);
  $display("bank hammer on bank %0d: %0d ingress stall cycles", bank,
           env.stall_cycles - stalls_before);
  env.check(env.stall_cycles > stalls_before,
            "the slot bank's write queue never held the ingress");
  env.check(env.l_wrong == 0 && env.m_wrong == 0, "latency wrong");
  env.check_exposure();
endtask

// A doomed reject-mode 256-entry message in one bank while other accounts stream behind it
task automatic test_restore_bank_concentrated(ptr_env env);
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  int unsigned account = 2;
  int count = 256;
  int fence = 16 + (count + LaneCount - 1) / LaneCount;
  longint from_edge[$];
  longint to_edge[$];
  ptr_msg doomed;
  ptr_expect item;
  env.bring_up();
  cfg_bank_instruments(env, bank, 64);
  env.cfg_acct(4, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);

  // Live quotes on the bank first, so the restore has old records to bring back
  for (int k = 0; k < 64; k += 8) begin
    ptr_msg msg = env.engine.mass_quote(0, account);
    for (int i = k; i < k + 8; i++) msg.add_quote(bank_instrument(bank, i), 990, 1010, 5, 5);
    env.engine.send(msg);
  end
  settle(env);
  env.cycles(64);

  env.engine.set_full_load();
  doomed = env.engine.mass_quote(0, account);
  for (int j = 0; j < count - 1; j++) begin
    doomed.add_quote(bank_instrument(bank, j % 64), 950 + $urandom_range(50), 1010, 10, 10);
  end
  doomed.add_quote(bank_instrument(bank, 3), 850, 1010, 10, 10);
  env.engine.send(doomed);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, count, count - 1, ReasonCollar);
  // The other accounts quote outside the bank, so only the restore may hold the ingress
  for (int m = 0; m < 60; m++) begin
    ptr_msg msg = env.engine.mass_quote(m % SessionCount, (m % 3 == 2) ? 4 : m % 2);
    repeat (1 + $urandom_range(6)) begin
      int unsigned instrument;
      do instrument = $urandom_range(15); while (instrument % SlotBankCount == bank);
      msg.add_quote(instrument, 990, 1010, $urandom_range(9, 1), $urandom_range(9, 1));
    end
    env.engine.send(msg);
  end
  settle(env);
  from_edge.push_back(doomed.first_edge);
  to_edge.push_back(doomed.last_edge + 5 + fence);
  $display("doomed message at edges %0d to %0d, fence %0d", doomed.first_edge, doomed.last_edge,
           fence);
  check_stalls_within(env, from_edge, to_edge, "restore in one bank");
  env.check_exposure();
endtask

// Write queues filled at the top level: an open-order bank, then a quote-slot bank
task automatic test_write_queue_full(ptr_env env);
  int unsigned bank = $urandom_range(3);
  int unsigned slot_bank_index = $urandom_range(SlotBankCount - 1);
  longint stalls_before;
  env.bring_up();
  cfg_bank_instruments(env, slot_bank_index, 8);
  env.cycles(16);
  env.engine.set_full_load();

  // New orders whose keys all fall in one open-order bank, then their cancels
  stalls_before = env.stall_cycles;
  for (int m = 0; m < 96; m++) begin
    int unsigned client = client_in_set(0, bank + 4 * m, 1);
    ptr_msg msg;
    env.check(order_bank(0, client) == bank, "order outside its bank");
    msg = env.engine.new_order(m % SessionCount, 0, client, m % 16, 1000, 5, m % 2);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  settle(env);
  $display("open-order bank %0d: %0d ingress stall cycles", bank,
           env.stall_cycles - stalls_before);
  if (LaneCount > 1)
    env.check(env.stall_cycles > stalls_before, "the open-order bank's queue never held the ingress");

  // Every entry of 256-entry messages in one slot bank
  stalls_before = env.stall_cycles;
  for (int m = 0; m < 4; m++) begin
    ptr_msg msg = env.engine.mass_quote(0, m % 2);
    for (int j = 0; j < 256; j++) msg.add_quote(bank_instrument(slot_bank_index, j % 8), 990, 1010,
                                                1 + j % 7, 1 + j % 5);
    env.engine.send(msg);
  end
  settle(env);
  $display("quote-slot bank %0d: %0d ingress stall cycles", slot_bank_index,
           env.stall_cycles - stalls_before);
  finish_checks(env);
  env.check_exposure();
endtask

// Doomed 256-entry reject-mode messages of five accounts back to back, so the undo log holds
// the rows of several messages at once
task automatic test_undo_log_full(ptr_env env);
  int unsigned doomed_accounts[5] = '{2, 3, 30, 31, 32};
  int count = 256;
  int fence = 16 + (count + LaneCount - 1) / LaneCount;
  longint from_edge[$];
  longint to_edge[$];
  ptr_msg doomed[5];
  env.bring_up();
  for (int a = 30; a < 33; a++) env.cfg_acct(a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(16);
  env.engine.set_full_load();
  foreach (doomed_accounts[i]) begin
    ptr_expect item;
    doomed[i] = env.engine.mass_quote(i % SessionCount, doomed_accounts[i]);
    for (int j = 0; j < count - 1; j++) doomed[i].add_quote((i + j) % 16, 990, 1010, 3, 3);
    doomed[i].add_quote(i, 990, 1200, 3, 3);
    env.engine.send(doomed[i]);
    item = expect_msg(doomed[i], OutDropped, ReasonEntry);
    expect_entry_drop(item, count, count - 1, ReasonCollar);
  end
  for (int m = 0; m < 40; m++) begin
    ptr_msg msg = env.engine.mass_quote(m % SessionCount, m % 2);
    add_valid_quotes(msg, 1 + $urandom_range(10));
    env.engine.send(msg);
  end
  settle(env);
  foreach (doomed[i]) begin
    from_edge.push_back(doomed[i].first_edge);
    to_edge.push_back(doomed[i].last_edge + 5 + fence);
  end
  check_stalls_within(env, from_edge, to_edge, "undo log");

  // The doomed accounts quote again once their fences are over
  foreach (doomed_accounts[i]) begin
    ptr_msg msg = env.engine.mass_quote(0, doomed_accounts[i]);
    add_valid_quotes(msg, 5);
    env.engine.send(msg);
  end
  finish_checks(env);
  env.check_exposure();
endtask

// A fill for the replaced version at every cycle offset around the replacing entry of a
// reject-mode message that is then dropped, so the fill's effect stays visible. After each
// restore a second fill names the restored version, which is live again.
task automatic test_fill_at_every_offset(ptr_env env);
  int unsigned account = 3;
  int count = 16 * LaneCount - 1;
  int unsigned version;
  longint headroom;
  longint taken;
  int notional_live = 200;
  int live;
  int position = 0;
  int credits = 0;
  int credit_offset = (LaneCount > 1) ? 9 : 8;
  ptr_msg msg;
  probe_setup(env);
  env.cfg_acct(account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(8);

  // Live bid of 20 at 10 on instrument 30, and a live quote on 31 so the dropped message
  // creates no slot
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(30, 10, 0, 20, 0);
  msg.add_quote(31, 10, 0, 1, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  version = version_of(msg, 0);
  settle(env);
  headroom = 100_000 - 210;
  env.check(env.model.headroom(account) == headroom, "model headroom after the first quote");

  for (int offset = -4; offset <= 12; offset++) begin
    ptr_msg doomed = env.engine.mass_quote(0, account);
    ptr_expect item;

    // Each case starts from a fresh live bid of 20
    msg = env.engine.mass_quote(0, account);
    msg.add_quote(30, 10, 0, 20, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    version = version_of(msg, 0);
    settle(env);
    headroom -= 200 - notional_live;
    notional_live = 200;

    doomed.add_quote(30, 10, 0, 20, 0);
    repeat (count - 2) doomed.add_quote(31, 10, 0, 1, 0);
    doomed.add_quote(31, 20, 0, 1, 0);
    launch_at_offset(env, quote_report(env, 2, account, 30, 0, 3, 10, version), doomed, offset);
    item = expect_msg(doomed, OutDropped, ReasonEntry);
    expect_entry_drop(item, count, count - 1, ReasonCollar);
    check_offset(env, doomed, offset);
    settle(env);

    // Applied before the replacing entry, the fill takes 3 off the live bid and returns 30.
    // Otherwise it finds a newer or in-flight version and moves the position only. The entry
    // rides in the header's beat in the large build and in the next beat in the small one.
    live = 20;
    if (offset >= credit_offset) begin
      headroom += 30;
      live = 17;
      credits++;
    end
    position += 3;
    env.check(env.model.headroom(account) == headroom, $sformatf(
              "offset %0d: model headroom %0d, worked out %0d",
              offset,
              env.model.headroom(account),
              headroom
              ));

    // The restore brought back the quote under its own version, so a fill naming that
    // version takes 2 off the bid and returns 20
    report_now(env, quote_report(env, 2, account, 30, 0, 2, 10, version), taken);
    settle(env);
    live -= 2;
    headroom += 20;
    position += 2;
    check_slot(env, account, 30, slot_want(1'b1, live, 0, position, version, 1'b0, 64'(10 * live)),
               $sformatf("offset %0d after the restore", offset));
    env.check(env.model.headroom(account) == headroom, $sformatf(
              "offset %0d: model headroom %0d after the fill of the restored quote, worked out %0d",
              offset,
              env.model.headroom(account),
              headroom
              ));
    notional_live = 10 * live;
    env.cycles(48);
  end
  env.check(credits == 13 - credit_offset, "the fills before the write did not all land");
  probe_headroom_reject(env, account);
  finish_checks(env);
endtask

// Fills and cancels after a multiplier change return what was charged at acceptance
task automatic test_multiplier_change_live_quote(ptr_env env);
  int unsigned account = 1;
  int unsigned client = 2201;
  int unsigned version;
  longint taken;
  ptr_msg msg;
  probe_setup(env);
  env.cfg_acct(account, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(8);

  // Bid 500 at 10 and ask 400 at 12, notional 9,800, and a buy order of 300 at 10, 3,000
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(30, 10, 12, 500, 400);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  version = version_of(msg, 0);
  msg = env.engine.new_order(0, account, client, 31, 10, 300, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  settle(env);
  env.check(env.model.headroom(account) == 87_200, "model headroom after the quote and order");

  // Multiplier 3 on both instruments
  env.host.cfg_instr(30, 10, 5, 3, 1000, 64'd1 << 40, 3, 1'b0);
  env.host.cfg_instr(31, 10, 5, 3, 1000, 64'd1 << 40, 3, 1'b0);
  env.cycles(8);
  probe_headroom(env, account);

  // Fills return 2,000, 1,200 and 1,000, the cancels 3,000, 3,600 and 2,000
  report_now(env, quote_report(env, 2, account, 30, 0, 200, 10, version), taken);
  report_now(env, quote_report(env, 2, account, 30, 1, 100, 12, version), taken);
  report_now(env, order_report(env, 2, account, client, 31, 0, 100, 10), taken);
  settle(env);
  env.check(env.model.headroom(account) == 91_400, $sformatf(
            "model headroom %0d after the fills, worked out 91400", env.model.headroom(account)));
  probe_headroom(env, account);
  report_now(env, quote_report(env, 3, account, 30, 0, 0, 10, version), taken);
  report_now(env, quote_report(env, 3, account, 30, 1, 0, 12, version), taken);
  report_now(env, order_report(env, 3, account, client, 31, 0, 0, 10), taken);
  settle(env);
  env.check(env.model.headroom(account) == 100_000, $sformatf(
            "model headroom %0d after the cancels, worked out 100000", env.model.headroom(account)
            ));
  probe_headroom(env, account);

  // A new quote is charged at the new multiplier: 10 x 100 x 3
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(30, 10, 0, 100, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  settle(env);
  env.check(env.model.headroom(account) == 97_000, "new quote charged at the new multiplier");
  probe_headroom(env, account);
  finish_checks(env);
  env.check_exposure();
endtask

// A full slot set freed by cancels, the way taken again from r + 11, and a late fill unknown
task automatic test_slot_release(ptr_env env);
  int unsigned accounts[5] = '{5, 6, 17, 40, 63};
  int unsigned set_index = $urandom_range((1 << SlotSetBits) - 1);
  int unsigned instruments[5];
  int unsigned versions[5];
  int entry_shift = (LaneCount > 1) ? 0 : 1;
  bit [31:0] unknown_before;
  longint taken;
  ptr_expect item;
  env.bring_up();
  env.host.read(RegReportsUnknown, unknown_before);
  foreach (accounts[k]) begin
    instruments[k] = instrument_in_set(accounts[k], set_index);
    env.host.cfg_instr(instruments[k], 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
    env.cfg_acct(accounts[k], 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  end
  env.cycles(16);
  env.engine.set_gaps(0, 4);
  for (int k = 0; k < 4; k++) begin
    item = send_key(env, accounts[k], instruments[k], 990, 0);
    versions[k] = version_of(item.msg, 0);
  end
  void'(send_key(env, accounts[4], instruments[4], 990, ReasonCapacity));
  settle(env);

  // Key 0 acknowledged then cancelled, key 1 cancelled: both freed, so the set has room
  report_now(env, quote_report(env, 1, accounts[0], instruments[0], 0, 0, 990, versions[0]), taken);
  report_now(env, quote_report(env, 3, accounts[0], instruments[0], 0, 0, 990, versions[0]), taken);
  report_now(env, quote_report(env, 3, accounts[0], instruments[0], 1, 0, 1000, versions[0]),
             taken);
  report_now(env, quote_report(env, 3, accounts[1], instruments[1], 1, 0, 1000, versions[1]),
             taken);
  report_now(env, quote_report(env, 3, accounts[1], instruments[1], 0, 0, 990, versions[1]), taken);
  settle(env);
  item = send_key(env, accounts[4], instruments[4], 990, 0);
  versions[4] = version_of(item.msg, 0);
  item = send_key(env, accounts[0], instruments[0], 990, 0);
  versions[0] = version_of(item.msg, 0);
  void'(send_key(env, accounts[1], instruments[1], 990, ReasonCapacity));
  settle(env);

  // The last cancel of key 3 at r: a new key whose entry beat comes at r + 9 and r + 10 still
  // finds the set full. The entry follows the header's beat in the small build.
  for (int offset = 9; offset <= 11; offset++) begin
    ptr_msg msg = env.engine.mass_quote(accounts[1] % SessionCount, accounts[1]);
    report_now(env, quote_report(env, 3, accounts[3], instruments[3], 0, 0, 990, versions[3]),
               taken);
    settle(env);
    msg.add_quote(instruments[1], 995, 1005, 1, 1);
    launch_at_offset(env,
                     quote_report(env, 3, accounts[3], instruments[3], 1, 0, 1000, versions[3]),
                     msg, offset - entry_shift);
    item = expect_msg(msg, (offset < 11) ? OutNeutralized : OutPass, (offset < 11) ? 0 : -1);
    item.entry_reasons.push_back((offset < 11) ? ReasonCapacity : 0);
    check_offset(env, msg, offset - entry_shift);
    settle(env);
    if (offset < 11) begin
      item = send_key(env, accounts[3], instruments[3], 990, 0);
      versions[3] = version_of(item.msg, 0);
      settle(env);
    end
  end

  // Key 3 is gone, so a late fill of its last version changes nothing and is counted
  report_now(env, quote_report(env, 2, accounts[3], instruments[3], 0, 1, 990, versions[3]), taken);
  settle(env);
  env.cycles(40);
  finish_checks(env);
  read_expect(env, RegReportsUnknown, unknown_before + 1, "REPORTS_UNKNOWN");
  env.check_exposure();
endtask

// Fills on the hot slot at full report rate during the hot-instrument load
task automatic test_mq_hot_instrument_fills(ptr_env env);
  bit traffic_done;
  int observed;
  int unsigned hot_versions[$];
  env.bring_up();
  env.engine.set_full_load();
  env.exchange.delay_max = 0;
  for (int m = 0; m < 6; m++) begin
    ptr_msg msg = env.engine.mass_quote(0, (m < 4) ? 0 : m - 2);
    for (int j = 0; j < 256; j++) begin
      int bid = 1000 - $urandom_range(95);
      msg.add_quote(3, bid, bid + $urandom_range(20), $urandom_range(1000), $urandom_range(1000));
    end
    env.engine.send(msg);
    if (m < 4) for (int j = 0; j < 256; j++) hot_versions.push_back(version_of(msg, j));
  end
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      @(posedge env.ctrl.clk);
      if (env.exchange.queue.size() < 2) begin
        int unsigned version = hot_versions[$urandom_range(hot_versions.size() - 1)];
        env.exchange.push(quote_report(env, 2, 0, 3, $urandom_range(1), $urandom_range(3, 1), 1000,
                                       version));
      end
    end
  join
  settle(env);
  env.check(env.exchange.sent > 100, $sformatf("only %0d reports taken", env.exchange.sent));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.check(env.l_wrong == 0 && env.m_wrong == 0, "latency wrong");
  env.check_exposure();
endtask

// Order traffic at full load with reports at full rate
task automatic test_reports_full_rate(ptr_env env);
  bit traffic_done;
  int observed;
  env.bring_up();
  env.engine.set_full_load();
  env.exchange.delay_max = 0;
  for (int i = 0; i < 400; i++) random_message(env, $urandom_range(3), 3, 8);
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      @(posedge env.ctrl.clk);
      while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
      if (env.exchange.queue.size() < 2) begin
        int unsigned pick = $urandom_range(39);
        if (pick == 0) env.exchange.malformed(ShapeBadLast);
        else if (pick == 1) env.exchange.malformed(ShapeBadKeep);
        else if (pick < 20) env.exchange.random_order_activity(1);
        else env.exchange.random_activity(1);
      end
    end
  join
  settle(env);
  env.check(env.exchange.sent > 100, $sformatf("only %0d reports taken", env.exchange.sent));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.check(env.l_samples > 50 && env.l_wrong == 0 && env.m_wrong == 0, "L or M wrong");
  env.check_exposure();
endtask

// Single orders with their expected verdicts, long and short limits 100 and 60 open each way
function automatic void squashed_burst(ptr_env env, int unsigned account, int unsigned instrument,
                                       int unsigned client_base, ptr_msg squashed,
                                       int squashed_reason);
  bit reject = env.mode_of[account] == ModeReject;
  ptr_msg msg;
  ptr_expect item;
  env.engine.send(squashed, 1);
  void'(expect_msg(squashed, OutDropped, squashed_reason));
  msg = env.engine.new_order(0, account, client_base + 1, instrument, 10, 40, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.new_order(0, account, client_base + 2, instrument, 10, 40, 1);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.new_order(0, account, client_base + 3, instrument, 10, 1, 0);
  env.engine.send(msg);
  item = expect_msg(msg, OutDropped, reject ? ReasonEntry : ReasonNone);
  item.entry_reasons.push_back(ReasonLong);
  msg = env.engine.new_order(0, account, client_base + 4, instrument, 10, 1, 1);
  env.engine.send(msg);
  item = expect_msg(msg, OutDropped, reject ? ReasonEntry : ReasonNone);
  item.entry_reasons.push_back(ReasonShort);
endfunction

function automatic void open_both_ways(ptr_env env, int unsigned account, int unsigned instrument,
                                       int unsigned client_base);
  ptr_msg msg = env.engine.new_order(0, account, client_base, instrument, 10, 60, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.new_order(0, account, client_base + 1000, instrument, 10, 60, 1);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
endfunction

// The beats right behind a beat squashed at select are judged as if it had never come
task automatic test_squashed_beat_long_short(ptr_env env);
  int unsigned account = 24;
  int unsigned fenced_account = 25;
  int count = 20;
  int fence = 16 + (count + LaneCount - 1) / LaneCount;
  ptr_msg msg;
  ptr_msg doomed;
  ptr_expect item;
  exposure_setup(env);
  env.cfg_acct(account, 64'd1 << 40, 100, 100, ModeNeutralize);
  env.cfg_acct(fenced_account, 64'd1 << 40, 100, 100, ModeReject);
  env.cycles(8);

  // Squashed for DUPLICATE
  open_both_ways(env, account, 30, 2400);
  settle(env);
  env.engine.set_full_load();
  msg = env.engine.new_order(0, account, 2400, 30, 10, 30, 0);
  msg.gap_before = 0;
  msg.gap_inside = 0;
  squashed_burst(env, account, 30, 2410, msg, ReasonDuplicate);
  settle(env);

  // Squashed for UNKNOWN_ID
  open_both_ways(env, account, 31, 2500);
  settle(env);
  msg = env.engine.replace(0, account, 2599, 31, 10, 30, 0);
  msg.gap_before = 0;
  msg.gap_inside = 0;
  squashed_burst(env, account, 31, 2510, msg, ReasonUnknownId);
  settle(env);

  // Squashed by a fence: the order's first beat comes at the fence's last edge d + F
  open_both_ways(env, fenced_account, 32, 2600);
  settle(env);
  env.cycles(40);
  doomed = env.engine.mass_quote(0, fenced_account);
  doomed.add_quote(33, 20, 21, 1, 1);
  repeat (count - 1) doomed.add_quote(33, 10, 11, 1, 1);
  doomed.gap_before = 4;
  doomed.gap_inside = 0;
  env.engine.send(doomed, 1);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  item.entry_reasons.push_back(ReasonCollar);
  msg = env.engine.new_order(0, fenced_account, 2600 + 50, 32, 10, 30, 0);
  msg.gap_before = fence + 4;
  msg.gap_inside = 0;
  squashed_burst(env, fenced_account, 32, 2610, msg, ReasonFence);
  settle(env);
  env.check(msg.first_edge == doomed.last_edge + 5 + fence, $sformatf(
            "fenced order at edge %0d, the fence's last edge is %0d",
            msg.first_edge,
            doomed.last_edge + 5 + fence
            ));
  finish_checks(env);
  env.check_exposure();
endtask

// Replaces against long, short and gross limits, with the old order taken out
task automatic test_replace_takes_old_out(ptr_env env);
  int unsigned account = 26;
  int unsigned short_account = 27;
  ptr_msg msg;
  probe_setup(env);
  env.cfg_acct(account, 1000, 100, 100, ModeNeutralize);
  env.cfg_acct(short_account, 64'd1 << 40, 100, 100, ModeReject);
  env.cycles(8);

  // Order messages of one client id at least four edges apart, outside the in-flight windows
  // of single orders
  env.engine.set_gaps(0, 0);
  env.engine.min_gap = 4;

  // Buy 60 at 10 leaves headroom 400. Buy 90 fits only with the 60 taken out (long 150 and
  // gross short by 500 otherwise), and buy 100 leaves headroom at exactly zero.
  msg = env.engine.new_order(0, account, 2601, 30, 10, 60, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.replace(0, account, 2601, 30, 10, 90, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.replace(0, account, 2601, 30, 10, 100, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  settle(env);
  env.check(env.model.headroom(account) == 0, "model headroom after the replaces");

  // Sell 70, then sell 100 against a short limit of 100
  msg = env.engine.new_order(0, short_account, 2701, 31, 10, 70, 1);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  msg = env.engine.replace(0, short_account, 2701, 31, 10, 100, 1);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  finish_checks(env);
  env.check_exposure();
endtask

task automatic test_replace_breaks_limit(ptr_env env);
  int unsigned accounts[2] = '{28, 29};
  ptr_msg msg;
  ptr_expect item;
  probe_setup(env);
  env.host.cfg_instr(35, 0, 5, 1, 1000, 64'd1 << 40, 3, 1'b0);
  env.cfg_acct(accounts[0], 1000, 100, 100, ModeNeutralize);
  env.cfg_acct(accounts[1], 1000, 100, 100, ModeReject);
  env.cycles(8);

  // Order messages of one client id at least four edges apart, outside the in-flight windows
  // of single orders
  env.engine.set_gaps(0, 0);
  env.engine.min_gap = 4;
  foreach (accounts[i]) begin
    int unsigned account = accounts[i];
    int drop_reason = (i == 1) ? ReasonEntry : ReasonNone;
    int unsigned client = 2800 + 10 * i;

    // Buy 60 at 10, headroom 400: 101 breaks the long limit even with the 60 out, 100 at 11
    // breaks the gross limit by 100, and 100 at 10 fits exactly
    msg = env.engine.new_order(0, account, client, 30, 10, 60, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    msg = env.engine.replace(0, account, client, 30, 10, 101, 0);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonLong);
    msg = env.engine.replace(0, account, client, 30, 11, 100, 0);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonGross);
    msg = env.engine.replace(0, account, client, 30, 10, 100, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));

    // Sell side: 100 open, a replace to sell 101 breaks the short limit
    msg = env.engine.new_order(0, account, client + 1, 35, 0, 100, 1);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    msg = env.engine.replace(0, account, client + 1, 35, 0, 101, 1);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, drop_reason);
    item.entry_reasons.push_back(ReasonShort);

    // A replace that names another instrument or side finds no such order
    msg = env.engine.replace(0, account, client + 1, 30, 0, 10, 1);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonUnknownId));
    msg = env.engine.replace(0, account, client + 1, 35, 0, 10, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonUnknownId));
  end
  finish_checks(env);
  foreach (accounts[i]) begin
    env.check(env.model.headroom(accounts[i]) == 0, $sformatf(
              "account %0d model headroom %0d, worked out 0",
              accounts[i],
              env.model.headroom(accounts[i])
              ));
  end
  env.check_exposure();
endtask

// Instrument updates during a 256-entry message and between back-to-back quotes on the
// updated instrument, each applied exactly at its marker
task automatic test_update_during_long_hot(ptr_env env);
  int unsigned instrument = 5;
  bit [31:0] words[8];
  bit [31:0] applied;
  bit traffic_done;
  int applied_before;
  ptr_msg long_msg;
  env.bring_up();
  env.engine.set_full_load();
  env.host.read(RegUpdatesApplied, applied);
  applied_before = applied;
  env.host.commits = 0;
  long_msg = env.engine.mass_quote(0, 0);
  for (int j = 0; j < 256; j++) long_msg.add_quote(instrument, 905 + $urandom_range(10), 1010, 10, 10);
  env.engine.send(long_msg);
  for (int m = 0; m < 300; m++) begin
    ptr_msg msg = env.engine.mass_quote(m % SessionCount, 0);
    repeat (LaneCount > 1 ? 3 : 1) msg.add_quote(instrument, 903 + $urandom_range(12),
                                                 1000 + $urandom_range(10), 10, 10);
    env.engine.send(msg);
  end

  // Bands of 90 and 100 make a bid between 903 and 909 depend on the update in force
  env.host.instr_words(words, 1000, 90, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b1);
  env.host.stage(instrument, words, 6);
  env.engine.wait_accepted(long_msg, 2);
  env.host.commit_staged(KindInstrument);
  env.check(long_msg.beats_accepted < long_msg.beat_count(),
            "the first commit did not land while the long message was open");
  env.engine.wait_accepted(long_msg, long_msg.beat_count());
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    for (int u = 1; !traffic_done; u++) begin
      env.host.instr_words(words, 1000, (u % 2 != 0) ? 100 : 90, 1, 1000, 64'd1_000_000_000, 3,
                           1'b0, 1'b1);
      env.host.stage(instrument, words, 6);
      env.host.commit_staged(KindInstrument, 1'b0);
      env.cycles($urandom_range(12));
    end
  join
  settle(env);
  env.check(env.host.commit_refusals == 0, $sformatf(
            "%0d commits refused", env.host.commit_refusals));
  env.check(env.host.commits > 10, $sformatf("only %0d updates", env.host.commits));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.cycles(8);
  read_expect(env, RegUpdatesApplied, applied_before + env.host.commits, "UPDATES_APPLIED");
  env.check_exposure();
endtask

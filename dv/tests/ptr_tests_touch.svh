// The revealing beat of a kill abort beside a quote fill, and whether its entries touch the slot

localparam int RevealLead = 4;
localparam int unsigned RevealFiller = 1;
localparam int unsigned RevealSecondInstrument = 2;
localparam int unsigned RevealFirstHot = 4;
localparam longint unsigned RevealGross = 64'd1 << 40;

// The live quote is 20 at 990 and 30 at 1000 with multiplier 1. A fill of 3 on its bid returns
// 3 x 990 when it acts on the live quote.
localparam int unsigned RevealFillQty = 3;
localparam longint unsigned RevealLiveNotional = 49_800;
localparam longint unsigned RevealFilledNotional = RevealLiveNotional - RevealFillQty * 990;

typedef enum int {
  RevealSameSlot,
  RevealOtherInstrument,
  RevealOtherAccount
} reveal_key_e;

// Quote notional that each account's hot slots should hold, summed
longint unsigned reveal_exposure[int unsigned];

// Hot instruments are used once each, so every case starts from a fresh slot
int unsigned reveal_next_hot = RevealFirstHot;

task automatic reveal_bring_up(ptr_env env, output longint delay);
  env.bring_up();
  start_review(env);
  review_ingress_on = 1'b1;
  reveal_exposure.delete();
  reveal_next_hot = RevealFirstHot;
  write_delay(env, delay);
endtask

task automatic reveal_live_quote(ptr_env env, int unsigned account, int unsigned hot,
                                 output int unsigned version);
  ptr_msg msg = env.engine.mass_quote(0, account);
  msg.add_quote(hot, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  settle(env);
endtask

// A mass quote of three beats whose second beat carries the probe in one lane and the filler
// instrument in the others. The first beat carries filler entries after the header.
function automatic ptr_msg reveal_message(ptr_env env, int unsigned account, int unsigned probe,
                                          int probe_lane);
  ptr_msg msg = env.engine.mass_quote(0, account);
  repeat (LaneCount - 1) msg.add_quote(RevealFiller, 990, 1000, 1, 1);
  for (int lane = 0; lane < LaneCount; lane++) begin
    if (lane == probe_lane) msg.add_quote(probe, 990, 1000, 5, 5);
    else msg.add_quote(RevealFiller, 990, 1000, 1, 1);
  end
  repeat (LaneCount) msg.add_quote(RevealFiller, 990, 1000, 1, 1);
  return msg;
endfunction

// The hot slot after the fill of 3 on its bid. When an entry touched the slot in the fill's
// window the fill moves only the position, else the live bid falls to 17 and its notional
// returns to headroom. Headroom is the gross limit less the hot slots' notional, since every
// other slot of the account was taken back to an empty quote.
task automatic reveal_check(ptr_env env, int unsigned account, int unsigned hot, bit touched,
                            int unsigned version, string what);
  peek_t seen;
  longint unsigned notional = touched ? RevealLiveNotional : RevealFilledNotional;
  int unsigned live_bid = touched ? 20 : 20 - RevealFillQty;
  longint want_headroom;
  if (!reveal_exposure.exists(account)) reveal_exposure[account] = 0;
  reveal_exposure[account] += notional;
  want_headroom = longint'(RevealGross - reveal_exposure[account]);
  check_slot(env, account, hot,
             slot_want(1'b1, live_bid, 30, int'(RevealFillQty), version, 1'b0, notional), what);
  check_slot(env, account, hot, model_slot(env, account, hot), {what, ", as the model has it"});
  env.host.peek(account, hot, seen, 1'b1);
  env.check(seen.answered && seen.headroom == want_headroom, $sformatf(
            "%s: headroom %0d, expected %0d", what, seen.headroom, want_headroom));
  env.check(seen.headroom == env.model.headroom(account), $sformatf(
            "%s: headroom %0d, the model has %0d", what, seen.headroom,
            env.model.headroom(account)));
endtask

// A live quote on the victim's hot slot, a fill of its bid taken at r, and a kill of a bystander
// account at k. The sender's mass quote takes its first beat at k + first and its second at
// k + 8, where it is still open, so that beat reveals the abort with its entries unjudged. It
// lies at r + offset and carries the probe in lane probe_lane: on the hot slot, on another
// instrument of the victim, or on the hot instrument of another account.
task automatic reveal_case(ptr_env env, longint delay, int offset, int first, bit reject,
                           reveal_key_e key, int probe_lane);
  int unsigned victim = reject ? 2 : 0;
  int unsigned bystander = reject ? 3 : 1;
  int unsigned sender = (key == RevealOtherAccount) ? (reject ? 0 : 2) : victim;
  int unsigned hot = reveal_next_hot++;
  int unsigned probe = (key == RevealOtherInstrument) ? RevealSecondInstrument : hot;
  bit touched = key == RevealSameSlot && offset >= 4 && offset <= 8;
  bit dropped_whole = env.mode_of[sender] == ModeReject || 8 - first <= LatencyL - 6;
  string mode = reject ? "reject" : "neutralize";
  string what = $sformatf("%s, revealing beat at r + %0d, first beat at k + %0d, %s mode, lane %0d",
                          key.name(), offset, first, mode, probe_lane);
  int unsigned version;
  longint start;
  longint planned;
  longint k;
  longint r;
  longint beats[$];
  report_t report;
  ptr_msg msg;
  $display("reveal case: %s", what);
  reveal_live_quote(env, victim, hot, version);
  msg = reveal_message(env, sender, probe, probe_lane);
  report = quote_report(env, 2, victim, hot, 0, RevealFillQty, 990, version);

  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  planned = start + RevealLead + delay;
  msg.gap_before = int'(planned + first - start) - 1;
  msg.gap_inside = 8 - first - 1;
  env.engine.send(msg, 1);
  report.delay = int'(planned + 8 - offset - start) - int'(ReportBeats);
  env.exchange.push(report);
  fork
    begin
      wait_edge(env, start + RevealLead);
      env.host.kill(ScopeAccount, 0, bystander);
    end
  join_none
  void'(expect_msg(msg, dropped_whole ? OutDropped : OutAborted, ReasonKill));
  finish_checks(env);

  k = env.model.kill_change_edge;
  r = env.exchange.taken_edges[$];
  beats_taken(msg, beats);
  env.check(k == planned && r == k + 8 - offset && beats.size() == 3 && beats[0] == k + first &&
                beats[1] == k + 8, $sformatf(
            "%s: kill at %0d, wanted %0d, fill at k + %0d, beats at k + %0d and k + %0d",
            what, k, planned, r - k, (beats.size() > 0) ? beats[0] - k : -1,
            (beats.size() > 1) ? beats[1] - k : -1));
  env.host.unkill(ScopeAccount, 0, bystander);
  env.cycles(8);
  settle(env);
  reveal_check(env, victim, hot, touched, version, what);
endtask

// A kill abort with no beat of the open message at k + 8, so the framer's zero-keep beat reveals
// it there, inside the window of a fill taken at r = k + 2. With header_killed a session kill
// rejects the message at its header (first beat at k + 4) and its second beat, with the hot
// entry in lane 0, comes at k + 5 = r + 3. Otherwise a bystander kill leaves the header alone,
// the message starts at k + 1 and names only the filler instrument.
task automatic reveal_zero_keep_case(ptr_env env, longint delay, bit header_killed);
  int unsigned victim = 0;
  int unsigned bystander = 1;
  int unsigned hot = reveal_next_hot++;
  int first = header_killed ? 4 : 1;
  string kind = header_killed ? "message killed at its header, hot entry at r + 3" :
                                "message open at the kill, filler entries only";
  string what = {"zero-keep revealing beat, ", kind};
  int unsigned version;
  longint start;
  longint planned;
  longint k;
  longint r;
  longint beats[$];
  report_t report;
  ptr_msg msg;
  $display("reveal case: %s", what);
  reveal_live_quote(env, victim, hot, version);
  msg = reveal_message(env, victim, header_killed ? hot : RevealFiller, 0);
  report = quote_report(env, 2, victim, hot, 0, RevealFillQty, 990, version);

  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  planned = start + RevealLead + delay;
  msg.gap_before = int'(planned + first - start) - 1;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);

  // The third beat waits until after k + 8, whatever the second beat's edge
  env.engine.queue[2].gap = 8 - first;
  report.delay = int'(planned + 2 - start) - int'(ReportBeats);
  env.exchange.push(report);
  fork
    begin
      wait_edge(env, start + RevealLead);
      if (header_killed) env.host.kill(ScopeSession, 0, 0);
      else env.host.kill(ScopeAccount, 0, bystander);
    end
  join_none
  void'(expect_msg(msg, (header_killed || 8 - first <= LatencyL - 6) ? OutDropped : OutAborted,
                   ReasonKill));
  finish_checks(env);

  k = env.model.kill_change_edge;
  r = env.exchange.taken_edges[$];
  beats_taken(msg, beats);
  env.check(k == planned && r == k + 2 && beats.size() == 3 && beats[0] == k + first &&
                beats[1] == k + first + 1 && beats[2] > k + 8, $sformatf(
            "%s: kill at %0d, wanted %0d, fill at k + %0d, beats at k + %0d, k + %0d and k + %0d",
            what, k, planned, r - k, (beats.size() > 0) ? beats[0] - k : -1,
            (beats.size() > 1) ? beats[1] - k : -1, (beats.size() > 2) ? beats[2] - k : -1));

  // With no beat at k + 8, the abort beat of a message that is not dropped whole has tkeep zero
  if (!header_killed) begin
    ptr_rx_msg out = (env.egress.aborted.size() > 0) ? env.egress.aborted[$] : null;
    env.check(out != null && same_message(out.header(), msg.header()) &&
                  out.beats.size() == 3 && out.beats[2].keep == '0 &&
                  out.last_edge == k + 8 + LatencyL,
              {what, ": the framer's abort beat did not leave at k + 8 + L with tkeep zero"});
  end
  if (header_killed) env.host.unkill(ScopeSession, 0, 0);
  else env.host.unkill(ScopeAccount, 0, bystander);
  env.cycles(8);
  settle(env);
  reveal_check(env, victim, hot, 1'b0, version, what);
endtask

// Revealing beats at both ends of the fill's window, r + 4 and r + 8, aborted and dropped whole,
// in both modes and in the first and last lane. Its entries touch the slot, so the fill moves
// only the position.
task automatic test_kill_reveal_touch_window(ptr_env env);
  longint delay;
  reveal_bring_up(env, delay);
  for (int i = 0; i < 2; i++) begin
    int offset = (i == 0) ? 4 : 8;
    reveal_case(env, delay, offset, 1, 1'b0, RevealSameSlot, 0);
    reveal_case(env, delay, offset, 2, 1'b0, RevealSameSlot, LaneCount - 1);
    reveal_case(env, delay, offset, 1, 1'b1, RevealSameSlot, LaneCount - 1);
  end
  finish_checks(env);
  review_ingress_on = 1'b0;
endtask

// Revealing beats just outside the window, r + 3 and r + 9, so the fill acts on the live quote
task automatic test_kill_reveal_touch_outside(ptr_env env);
  longint delay;
  reveal_bring_up(env, delay);
  for (int i = 0; i < 2; i++) begin
    int offset = (i == 0) ? 3 : 9;
    reveal_case(env, delay, offset, 1, 1'b0, RevealSameSlot, 0);
    reveal_case(env, delay, offset, 2, 1'b0, RevealSameSlot, LaneCount - 1);
    reveal_case(env, delay, offset, 1, 1'b1, RevealSameSlot, 0);
  end
  finish_checks(env);
  review_ingress_on = 1'b0;
endtask

// Revealing beats inside the window whose probe lies on another slot: another instrument of the
// victim, or the hot instrument of another account. The fill acts on the live quote.
task automatic test_kill_reveal_touch_other_key(ptr_env env);
  longint delay;
  reveal_bring_up(env, delay);
  for (int i = 0; i < 2; i++) begin
    int offset = (i == 0) ? 4 : 8;
    reveal_case(env, delay, offset, 1, 1'b0, RevealOtherInstrument, 0);
    reveal_case(env, delay, offset, 1, 1'b0, RevealOtherAccount, LaneCount - 1);
    reveal_case(env, delay, offset, 1, 1'b1, RevealOtherAccount, 0);
  end
  finish_checks(env);
  review_ingress_on = 1'b0;
endtask

// The framer's zero-keep beat reveals the abort inside the fill's window. It carries no entry,
// so the fill acts on the live quote, also when the beat before it named the hot slot.
task automatic test_kill_reveal_zero_keep(ptr_env env);
  longint delay;
  reveal_bring_up(env, delay);
  reveal_zero_keep_case(env, delay, 1'b1);
  reveal_zero_keep_case(env, delay, 1'b0);
  finish_checks(env);
  review_ingress_on = 1'b0;
endtask

// The revealing beat of a framing error beside a quote fill. Its entries failed the framer's
// checks, so they touch nothing and the fill acts on the live quote.

localparam int FrameRevealLead = 12;

// A live quote on the victim's hot slot and a fill of its bid taken at r. The victim's own mass
// quote of three beats takes its first beat at t_first and its second, which carries the probe on
// the hot slot and shows the framing error, at t_b = t_first + span = r + offset. A short error
// ends the message there, and after a tkeep error the framer discards the third beat.
task automatic frame_reveal_case(ptr_env env, int offset, int span, bit reject, frame_e frame,
                                 int probe_lane);
  int unsigned victim = reject ? 2 : 0;
  int unsigned hot = reveal_next_hot++;
  bit dropped_whole = reject || span <= LatencyL - 6;
  string mode = reject ? "reject" : "neutralize";
  string what = $sformatf("%s on the revealing beat at r + %0d, t_first + %0d, %s mode, lane %0d",
                          frame.name(), offset, span, mode, probe_lane);
  int unsigned version;
  longint start;
  longint first;
  longint r;
  longint beats[$];
  report_t report;
  ptr_msg msg;
  ptr_expect item;
  $display("frame reveal case: %s", what);
  reveal_live_quote(env, victim, hot, version);
  msg = reveal_message(env, victim, hot, probe_lane);
  msg.frame = frame;
  msg.frame_beat = 1;
  report = quote_report(env, 2, victim, hot, 0, RevealFillQty, 990, version);

  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  first = start + FrameRevealLead;
  msg.gap_before = FrameRevealLead - 1;
  msg.gap_inside = span - 1;
  env.engine.send(msg, 1);
  report.delay = int'(first + span - offset - start) - int'(ReportBeats);
  env.exchange.push(report);

  // Only the entries of the first beat were judged, every one of them a filler that passes
  item = expect_msg(msg, dropped_whole ? OutDropped : OutAborted, ReasonLength);
  if (!dropped_whole) item.abort_beat = 1;
  repeat (LaneCount - 1) item.entry_reasons.push_back(0);
  finish_checks(env);

  r = env.exchange.taken_edges[$];
  beats_taken(msg, beats);
  env.check(beats.size() == ((frame == FrameShort) ? 2 : 3) && beats[0] == first &&
                beats[1] == first + span && r == beats[1] - offset, $sformatf(
            "%s: beats at %0d and %0d, wanted %0d and %0d, fill at t_b - %0d",
            what, (beats.size() > 0) ? beats[0] : -1, (beats.size() > 1) ? beats[1] : -1, first,
            first + span, (beats.size() > 1) ? beats[1] - r : -1));
  settle(env);
  reveal_check(env, victim, hot, 1'b0, version, what);
endtask

// Framing errors revealed at both ends of the fill's window, r + 4 and r + 8, by an early tlast
// and by a bad tkeep, with the message dropped whole or aborted, in both modes and in the first
// and last lane
task automatic test_frame_reveal_no_touch(ptr_env env);
  frame_e frames[2] = '{FrameShort, FrameKeep};
  longint delay;
  reveal_bring_up(env, delay);
  foreach (frames[f]) begin
    for (int i = 0; i < 2; i++) begin
      int offset = (i == 0) ? 4 : 8;
      frame_reveal_case(env, offset, 1, 1'b0, frames[f], 0);
      frame_reveal_case(env, offset, int'(LatencyL) - 5, 1'b0, frames[f], LaneCount - 1);
      frame_reveal_case(env, offset, 1, 1'b1, frames[f], LaneCount - 1);
    end
  end
  finish_checks(env);
  review_ingress_on = 1'b0;
endtask

// A replace refused with UNKNOWN_ID because it names another instrument than its order's. Its
// entry passed the framer, so it creates a slot of its own key in the one free way of a full set
// for the next four beats, in the small build too, where it is refused on its entry beat.

localparam int unsigned ReplaceWayAccount = 52;
localparam int unsigned ReplaceHomeInstrument = 3;
localparam int unsigned ReplaceWaySetBase = 1300;

// The replace's entry at t names the set's instrument of its account, and a new key of another
// account follows at t + arrival. Once all is quiet the new key tries again and finds the way
// free, since the replace wrote nothing.
task automatic replace_way_case(ptr_env env, int unsigned client, int arrival,
                                int unsigned set_index);
  int unsigned account = ReplaceWayAccount;
  int unsigned session = account % SessionCount;
  int unsigned others[3] = '{FreeFramingAccount, FreeAcceptedAccount, BlockFillAccount};
  int unsigned new_account = FreeOtherAccount;
  int unsigned instrument = instrument_in_set(account, set_index);
  int unsigned new_instrument = instrument_in_set(new_account, set_index);
  bit passes = arrival >= 5;
  string what = $sformatf("replace naming instrument %0d at t, a new key at t + %0d", instrument,
                          arrival);
  ptr_msg first;
  ptr_msg second;
  ptr_expect item;
  $display("case: %s", what);
  cfg_free_instrument(env, instrument);
  cfg_free_instrument(env, new_instrument);
  foreach (others[k]) cfg_free_instrument(env, instrument_in_set(others[k], set_index));
  env.cycles(16);
  foreach (others[k]) begin
    ptr_msg msg = env.engine.mass_quote(others[k] % SessionCount, others[k]);
    msg.add_quote(instrument_in_set(others[k], set_index), 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
  settle(env);

  // Both entries are the last beats of their messages
  first = env.engine.replace(session, account, client, instrument, 1000, 2, 0);
  first.gap_before = 0;
  first.gap_inside = 0;
  env.engine.send(first, 1);
  void'(expect_msg(first, OutDropped, ReasonUnknownId));
  second = env.engine.mass_quote(new_account % SessionCount, new_account);
  second.add_quote(new_instrument, 990, 1000, 1, 1);
  second.gap_before = arrival - first.beat_count();
  second.gap_inside = 0;
  env.engine.send(second, 1);
  item = expect_msg(second, passes ? OutPass : OutNeutralized, passes ? -1 : int'(ReasonNone));
  item.entry_reasons.push_back(passes ? 0 : ReasonCapacity);
  env.engine.wait_accepted(second, second.beat_count());
  env.check(second.last_edge - first.last_edge == arrival, $sformatf(
            "%s: new key's entry at t + %0d", what, second.last_edge - first.last_edge));
  settle(env);
  finish_checks(env);
  check_free_outcome(env, account, instrument, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0), {
                     what, ", the replace's key"});
  check_free_outcome(env, account, ReplaceHomeInstrument, slot_want(
                     1'b1, 0, 0, 0, 0, 1'b1, 0, 1, 0, 1000), {what, ", the order's slot"});
  check_free_outcome(env, new_account, new_instrument, passes ? slot_want(
                     1'b1, 1, 1, 0, version_of(second, 0), 1'b0, 1990) : slot_want(
                     1'b0, 0, 0, 0, 0, 1'b0, 0), {what, ", the new key"});

  if (!passes) begin
    second = env.engine.mass_quote(new_account % SessionCount, new_account);
    second.add_quote(new_instrument, 990, 1000, 1, 1);
    void'(send_expect(env, second, OutPass));
    settle(env);
    finish_checks(env);
    check_free_outcome(env, new_account, new_instrument, slot_want(
                       1'b1, 1, 1, 0, version_of(second, 0), 1'b0, 1990), {
                       what, ", the new key again at a quiet point"});
  end
endtask

// An open buy of 1 at 1000 on the home instrument, and for every gap a replace of it that names
// an instrument of a full set
task automatic test_replace_other_instrument_way(ptr_env env);
  int unsigned client = fresh_client();
  int unsigned set_index = ReplaceWaySetBase;
  env.bring_up();
  slot_free_accounts(env);
  env.cfg_acct(BlockFillAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(ReplaceWayAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  void'(send_expect(env, env.engine.new_order(ReplaceWayAccount % SessionCount, ReplaceWayAccount,
                                              client, ReplaceHomeInstrument, 1000, 1, 0),
                    OutPass));
  settle(env);
  for (int arrival = 1; arrival <= 5; arrival++) begin
    // The new key's message starts after the replace ends
    if (arrival < (1 + LaneCount) / LaneCount) continue;
    replace_way_case(env, client, arrival, set_index++);
  end
  env.check_exposure();
endtask

// Discarded beats under kills, one-beat drops behind a long drop, the watchdog's unkill edge and
// wide limits

localparam longint unsigned DiscardRingBase = 64'h0000_0002_0000_0000;
localparam int DiscardRingBytes = 65536;
localparam int unsigned Bystander = 1;
localparam int unsigned WideInstrumentUp = 48;
localparam int unsigned WideInstrumentDown = 49;
localparam longint PositionMax = 64'sd2147483647;
localparam longint PositionMin = -64'sd2147483648;
localparam int unsigned FillMax = 65535;
localparam bit [11:0] RegLimitsRefused = 12'h230;
localparam bit [11:0] RegFillsSaturated = 12'h234;

// Counters at a quiet point, each read from the block and compared with the model's count. A
// counter the model gives no value for fails, since it would be compared with nothing.
task automatic check_model_counters(ptr_env env, bit [11:0] addresses[$]);
  int waited = 0;
  while (!env.model.counters_quiet(env.edge_now()) && waited < 4000) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  if (!env.model.counters_quiet(env.edge_now())) begin
    env.check(0, "counters not compared: the model reached no quiet point");
    return;
  end
  foreach (addresses[i]) begin
    bit [31:0] value;
    bit [31:0] want;
    bit [31:0] mask;
    bit [1:0] resp;
    bit [1:0] seen_resp;
    bit known = env.model.csr_read(env.edge_now(), addresses[i], want, mask, resp);
    env.host.reg_read(addresses[i], value, seen_resp);
    env.check(known && mask == '1 && resp == 2'b00, $sformatf(
              "the model gives no count for register 0x%03h", addresses[i]));
    env.check(seen_resp == resp && value == want, $sformatf(
              "register 0x%03h reads %0d resp %0d, the model counts %0d resp %0d",
              addresses[i],
              value,
              seen_resp,
              want,
              resp
              ));
    $display("register 0x%03h reads %0d, the model counts %0d", addresses[i], value, want);
  end
endtask

task automatic check_message_counters(ptr_env env);
  bit [11:0] addresses[$] = '{
      RegMsgIn,
      RegMsgPassed,
      RegMsgDropped,
      RegMsgAborted,
      RegEntryIn,
      RegEntryRejected,
      RegNotices,
      RegFramingErrors,
      RegStallCycles
  };
  check_model_counters(env, addresses);
endtask

// Edges at which the mass cancels injected after an edge entered. The cancels of the bystander
// and of a session kill are not held, so each entered L edges before it left.
function automatic void injection_edges(ptr_env env, longint after, ref longint edges[$]);
  edges.delete();
  foreach (env.egress.kept[i]) begin
    word_t header = env.egress.kept[i].header();
    longint entered = env.egress.kept[i].first_edge - LatencyL;
    if (header[95] && header[7:0] == TypeMassCancel && entered > after) edges.push_back(entered);
  end
endfunction

// Every cancel entered between two beats that the framer discarded
function automatic void check_among(ptr_env env, longint discarded[$], longint entered[$],
                                    string what);
  env.check(entered.size() > 0, {what, ": no mass cancel entered"});
  env.check(discarded.size() >= 2, $sformatf("%s: %0d beats discarded", what, discarded.size()));
  if (discarded.size() < 2) return;
  foreach (entered[i]) begin
    env.check(discarded[0] < entered[i] && discarded[$] > entered[i], $sformatf(
              "%s: mass cancel entered at edge %0d, outside the discarded beats at %0d to %0d",
              what,
              entered[i],
              discarded[0],
              discarded[$]
              ));
  end
  $display("%s: %0d mass cancels entered at edges %0d to %0d among %0d discarded beats (%0d to %0d)",
           what, entered.size(), entered[0], entered[$], discarded.size(), discarded[0],
           discarded[$]);
endfunction

// The account's orders and a mass quote after the case, on the same client ids. A cancel leaves
// its order open until the exchange reports it, so no client id is used again after one.
task automatic follow_up(ptr_env env, int unsigned account, int unsigned client,
                         int unsigned dropped_client);
  ptr_msg msg;
  env.host.unkill(ScopeSession, OtherSession);
  env.host.unkill(ScopeAccount, 0, Bystander);
  env.cycles(8);
  void'(send_expect(env, env.engine.replace(0, account, client, 5, 1001, 12, 0), OutPass));
  if (dropped_client != 0) begin
    void'(send_expect(env, env.engine.new_order(0, account, dropped_client, 6, 1000, 10, 1),
                      OutPass));
    void'(send_expect(env, env.engine.new_order(0, account, dropped_client, 6, 1000, 10, 1),
                      OutDropped, ReasonDuplicate));
  end
  msg = short_quote(env, 0, account, 3 * LaneCount - 1);
  msg.client = client;
  void'(send_expect(env, msg, OutPass));
  void'(send_expect(env, env.engine.cancel(0, account, client), OutPass));
  settle(env);
  finish_checks(env);
endtask

// An open order of the account, whose client id the victim then carries
task automatic open_order(ptr_env env, int unsigned account, int unsigned client);
  void'(send_expect(env, env.engine.new_order(0, account, client, 5, 1000, 10, 0), OutPass));
  finish_checks(env);
endtask

// A long message with a framing error on an early beat: a mass quote with a bad tkeep on its
// third beat, or a new order with no tlast on its last position and 18 beats after it. While its
// later beats are discarded, an account kill of the bystander and 20 edges later a session kill
// inject mass cancels among them.
task automatic framing_discard_case(ptr_env env, int unsigned account, bit order);
  bit reject = env.mode_of[account] == ModeReject;
  int unsigned client = 6000 + 100 * account + 10 * order;
  int revealing;
  int before_account[];
  int before_session[];
  longint k;
  longint beats[$];
  longint discarded[$];
  longint entered[$];
  ptr_msg victim;
  ptr_expect item;

  $display("framing error, %s in %s mode", order ? "new order" : "mass quote",
           reject ? "reject-message" : "neutralize");
  open_order(env, account, client);
  if (order) begin
    victim = env.engine.new_order(0, account, client + 1, 6, 1000, 10, 1);
    victim.frame = FrameLong;
    victim.extra_beats = 18;
    revealing = victim.beat_count() - 1;
    item = expect_msg(victim, OutDropped, ReasonLength);
  end else begin
    victim = short_quote(env, 0, account, 16 * LaneCount - 1);
    victim.client = client;
    victim.frame = FrameKeep;
    victim.frame_beat = 2;
    revealing = 2;

    // The error comes 10 edges after the first beat, past the drop-or-abort boundary
    if (reject) item = expect_msg(victim, OutDropped, ReasonLength);
    else begin
      item = expect_msg(victim, OutAborted, ReasonLength);
      item.abort_beat = 2;
    end
    repeat (2 * LaneCount - 1) item.entry_reasons.push_back(0);
  end
  victim.gap_before = 2;
  victim.gap_inside = 4;
  env.engine.send(victim, 1);
  count_injected(env, ScopeAccount, Bystander, before_account);
  count_injected(env, ScopeSession, 0, before_session);

  env.engine.wait_accepted(victim, revealing + 3);
  env.host.kill(ScopeAccount, 0, Bystander);
  k = env.model.kill_change_edge;
  wait_edge(env, k + 20);
  env.host.kill(ScopeSession, OtherSession);
  finish_checks(env);
  check_injected(env, before_account, ScopeAccount, 0, Bystander);
  check_injected(env, before_session, ScopeSession, OtherSession, 0);

  beats_taken(victim, beats);
  foreach (beats[b]) if (b > revealing) discarded.push_back(beats[b]);
  injection_edges(env, k, entered);
  check_among(env, discarded, entered, "framing error");
  follow_up(env, account, client, order ? client + 1 : 0);
endtask

// A mass quote open at the kill's edge k + 8 is aborted there. The bystander's cancels enter
// right behind the abort, and a session kill 20 edges later injects one among the beats still
// being discarded.
task automatic abort_discard_case(ptr_env env, int unsigned account);
  bit reject = env.mode_of[account] == ModeReject;
  int unsigned client = 7000 + 100 * account;
  int before_account[];
  int before_session[];
  longint k;
  longint k_session;
  longint beats[$];
  longint discarded[$];
  longint entered[$];
  ptr_msg victim;

  $display("kill abort in %s mode", reject ? "reject-message" : "neutralize");
  open_order(env, account, client);
  victim = short_quote(env, 0, account, 16 * LaneCount - 1);
  victim.client = client;
  victim.gap_before = 2;
  victim.gap_inside = 4;
  env.engine.send(victim, 1);
  void'(expect_msg(victim, reject ? OutDropped : OutAborted, ReasonKill));
  count_injected(env, ScopeAccount, Bystander, before_account);
  count_injected(env, ScopeSession, 0, before_session);

  env.engine.wait_accepted(victim, 3);
  env.host.kill(ScopeAccount, 0, Bystander);
  k = env.model.kill_change_edge;
  wait_edge(env, k + 20);
  env.host.kill(ScopeSession, OtherSession);
  k_session = env.model.kill_change_edge;
  finish_checks(env);
  check_injected(env, before_account, ScopeAccount, 0, Bystander);
  check_injected(env, before_session, ScopeSession, OtherSession, 0);

  beats_taken(victim, beats);
  env.check(victim.first_edge < k && victim.last_edge > k_session + 8, $sformatf(
            "message at edges %0d to %0d, not open across the kills at %0d and %0d",
            victim.first_edge,
            victim.last_edge,
            k,
            k_session
            ));
  foreach (beats[b]) if (beats[b] > k + 8) discarded.push_back(beats[b]);
  injection_edges(env, k_session, entered);
  check_among(env, discarded, entered, "kill abort");
  follow_up(env, account, client, 0);
endtask

task automatic test_kill_during_framing_discard(ptr_env env);
  env.bring_up();
  start_review(env);
  env.audit_ring(DiscardRingBase, DiscardRingBytes);
  review_ingress_on = 1'b1;
  foreach (ModeAccounts[i]) begin
    framing_discard_case(env, ModeAccounts[i], 1'b0);
    framing_discard_case(env, ModeAccounts[i], 1'b1);
  end
  review_ingress_on = 1'b0;
  check_message_counters(env);
  env.check(env.audit.matched > 0 && env.audit.passed_over == 0, $sformatf(
            "%0d audit records matched, %0d dropped", env.audit.matched, env.audit.passed_over));
endtask

task automatic test_kill_during_abort_discard(ptr_env env);
  env.bring_up();
  start_review(env);
  env.audit_ring(DiscardRingBase, DiscardRingBytes);
  review_ingress_on = 1'b1;
  foreach (ModeAccounts[i]) abort_discard_case(env, ModeAccounts[i]);
  review_ingress_on = 1'b0;
  check_message_counters(env);
  env.check(env.audit.matched > 0 && env.audit.passed_over == 0, $sformatf(
            "%0d audit records matched, %0d dropped", env.audit.matched, env.audit.passed_over));
endtask

// One-beat drops behind a 256-entry drop

localparam int unsigned LongDropAccount = 2;
localparam int unsigned ShortDropAccountBase = 100;
localparam int ShortDropAccounts = 32;
localparam int ShortDrops = 150;

// The model's prediction of ingress ready, kept for every cycle while a test asks for it
bit predicted_on;
longint predicted_polled;
bit predicted_hold[longint];

task automatic prediction_monitor(ptr_env env);
  forever begin
    @(posedge env.ctrl.clk);
    #(2 * DriveDelay);
    while (predicted_polled < env.model.stepped_edge) begin
      predicted_polled++;
      if (predicted_on && env.model.hold_certain_at.exists(predicted_polled))
        predicted_hold[predicted_polled] = env.model.hold_certain_at[predicted_polled];
    end
  end
endtask

// Bound on the hold, from the specification's sections "Restore" and "Ingress ready". The long
// drop's last beat is taken at t, its select edge is d = t + 5, its fence ends at d + 80 and it
// holds at most 65 rows. The n-th one-beat drop's fence ends at d + n + 17 (one edge later behind
// the passing quote), so until about the 62nd the one-beat drop comes first in the walk, and its
// single row is read in the cycle after it joins. The long drop takes the second row of that
// cycle when its newest unread row lies in the other RAM. The one-beat drops' rows are
// consecutive, so after a cycle in which the long drop gets no row the two lie in different RAMs
// and stay so, and the long drop gets a row in every later cycle. Its rows are all read by the
// cycle that ends at d + 67, before its hold would start at d + 77. Meanwhile the list holds the
// long drop and one short one, with at most six mass-quote ends in the stages, far below 14, and
// no one-beat drop keeps its row near its fence. So no cycle may be held. This takes the write
// pool never to hold, which the test checks, since a pool hold stops the walk as well.
localparam int ShortDropHoldBound = 0;

task automatic one_beat_drops_case(ptr_env env, bit flip_parity);
  ptr_msg long_drop = env.engine.mass_quote(0, LongDropAccount);
  ptr_msg last_drop;
  ptr_expect item;
  longint d;
  longint held[$];
  int predicted = 0;
  int unpredicted = 0;
  int pool_holds = 0;

  // A passing quote between the long drop and the stream shifts the rows of the one-beat drops by
  // one, so that the first of them lies in the same RAM as the long drop's newest unread row
  $display("one-beat drops behind a 256-entry drop%s", flip_parity ?
           ", a passing quote between them" : "");
  for (int j = 0; j < 255; j++) long_drop.add_quote(j % 16, 990, 1010, 10, 10);
  long_drop.add_quote(15, 850, 1010, 10, 10);
  long_drop.gap_before = 4;
  long_drop.gap_inside = 0;
  env.engine.send(long_drop, 1);
  item = expect_msg(long_drop, OutDropped, ReasonEntry);
  expect_entry_drop(item, 256, 255, ReasonCollar);
  if (flip_parity) begin
    ptr_msg msg = env.engine.mass_quote(0, 0);
    msg.add_quote(3, 990, 1010, 1, 1);
    msg.gap_before = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
  end
  for (int n = 0; n < ShortDrops; n++) begin
    ptr_msg msg = env.engine.mass_quote(n % SessionCount,
                                        ShortDropAccountBase + n % ShortDropAccounts);
    msg.add_quote((3 * n) % 16, 990, 1010, 1, 1);
    msg.add_quote((3 * n + 1) % 16, 990, 1010, 1, 1);
    msg.add_quote((3 * n + 2) % 16, 850, 1010, 1, 1);
    msg.gap_before = 0;
    env.engine.send(msg, 1);
    item = expect_msg(msg, OutDropped, ReasonEntry);
    expect_entry_drop(item, 3, 2, ReasonCollar);
    last_drop = msg;
  end

  predicted_hold.delete();
  predicted_polled = env.model.stepped_edge;
  predicted_on = 1'b1;
  env.engine.wait_accepted(last_drop, 1);
  env.cycles(40);
  predicted_on = 1'b0;
  settle(env);
  finish_checks(env);

  // Held cycles as measured, each with the edge that starts it, and as the model predicted
  d = long_drop.last_edge + 5;
  foreach (env.stall_edges[i]) begin
    if (env.stall_edges[i] > long_drop.first_edge && env.stall_edges[i] <= last_drop.first_edge)
      held.push_back(env.stall_edges[i] - 1);
  end
  for (longint c = long_drop.first_edge; c < last_drop.first_edge; c++) begin
    if (!predicted_hold.exists(c)) unpredicted++;
    else if (predicted_hold[c]) predicted++;
    if (env.model.pool_held_at.exists(c)) pool_holds++;
  end
  $display("ingress held in %0d cycles (the model predicts %0d), from d + %0d to d + %0d",
           held.size(), predicted, (held.size() > 0) ? held[0] - d : 0,
           (held.size() > 0) ? held[$] - d : 0);
  env.check(unpredicted == 0, $sformatf("the model gave no prediction for %0d cycles", unpredicted));
  env.check(env.model.pool_inexact_until < long_drop.first_edge && pool_holds == 0, $sformatf(
            "the write pool held %0d cycles, which the bound does not cover", pool_holds));
  env.check(held.size() == predicted, $sformatf(
            "%0d cycles held, the model predicts %0d", held.size(), predicted));
  env.check(held.size() <= ShortDropHoldBound, $sformatf(
            "%0d cycles held, at most %0d by the specification", held.size(), ShortDropHoldBound));
endtask

// Design-review row RS-2
task automatic test_one_beat_drops_behind_long(ptr_env env);
  need_build(1'b1);
  env.bring_up();
  for (int a = 0; a < ShortDropAccounts; a++) begin
    env.cfg_acct(ShortDropAccountBase + a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  end
  env.cycles(16);
  fork
    prediction_monitor(env);
  join_none
  one_beat_drops_case(env, 1'b0);
  one_beat_drops_case(env, 1'b1);
  check_message_counters(env);
endtask

// The watchdog's unkill edge

typedef enum int {
  RestartHeartbeat,
  RestartPeriod,
  RestartNone
} watchdog_restart_e;

// The watchdog kills at k with nothing in flight. The host then restarts the count by a heartbeat
// or a new period, or does not, and clears the all-scope kill at u, with mass cancels of the
// bystander starting at u + 3 and u + 4. Without a restart the watchdog sets the kill again at u,
// so both are killed and a new mass cancel goes out for every session.
task automatic watchdog_unkill_case(ptr_env env, longint delay, watchdog_restart_e restart);
  int injected[];
  int waited = 0;
  longint k;
  longint u;
  longint start;
  ptr_msg early = env.engine.mass_cancel(0, Bystander);
  ptr_msg late = env.engine.mass_cancel(0, Bystander);

  $display("watchdog kill, then %s and an all-scope unkill", restart.name());
  count_injected(env, ScopeAll, 0, injected);
  env.host.write(RegWatchdogPeriod, WatchdogCycles);
  while (!env.model.kill_now.all_watchdog && waited < 2 * WatchdogCycles) begin
    env.cycles(1);
    waited++;
  end
  env.check(env.model.kill_now.all_watchdog, "the watchdog did not expire");
  k = env.model.kill_change_edge;
  finish_checks(env);
  check_injected(env, injected, ScopeAll, 0, 0);
  check_inject_bound(env, k, k);
  read_kill_registers(env);

  if (restart == RestartHeartbeat) env.host.write(RegHeartbeat, 1);
  if (restart == RestartPeriod) env.host.write(RegWatchdogPeriod, WatchdogCycles + 1);
  count_injected(env, ScopeAll, 0, injected);
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  early.gap_before = int'(delay) + 2;
  early.gap_inside = 0;
  late.gap_before = 0;
  late.gap_inside = 0;
  env.engine.send(early, 1);
  env.engine.send(late, 1);
  fork
    env.host.unkill(ScopeAll);
  join_none
  void'(expect_msg(early, OutDropped, ReasonKill));
  if (restart == RestartNone) void'(expect_msg(late, OutDropped, ReasonKill));
  else void'(expect_msg(late, OutPass));
  finish_checks(env);
  u = env.model.kill_change_edge;
  env.check(u == start + delay && early.first_edge == u + 3 && late.first_edge == u + 4, $sformatf(
            "unkill at edge %0d, messages at u + %0d and u + %0d, wanted u + 3 and u + 4",
            u,
            early.first_edge - u,
            late.first_edge - u
            ));
  env.check(env.model.kill_now.all_watchdog == (restart == RestartNone), $sformatf(
            "watchdog kill %0s after the unkill", env.model.kill_now.all_watchdog ? "set" : "clear"
            ));
  if (restart == RestartNone) begin
    check_injected(env, injected, ScopeAll, 0, 0);
    check_inject_bound(env, u, u);
  end else begin
    foreach (injected[s])
      env.check(injected_count(env, s, 'hffff) == injected[s], $sformatf(
                "mass cancel of session %0d sent after an unkill that the watchdog kept", s));
  end
  read_kill_registers(env);

  // Off, cleared and quiet again
  env.host.write(RegWatchdogPeriod, 0);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  finish_checks(env);
  read_kill_registers(env);
endtask

task automatic test_watchdog_unkill_edges(ptr_env env);
  longint delay;
  env.bring_up();
  write_delay(env, delay);
  watchdog_unkill_case(env, delay, RestartHeartbeat);
  watchdog_unkill_case(env, delay, RestartPeriod);
  watchdog_unkill_case(env, delay, RestartNone);
endtask

// Limits at the sign bit and saturated positions

// Account commit answered without a retry, so a refusal is seen
task automatic commit_account(ptr_env env, int unsigned account, longint unsigned gross_limit,
                              int unsigned long_limit, int unsigned short_limit, bit mode,
                              bit [1:0] want_resp);
  bit [31:0] words[8];
  words[0] = gross_limit[31:0];
  words[1] = gross_limit[63:32];
  words[2] = long_limit;
  words[3] = short_limit;
  words[4] = {15'b0, 1'b1, 15'b0, mode};
  env.host.commit(KindAccount, account, words, 5, 1'b0);
  env.check(env.host.last_commit_resp == want_resp, $sformatf(
            "account commit with limits 0x%08h and 0x%08h answered %0d, expected %0d",
            long_limit,
            short_limit,
            env.host.last_commit_resp,
            want_resp
            ));
  if (want_resp == 2'b00) env.mode_of[account] = mode;
endtask

// One quote entry of quantity one past or at each limit, judged against the limits in force
task automatic quote_at_limits(ptr_env env, int unsigned account, int unsigned instrument,
                               int unsigned long_limit, int unsigned short_limit);
  quote_case_t cases[$];
  cases = '{
      quote_case(instrument, 990, 1010, long_limit + 1, 0, ReasonLong),
      quote_case(instrument, 990, 1010, long_limit, 0, 0),
      quote_case(instrument, 990, 1010, 0, short_limit + 1, ReasonShort),
      quote_case(instrument, 990, 1010, 0, short_limit, 0),
      quote_case(instrument, 990, 1010, 0, 0, 0)
  };
  void'(send_cases(env, 0, account, cases));
  finish_checks(env);
endtask

// Limits of 2^31 - 1 are taken, and 2^31 and 2^32 - 1 are refused whatever else the commit
// stages, with the old limits, gross limit and mode kept. A refusal counts also when the queue
// is full, which a message held open keeps it.
task automatic test_limits_sign_bit(ptr_env env);
  int unsigned account = 20;
  int refused = 0;
  int refusals;
  bit [31:0] words[8];
  bit [11:0] limit_counter[$];
  quote_case_t cases[$];
  ptr_msg open_msg;
  env.bring_up();
  env.host.cfg_instr(WideInstrumentUp, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  env.engine.set_gaps(0, 4);
  commit_account(env, account, 64'd1 << 40, 100, 200, ModeNeutralize, 2'b00);
  env.cycles(8);
  quote_at_limits(env, account, WideInstrumentUp, 100, 200);

  commit_account(env, account, 1000, 32'h8000_0000, 200, ModeReject, 2'b10);
  commit_account(env, account, 1000, 100, 32'hffff_ffff, ModeReject, 2'b10);
  commit_account(env, account, 1000, 32'hffff_ffff, 32'h8000_0000, ModeReject, 2'b10);
  refused += 3;
  env.cycles(8);
  quote_at_limits(env, account, WideInstrumentUp, 100, 200);

  // The widest limits taken, one below the sign bit
  commit_account(env, account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize, 2'b00);
  env.cycles(8);
  cases = '{quote_case(WideInstrumentUp, 990, 1010, 101, 201, 0)};
  void'(send_cases(env, 0, account, cases));
  finish_checks(env);

  // Queue full behind an open message: the wide limit counts, the plain commit does not
  open_msg = short_quote(env, 0, 0, 4 * LaneCount - 1);
  open_msg.gap_before = 2;
  open_msg.gap_inside = 400;
  env.engine.send(open_msg, 1);
  void'(expect_msg(open_msg, OutPass));
  env.engine.wait_accepted(open_msg, 1);
  env.host.instr_words(words, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b1);
  env.host.stage(40, words, 6);
  refusals = env.host.commit_refusals;
  repeat (8) env.host.commit_staged(KindInstrument, 1'b0);
  env.check(env.host.commit_refusals == refusals, "an instrument commit was refused");
  env.check(open_msg.beats_accepted == 1, "the message closed before the queue was full");
  commit_account(env, 3, 64'd1 << 40, 32'h8000_0000, 100, ModeReject, 2'b10);
  commit_account(env, 3, 64'd1 << 40, 100, 100, ModeReject, 2'b10);
  refused += 1;
  finish_checks(env);

  // Account 3 keeps its limits of 2^31 - 1, so a bid of 101 still fits
  cases = '{quote_case(WideInstrumentUp, 990, 1010, 101, 101, 0)};
  void'(send_cases(env, 0, 3, cases));
  finish_checks(env);
  limit_counter.push_back(RegLimitsRefused);
  check_model_counters(env, limit_counter);
  read_expect(env, RegLimitsRefused, refused, "LIMITS_REFUSED");
endtask

// Quote fills of a version that the slot does not hold move only its position, at most FillMax
// at a time
task automatic move_position(ptr_env env, int unsigned account, int unsigned instrument,
                             longint amount);
  int unsigned side = (amount > 0) ? 0 : 1;
  longint left = (amount > 0) ? amount : -amount;
  int waited = 0;
  while (left > 0) begin
    int unsigned quantity = (left > FillMax) ? FillMax : int'(left);
    env.exchange.push(quote_report(env, 2, account, instrument, side, quantity, 1000, NoVersion));
    left -= quantity;
  end
  while (!env.exchange.idle() && waited < 200_000) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  env.check(env.exchange.idle(), "fills still waiting for the report port");
  settle(env);
endtask

task automatic check_position(ptr_env env, int unsigned account, int unsigned instrument,
                              longint want, string what);
  peek_t seen;
  settle(env);
  env.host.peek(account, instrument, seen, 1'b1);
  env.check(seen.answered && seen.found && longint'(seen.position) == want, $sformatf(
            "%s: PEEK_POSITION %0d, expected %0d", what, seen.position, want));
endtask

// A fill of the slot's live version, or of its order, taken while nothing else is in flight
task automatic fill_live(ptr_env env, report_t report);
  longint taken;
  report_now(env, report, taken);
  settle(env);
endtask

// A fill of the live version at r, and a requote of the slot whose entry is taken at r + 6, so
// that the fill moves only the position
task automatic fill_in_flight(ptr_env env, report_t report, ptr_msg requote);
  int offset = (LaneCount > 1) ? 6 : 5;
  launch_at_offset(env, report, requote, offset);
  void'(expect_msg(requote, OutPass));
  check_offset(env, requote, offset);
  finish_checks(env);
endtask

// Fills that take a position to each bound of the signed 32-bit range and one past it: quote
// fills of the live version, single-order fills, and a fill that moves only the position under
// the in-flight rule. Each stops at the bound and counts once in FILLS_SATURATED. At the bounds
// the limits of 2^31 - 1 are checked one past and within.
task automatic test_position_saturation(ptr_env env);
  int unsigned account = 21;
  int unsigned buy_client = 2100;
  int unsigned sell_client = 2101;
  int unsigned up_version;
  int unsigned down_version;
  int saturated = 0;
  bit [11:0] fill_counter[$];
  quote_case_t cases[$];
  ptr_msg msg;
  env.watchdog = 1_000_000;
  env.bring_up();
  env.host.cfg_instr(WideInstrumentUp, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  env.host.cfg_instr(WideInstrumentDown, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  commit_account(env, account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize, 2'b00);
  env.cycles(8);
  env.engine.set_gaps(0, 4);

  // An order and a quote on each slot
  void'(send_expect(env, env.engine.new_order(0, account, buy_client, WideInstrumentUp, 1000, 1000,
                                              0), OutPass));
  void'(send_expect(env, env.engine.new_order(0, account, sell_client, WideInstrumentDown, 1000,
                                              1000, 1), OutPass));
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(WideInstrumentUp, 990, 1010, 500, 500);
  msg.add_quote(WideInstrumentDown, 990, 1010, 500, 500);
  void'(send_expect(env, msg, OutPass));
  up_version = version_of(msg, 0);
  down_version = version_of(msg, 1);
  finish_checks(env);

  // Up to the top bound by a quote fill, an order fill and an in-flight fill
  move_position(env, account, WideInstrumentUp, PositionMax - 300);
  check_position(env, account, WideInstrumentUp, PositionMax - 300, "near the top");
  fill_live(env, quote_report(env, 2, account, WideInstrumentUp, 0, 400, 990, up_version));
  saturated++;
  check_position(env, account, WideInstrumentUp, PositionMax, "quote fill past the top");
  move_position(env, account, WideInstrumentUp, -200);
  fill_live(env, order_report(env, 2, account, buy_client, WideInstrumentUp, 0, 1000, 1000));
  saturated++;
  check_position(env, account, WideInstrumentUp, PositionMax, "order fill past the top");
  move_position(env, account, WideInstrumentUp, -100);
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(WideInstrumentUp, 990, 1010, 0, 10);
  fill_in_flight(env, quote_report(env, 2, account, WideInstrumentUp, 0, 150, 990, up_version),
                 msg);
  saturated++;
  check_position(env, account, WideInstrumentUp, PositionMax, "in-flight fill past the top");

  // Down to the bottom bound the same way
  move_position(env, account, WideInstrumentDown, PositionMin + 300);
  check_position(env, account, WideInstrumentDown, PositionMin + 300, "near the bottom");
  fill_live(env, quote_report(env, 2, account, WideInstrumentDown, 1, 400, 1010, down_version));
  saturated++;
  check_position(env, account, WideInstrumentDown, PositionMin, "quote fill past the bottom");
  move_position(env, account, WideInstrumentDown, 200);
  fill_live(env, order_report(env, 2, account, sell_client, WideInstrumentDown, 1, 1000, 1000));
  saturated++;
  check_position(env, account, WideInstrumentDown, PositionMin, "order fill past the bottom");
  move_position(env, account, WideInstrumentDown, 100);
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(WideInstrumentDown, 990, 1010, 10, 0);
  fill_in_flight(env, quote_report(env, 2, account, WideInstrumentDown, 1, 150, 1010,
                                   down_version), msg);
  saturated++;
  check_position(env, account, WideInstrumentDown, PositionMin, "in-flight fill past the bottom");

  // At the top a bid of one breaks the long limit, at the bottom an ask of one the short limit
  cases = '{
      quote_case(WideInstrumentUp, 990, 1010, 1, 0, ReasonLong),
      quote_case(WideInstrumentUp, 990, 1010, 0, 1, 0),
      quote_case(WideInstrumentDown, 990, 1010, 0, 1, ReasonShort),
      quote_case(WideInstrumentDown, 990, 1010, 1, 0, 0)
  };
  void'(send_cases(env, 0, account, cases));
  finish_checks(env);
  fill_counter.push_back(RegFillsSaturated);
  check_model_counters(env, fill_counter);
  read_expect(env, RegFillsSaturated, saturated, "FILLS_SATURATED");
endtask

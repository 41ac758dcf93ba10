// Kill, throttle, audit and notice tests

localparam int unsigned OtherSession = 1 % SessionCount;
localparam int unsigned KillInjectSlack = 8 + SessionCount + 12 + 4;
localparam bit [11:0] KillQueryAddr = 12'h030;
localparam bit [11:0] KillQueryResultAddr = 12'h034;
localparam int WatchdogCycles = 300;

// Returns just after the given edge
task automatic wait_edge(ptr_env env, longint target);
  do begin
    @(posedge env.ctrl.clk);
    #1;
  end while (env.ctrl.edge_count < target);
endtask

// Queue a message so that its first beat is accepted at the given edge, the ingress being idle and
// ready. The caller checks first_edge once the beat is in.
task automatic send_at(ptr_env env, ptr_msg msg, longint target);
  env.engine.wait_idle();
  if (env.edge_now() >= target - 1) begin
    env.check(0, $sformatf("edge %0d already passed when the message was ready", target));
  end
  wait_edge(env, target - 1);
  msg.gap_before = 0;
  env.engine.send(msg, 1);
endtask

function automatic ptr_msg short_quote(ptr_env env, int unsigned session, int unsigned account,
                                       int entries = 2);
  ptr_msg msg = env.engine.mass_quote(session, account);
  add_valid_quotes(msg, entries);
  return msg;
endfunction

function automatic ptr_msg paused_quote(ptr_env env, int unsigned session, int unsigned account,
                                        int entries, int gap_inside);
  ptr_msg msg = short_quote(env, session, account, entries);
  msg.gap_before = 2;
  msg.gap_inside = gap_inside;
  env.engine.send(msg, 1);
  return msg;
endfunction

function automatic ptr_expect send_expect(ptr_env env, ptr_msg msg, outcome_e outcome,
                                          int reason = -1);
  env.engine.send(msg);
  return expect_msg(msg, outcome, reason);
endfunction

// Injected mass cancels seen on egress, by session, for one account field
function automatic int injected_count(ptr_env env, int unsigned session, int unsigned account);
  int count = 0;
  foreach (env.egress.kept[i]) begin
    word_t header = env.egress.kept[i].header();
    if (header[7:0] == TypeMassCancel && header[95] && header[15:8] == session &&
        header[79:64] == account && header[31:16] == 0 && header[63:32] == 0)
      count++;
  end
  return count;
endfunction

// Every injected mass cancel that left after edge k left by the specified bound
function automatic void check_inject_bound(ptr_env env, longint k, longint since);
  foreach (env.egress.kept[i]) begin
    word_t  header = env.egress.kept[i].header();
    longint edge_out = env.egress.kept[i].first_edge;
    if (header[95] && header[7:0] == TypeMassCancel && edge_out > since)
      env.check(edge_out <= k + KillInjectSlack, $sformatf(
                "mass cancel of session %0d left at edge %0d, bound %0d",
                header[15:8],
                edge_out,
                k + KillInjectSlack
                ));
  end
endfunction

function automatic void check_injected(ptr_env env, int counts_before[], int unsigned scope,
                                       int unsigned session, int unsigned account);
  foreach (counts_before[s]) begin
    int unsigned field = (scope == ScopeAccount) ? account : 32'hffff;
    int want = (scope == ScopeSession && s != session) ? 0 : 1;
    int seen = injected_count(env, s, field) - counts_before[s];
    env.check(seen == want, $sformatf(
              "%0d mass cancels injected for session %0d after a kill of scope %0d, expected %0d",
              seen,
              s,
              scope,
              want
              ));
  end
endfunction

task automatic count_injected(ptr_env env, int unsigned scope, int unsigned account,
                              ref int counts[]);
  counts = new[SessionCount];
  foreach (counts[s])
    counts[s] = injected_count(env, s, (scope == ScopeAccount) ? account : 'hffff);
endtask

// Kill issued while the trading engine pauses inside a message of the victim account
task automatic kill_mid_message_case(ptr_env env, bit reject, int unsigned scope);
  int unsigned victim = reject ? 2 : 0;
  int unsigned bystander = reject ? 3 : 1;
  int injected[];
  longint k;
  longint since;
  ptr_msg open_msg;
  ptr_msg msg;

  $display("kill in mid-message, %s mode, scope %0d", reject ? "reject-message" : "neutralize",
           scope);
  void'(send_expect(env, short_quote(env, 0, victim), OutPass));
  open_msg = paused_quote(env, 0, victim, 12 * LaneCount, 6);
  env.engine.wait_accepted(open_msg, 3);
  count_injected(env, scope, victim, injected);
  since = env.edge_now();
  env.host.kill(scope, 0, victim);
  k = env.model.kill_change_edge;
  void'(expect_msg(open_msg, reject ? OutDropped : OutAborted, ReasonKill));

  // Behind the aborted message, each scope's own victims
  void'(send_expect(env, short_quote(env, 0, victim), OutDropped, ReasonKill));
  msg = short_quote(env, 0, bystander);
  if (scope == ScopeAccount) env.engine.send(msg);
  else void'(send_expect(env, msg, OutDropped, ReasonKill));
  msg = short_quote(env, OtherSession, victim);
  if (scope == ScopeSession) env.engine.send(msg);
  else void'(send_expect(env, msg, OutDropped, ReasonKill));
  msg = short_quote(env, OtherSession, bystander);
  if (scope == ScopeAll) void'(send_expect(env, msg, OutDropped, ReasonKill));
  else env.engine.send(msg);
  finish_checks(env);
  env.check(open_msg.last_edge > k + 8, "the paused message ended before the abort edge");
  check_injected(env, injected, scope, 0, victim);
  check_inject_bound(env, k, since);

  env.host.unkill(scope, 0, victim);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, victim), OutPass));
  void'(send_expect(env, short_quote(env, OtherSession, bystander), OutPass));
  finish_checks(env);
endtask

task automatic test_kill_mid_message(ptr_env env);
  env.bring_up();
  for (int mode = 0; mode < 2; mode++) begin
    for (int unsigned scope = 0; scope < 3; scope++) kill_mid_message_case(env, mode[0], scope);
  end
endtask

// STATUS, KILL_STATE and KILL_QUERY_RESULT, checked by the model where it knows them
task automatic read_kill_registers(ptr_env env, int unsigned account = 0);
  bit [31:0] value;
  env.host.write(KillQueryAddr, account);
  env.cycles(6);
  env.host.read(RegStatus, value);
  env.host.read(RegKillState, value);
  env.host.read(KillQueryResultAddr, value);
endtask

// Pin edge at a random point inside the cycle after the given edge
task automatic drive_pin(ptr_env env, longint after_edge, bit level);
  wait_edge(env, after_edge);
  #($urandom_range(2900, 100));
  env.ctrl.kill = level;
endtask

task automatic test_kill_pin(ptr_env env);
  longint p;
  longint k;
  int injected[];
  ptr_msg early;
  ptr_msg late;
  ptr_msg msg;

  env.bring_up();
  for (int i = 0; i < 6; i++)
    void'(send_expect(env, short_quote(env, i % SessionCount, i % 4), OutPass));
  env.engine.wait_idle();
  count_injected(env, ScopeAll, 0, injected);

  // The second flop takes the pin at p + 2, so p + 6 is the first start in scope
  p = env.edge_now() + 4;
  drive_pin(env, p, 1'b1);
  k = p + 2;
  early = env.engine.mass_cancel(0, 0);
  late = env.engine.mass_cancel(0, 1);
  send_at(env, early, k + 3);
  late.gap_before = 0;
  env.engine.send(late, 1);
  void'(expect_msg(early, OutPass));
  void'(expect_msg(late, OutDropped, ReasonKill));
  void'(send_expect(env, short_quote(env, OtherSession, 3), OutDropped, ReasonKill));
  finish_checks(env);
  env.check(early.first_edge == k + 3, $sformatf(
            "message before the kill started at %0d, not %0d", early.first_edge, k + 3));
  if (late.first_edge != k + 4)
    $display(
        "message at the kill edge started at %0d, not %0d, so the edge itself was not tried",
        late.first_edge,
        k + 4
    );
  check_injected(env, injected, ScopeAll, 0, 0);
  check_inject_bound(env, k, k);

  // An all-scope unkill while the pin is high changes nothing
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 1), OutDropped, ReasonKill));
  finish_checks(env);
  read_kill_registers(env);

  // Pin low, then the host clears the all-scope kill
  drive_pin(env, env.edge_now() + 2, 1'b0);
  env.cycles(8);
  read_kill_registers(env);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  msg = short_quote(env, 0, 1);
  void'(send_expect(env, msg, OutPass));
  finish_checks(env);
  read_kill_registers(env);
endtask

task automatic test_watchdog_expiry(ptr_env env);
  bit [31:0] state;
  // Static, so the heartbeat process sees it cleared. Verilator gives a forked process its own
  // copy of an automatic variable.
  static bit beating;
  int injected[];
  longint k;

  env.bring_up();
  env.host.write(RegWatchdogPeriod, WatchdogCycles);
  env.engine.set_gaps(2, 6);

  // Heartbeats well inside the period keep it quiet, across a forward time step of 5 ms
  beating = 1;
  fork
    while (beating) begin
      env.host.write(RegHeartbeat, 1);
      env.cycles(WatchdogCycles / 3);
    end
  join_none
  for (int round = 0; round < 12; round++) begin
    if (round == 5) env.clock.step(5_000_000);
    repeat (3) void'(send_expect(env, short_quote(env, round % SessionCount, round % 4), OutPass));
    env.cycles(WatchdogCycles / 3);
  end
  finish_checks(env);
  env.host.read(RegKillState, state);
  env.check(state[2] == 0, "watchdog fired while heartbeats came in time");
  beating = 0;
  env.cycles(WatchdogCycles / 3 + 10);

  // No heartbeat, a backward and a forward step, then expiry
  count_injected(env, ScopeAll, 0, injected);
  env.clock.step(-2_000_000);
  env.cycles(WatchdogCycles / 2);
  env.clock.step(20_000_000);
  env.cycles(WatchdogCycles / 2 + 40);
  k = env.model.kill_change_edge;
  env.check(env.model.kill_now.all_watchdog, "the model did not expire the watchdog");
  void'(send_expect(env, short_quote(env, 0, 0), OutDropped, ReasonKill));
  void'(send_expect(env, short_quote(env, OtherSession, 2), OutDropped, ReasonKill));
  finish_checks(env);
  check_injected(env, injected, ScopeAll, 0, 0);
  check_inject_bound(env, k, k);
  env.host.read(RegKillState, state);
  env.host.read(RegStatus, state);

  // Off, then unkill
  env.host.write(RegWatchdogPeriod, 0);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  env.cycles(WatchdogCycles * 2);
  void'(send_expect(env, short_quote(env, 0, 1), OutPass));
  finish_checks(env);

  // A heartbeat at the expiry edge wins, and one an edge later is too late
  env.host.write(RegWatchdogPeriod, WatchdogCycles);
  for (int late = 0; late < 2; late++) begin
    longint start;
    ptr_msg msg = short_quote(env, 0, 2);
    env.host.write(RegHeartbeat, 1);
    start = env.model.watchdog_start;
    wait_edge(env, start + WatchdogCycles - 1 + late);
    env.host.write(RegHeartbeat, 1);
    env.cycles(8);
    if (env.model.watchdog_start == start + WatchdogCycles + late) begin
      void'(send_expect(env, msg, late ? OutDropped : OutPass, late ? ReasonKill : -1));
    end else begin
      $display("heartbeat taken at edge %0d, not %0d, so the model alone judges",
               env.model.watchdog_start, start + WatchdogCycles + late);
      env.engine.send(msg);
    end
    finish_checks(env);
  end
  env.host.write(RegWatchdogPeriod, 0);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  finish_checks(env);
endtask

task automatic test_unkill(ptr_env env);
  longint edge_before;
  ptr_msg early;
  ptr_msg late;
  env.bring_up();

  // A host kill taken at edge k: a start at k + 3 passes and one at k + 4 is killed
  wait_edge(env, env.edge_now() + 2);
  edge_before = env.edge_now();
  fork
    env.host.kill(ScopeAccount, 0, 2);
  join_none
  early = env.engine.mass_cancel(0, 2);
  late  = env.engine.mass_cancel(0, 2);
  send_at(env, early, edge_before + 4);
  late.gap_before = 0;
  env.engine.send(late, 1);
  env.engine.wait_accepted(late);
  if (env.model.kill_change_edge == edge_before + 1 && early.first_edge == edge_before + 4 &&
      late.first_edge == edge_before + 5) begin
    void'(expect_msg(early, OutPass));
    void'(expect_msg(late, OutDropped, ReasonKill));
  end else begin
    $display("kill taken at edge %0d, messages at %0d and %0d, so the model alone judges them",
             env.model.kill_change_edge, early.first_edge, late.first_edge);
  end
  finish_checks(env);
  env.host.unkill(ScopeAccount, 0, 2);
  env.cycles(8);

  // Session and account kills side by side
  env.host.kill(ScopeSession, 0);
  env.host.kill(ScopeAccount, 0, 1);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutDropped, ReasonKill));
  void'(send_expect(env, short_quote(env, OtherSession, 1), OutDropped, ReasonKill));
  void'(send_expect(env, short_quote(env, OtherSession, 0), OutPass));
  finish_checks(env);
  read_kill_registers(env, 1);

  env.host.unkill(ScopeSession, 0);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  void'(send_expect(env, short_quote(env, 0, 1), OutDropped, ReasonKill));
  finish_checks(env);
  read_kill_registers(env, 1);

  env.host.unkill(ScopeAccount, 0, 1);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 1), OutPass));
  finish_checks(env);
  read_kill_registers(env, 1);

  // All-scope kill and unkill
  env.host.kill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, OtherSession, 3), OutDropped, ReasonKill));
  finish_checks(env);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, OtherSession, 3), OutPass));
  finish_checks(env);

  // The pin wins over an all-scope unkill
  drive_pin(env, env.edge_now() + 1, 1'b1);
  env.cycles(8);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 2), OutDropped, ReasonKill));
  finish_checks(env);
  read_kill_registers(env);
  drive_pin(env, env.edge_now() + 1, 1'b0);
  env.cycles(8);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 2), OutPass));
  finish_checks(env);
  read_kill_registers(env);
endtask

task automatic test_kill_during_hold(ptr_env env);
  ptr_msg held;
  ptr_msg open_msg;
  env.bring_up();

  // A whole reject-mode message waits on a stalled egress and still leaves after the kill
  env.egress.ready_percent = 0;
  held = short_quote(env, 0, 2, 8 * LaneCount);
  void'(send_expect(env, held, OutPass));
  env.engine.wait_idle();
  env.cycles(4);
  env.host.kill(ScopeAll);
  env.cycles(20);
  env.egress.ready_percent = 100;
  void'(send_expect(env, short_quote(env, 0, 2), OutDropped, ReasonKill));
  finish_checks(env);
  env.host.unkill(ScopeAll);
  env.cycles(8);

  // A reject-mode message still open at the kill is never sent
  open_msg = paused_quote(env, OtherSession, 3, 10 * LaneCount, 5);
  env.engine.wait_accepted(open_msg, 2);
  env.host.kill(ScopeAccount, 0, 3);
  void'(expect_msg(open_msg, OutDropped, ReasonKill));
  void'(send_expect(env, short_quote(env, 0, 2), OutPass));
  finish_checks(env);
  env.host.unkill(ScopeAccount, 0, 3);
  env.cycles(40);
  void'(send_expect(env, short_quote(env, 0, 3), OutPass));
  finish_checks(env);
endtask

// A reject-mode message dropped for its last entry, killed while its writes are taken back
task automatic test_kill_during_restore(ptr_env env);
  quote_case_t cases[$];
  ptr_msg doomed;
  ptr_expect item;
  env.bring_up();
  env.cfg_acct(2, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(16);

  // Four entries of 20,000 each, then one outside its collar
  for (int j = 0; j < 4; j++) cases.push_back(quote_case(j, 990, 1010, 10, 10, 0));
  for (int j = 4; j < 4 * LaneCount + 8; j++)
    cases.push_back(quote_case(j % 16, 990, 1010, 0, 0, 0));
  cases.push_back(quote_case(5, 800, 1010, 10, 10, ReasonCollar));
  item   = send_cases(env, 0, 2, cases);
  doomed = item.msg;
  item.entry_reasons.delete();
  env.engine.wait_accepted(doomed, doomed.beat_count());
  env.host.kill(ScopeAll);
  env.cycles(6);
  void'(send_expect(env, short_quote(env, 0, 0), OutDropped, ReasonKill));
  finish_checks(env);
  env.host.unkill(ScopeAll);
  env.cycles(40);

  // The whole gross limit is free again
  cases.delete();
  for (int j = 0; j < 5; j++) cases.push_back(quote_case(j + 6, 990, 1010, 10, 10, 0));
  void'(send_cases(env, 0, 2, cases));
  cases.delete();
  cases.push_back(quote_case(12, 990, 1010, 0, 1, ReasonGross));
  void'(send_cases(env, 0, 2, cases));
  finish_checks(env);
endtask

task automatic test_kill_reports_busy(ptr_env env);
  int observed;
  env.bring_up();
  for (int i = 0; i < 12; i++) valid_message(env, i % 2, 8);
  env.drain();
  foreach (env.egress.kept[i]) env.exchange.observe(env.egress.kept[i]);
  env.exchange.delay_max = 2;
  env.exchange.random_activity(60);
  env.cycles(20);
  env.host.kill(ScopeAll);
  env.cycles(6);
  for (int i = 0; i < 6; i++)
    void'(send_expect(env, short_quote(env, 0, i % 4), OutDropped, ReasonKill));
  env.cycles(30);
  env.host.unkill(ScopeAll);
  env.cycles(8);
  for (int i = 0; i < 20; i++) valid_message(env, i % 2, 8);
  env.drain();
  while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
  env.exchange.random_activity(20);
  env.cycles(400);
  finish_checks(env);
  env.check(env.exchange.idle(), "execution reports still waiting for the report port");
endtask

// Throttle: account buckets of 1,000 messages and 256 entries a millisecond. 5,000 cycles are
// exactly 15,625 ns of the time source, the time in which 256 entries a millisecond refill 4.
task automatic test_throttle_window_boundary(ptr_env env);
  localparam longint Window = 5000;
  ptr_msg full [2];
  ptr_msg probe[2];
  env.bring_up();
  env.host.cfg_throttle(1, 0, 1000, 256);
  env.host.cfg_throttle(1, 1, 1000, 256);
  env.cycles(16);

  for (int a = 0; a < 2; a++) begin
    full[a] = short_quote(env, 0, a, 256);
    void'(send_expect(env, full[a], OutPass));
    env.engine.wait_accepted(full[a]);
    probe[a] = short_quote(env, 0, a, 4);
    send_at(env, probe[a], full[a].first_edge + Window - a);
    void'(expect_msg(probe[a], (a == 0) ? OutPass : OutDropped, (a == 0) ? -1 : ReasonThrottle));
    env.engine.wait_accepted(probe[a]);
    env.check(probe[a].first_edge == full[a].first_edge + Window - a, $sformatf(
              "probe started at %0d, not %0d", probe[a].first_edge, full[a].first_edge + Window - a
              ));
    begin
      longint elapsed = longint'(env.clock.at_edge[probe[a].first_edge] -
                                 env.clock.at_edge[full[a].first_edge]);
      env.check((a == 0) ? elapsed == 15625 : (elapsed == 15621 || elapsed == 15622), $sformatf(
                "probe %0d came %0d ns after the full message", a, elapsed));
    end
  end

  // The refused probe took nothing, so three entries pass straight after
  void'(send_expect(env, short_quote(env, 0, 1, 3), OutPass));
  void'(send_expect(env, short_quote(env, 0, 1, 4), OutDropped, ReasonThrottle));
  finish_checks(env);
endtask

task automatic test_throttle_session_and_account(ptr_env env);
  env.bring_up();
  env.host.cfg_throttle(0, 0, 3, 100);
  env.host.cfg_throttle(1, 0, 1000, 100);
  env.host.cfg_throttle(1, 1, 2, 1000);
  env.cycles(16);

  // Session 0 and account 0 both give their last entry token to one message
  void'(send_expect(env, short_quote(env, 0, 0, 100), OutPass));
  void'(send_expect(env, short_quote(env, OtherSession, 0, 1), OutDropped, ReasonThrottle));
  void'(send_expect(env, short_quote(env, 0, 1, 1), OutDropped, ReasonThrottle));

  // Account 1 took nothing from the refused message, and its message bucket holds two
  void'(send_expect(env, short_quote(env, OtherSession, 1, 10), OutPass));
  void'(send_expect(env, short_quote(env, OtherSession, 1, 10), OutPass));
  void'(send_expect(env, short_quote(env, OtherSession, 1, 1), OutDropped, ReasonThrottle));

  // Session 0 still has message tokens, but no entry token for account 2
  void'(send_expect(env, short_quote(env, 0, 2, 1), OutDropped, ReasonThrottle));
  finish_checks(env);

  // A bucket turned off always passes
  env.host.cfg_throttle(0, 0, 3, 100, 0);
  env.host.cfg_throttle(1, 0, 1000, 100, 0);
  env.cycles(16);
  void'(send_expect(env, short_quote(env, 0, 0, 200 / LaneCount), OutPass));
  finish_checks(env);
endtask

task automatic test_throttle_256_entries(ptr_env env);
  env.bring_up();
  env.host.cfg_throttle(1, 0, 10, 256);
  env.host.cfg_throttle(1, 1, 10, 255);
  env.host.cfg_throttle(1, 2, 10, 256);
  env.cycles(16);
  void'(send_expect(env, short_quote(env, 0, 0, 256), OutPass));
  void'(send_expect(env, short_quote(env, 0, 1, 256), OutDropped, ReasonThrottle));
  void'(send_expect(env, short_quote(env, 0, 1, 255), OutPass));
  void'(send_expect(env, short_quote(env, 0, 2, 256), OutPass));
  void'(send_expect(env, short_quote(env, 0, 0, 1), OutDropped, ReasonThrottle));
  finish_checks(env);
endtask

task automatic test_throttle_time_step(ptr_env env);
  env.bring_up();
  env.host.cfg_throttle(1, 0, 1000, 256);
  env.host.cfg_throttle(0, OtherSession, 1000, 256);
  env.cycles(16);
  void'(send_expect(env, short_quote(env, 0, 0, 256), OutPass));
  finish_checks(env);

  // Backwards 1 ms refills nothing, even after 2,000 cycles
  env.clock.step(-1_000_000);
  env.cycles(2000);
  void'(send_expect(env, short_quote(env, 0, 0, 1), OutDropped, ReasonThrottle));
  finish_checks(env);

  // Forwards 10 ms fills the bucket only to 256
  env.clock.step(10_000_000);
  env.cycles(4);
  void'(send_expect(env, short_quote(env, 0, 0, 256), OutPass));
  void'(send_expect(env, short_quote(env, 0, 0, 1), OutDropped, ReasonThrottle));
  finish_checks(env);

  // Small steps both ways while the session bucket is in use
  for (int i = 0; i < 40; i++) begin
    env.engine.send(short_quote(env, OtherSession, i % 4, $urandom_range(60, 1)));
    env.cycles($urandom_range(200, 20));
    env.clock.step(longint'($urandom_range(40_000)) - 20_000);
  end
  finish_checks(env);
endtask

task automatic test_throttle_full_load(ptr_env env);
  bit traffic_done;
  env.bring_up();
  env.host.cfg_throttle(1, 0, 60, 1000);
  env.host.cfg_throttle(1, 1, 1000, 400);
  env.host.cfg_throttle(1, 2, 40, 2000);
  env.host.cfg_throttle(0, 0, 200, 3000);
  env.cycles(16);
  env.engine.set_full_load();
  for (int i = 0; i < 500; i++) random_message(env, $urandom_range(3), 3, 24);
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      env.cycles($urandom_range(150, 50));
      env.egress.ready_percent = $urandom_range(100, 20);
      if ($urandom_range(3) == 0) env.clock.step($urandom_range(300_000));
    end
  join
  env.egress.ready_percent = 100;
  env.drain();
endtask

// Audit: one ring per test
localparam longint unsigned AuditBase = 64'h0000_0012_0010_0000;

// Full load of messages of two beats or more, then one-beat messages at full rate
task automatic test_audit_sustained(ptr_env env);
  bit traffic_done;
  env.bring_up();
  env.dma.early_data = 1;
  env.audit_ring(AuditBase, 64 * 1024);
  env.engine.set_full_load();
  for (int i = 0; i < 500; i++) begin
    ptr_msg msg;
    if (LaneCount == 1 && $urandom_range(1))
      msg = env.engine.new_order(i % SessionCount, i % 4, fresh_client(), i % 16, 1000, 5, i % 2);
    else msg = short_quote(env, i % SessionCount, i % 4, $urandom_range(60, LaneCount));
    env.engine.send(msg);
  end
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      env.cycles(300);
      env.audit.take();
    end
  join
  env.drain();
  env.check(env.audit.passed_over == 0, $sformatf(
            "%0d records dropped with the master always ready", env.audit.passed_over));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));

  // One-beat messages outrun the master, and every drop is counted
  for (int i = 0; i < 300; i++) env.engine.send(env.engine.mass_cancel(i % SessionCount, i % 4));
  env.drain();
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
endtask

task automatic test_audit_backpressure(ptr_env env);
  bit traffic_done;
  env.bring_up();
  env.audit_ring(AuditBase, 64 * 1024);
  env.dma.ready_percent = 0;
  env.engine.set_full_load();
  for (int i = 0; i < 600; i++) begin
    if (i < 200) random_message(env, $urandom_range(3), 3, 12);
    else valid_message(env, $urandom_range(3), 12);
  end
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    begin
      env.cycles(1500);
      while (!traffic_done) begin
        env.cycles($urandom_range(100, 20));
        env.dma.ready_percent = $urandom_range(90, 10);
      end
    end
  join
  env.dma.ready_percent = 100;
  env.drain();
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.check(env.l_wrong == 0 && env.m_wrong == 0, "latency moved under audit backpressure");
endtask

// A 256-byte ring emptied by the host at random while the gate writes
task automatic test_audit_ring_wrap(ptr_env env);
  bit traffic_done;
  env.bring_up();
  env.audit_ring(AuditBase + 64'h300, 256);
  env.dma.ready_percent = 70;
  env.engine.set_gaps(3, 12);
  for (int i = 0; i < 300; i++) begin
    int entries = ($urandom_range(3) == 0) ? 200 : $urandom_range(60, 1);
    env.engine.send(short_quote(env, i % SessionCount, i % 4, entries));
  end
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      env.cycles(($urandom_range(3) == 0) ? $urandom_range(400, 150) : $urandom_range(60, 5));
      env.audit.take();
    end
  join
  env.drain();
  env.check(env.audit.matched > 100, $sformatf("only %0d records taken", env.audit.matched));
endtask

task automatic test_audit_time_step(ptr_env env);
  env.bring_up();
  env.audit_ring(AuditBase, 16 * 1024);
  env.engine.set_gaps(1, 4);
  for (int i = 0; i < 200; i++) begin
    valid_message(env, i % 4, 12);
    if (i % 10 == 9) begin
      env.cycles($urandom_range(30, 1));
      env.clock.step((i % 20 == 9) ? -longint'($urandom_range(5_000_000)) : longint'($urandom_range(
                     5_000_000)));
    end
  end
  env.drain();
  env.check(env.audit.matched > 150, $sformatf("only %0d records taken", env.audit.matched));
endtask

task automatic test_audit_reset_outstanding(ptr_env env);
  bit [31:0] value;
  bit [ 1:0] resp;
  bit [31:0] head;
  env.bring_up();
  env.audit_ring(AuditBase, 4096);
  env.engine.set_gaps(1, 3);
  for (int i = 0; i < 40; i++) valid_message(env, i % 4, 12);
  env.cycles(60);
  env.dma.ready_percent = 0;
  env.cycles(20);
  env.dma.ready_percent = 100;
  env.dma.w_hold = 1;
  env.cycles(10);
  env.check(env.dma.bursts.size() > 0, "no burst outstanding at the reset");
  env.reset(3);
  expectations.delete();
  env.dma.w_hold = 0;
  fork
    env.host.reg_read(RegAuditHead, head, resp);
    env.host.reg_write(RegAuditTail, 32'h40, resp);
  join
  env.check(head == 0, $sformatf("AUDIT_HEAD 0x%0h after reset", head));
  env.host.read(RegAuditDrops, value);
  env.check(value == 0, $sformatf("AUDIT_DROPS %0d after reset", value));
  env.host.read(RegAuditControl, value);
  env.wait_init();
  env.cycles(20);
  env.check(env.dma.burst_count == 0, "audit burst after reset with audit off");

  // A fresh ring works
  env.host.enable_sessions((1 << SessionCount) - 1);
  env.default_tick_classes();
  for (int i = 0; i < 16; i++) begin
    env.host.cfg_instr(i, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  end
  for (int a = 0; a < 4; a++) begin
    env.cfg_acct(a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff,
                 (a >= 2) ? ModeReject : ModeNeutralize);
  end
  env.audit_ring(AuditBase, 4096);
  for (int i = 0; i < 40; i++) valid_message(env, i % 4, 12);
  env.drain();
  env.check(env.audit.matched == 40, $sformatf(
            "%0d records after reset, expected 40", env.audit.matched));
endtask

// Every message rejected, at full load, with the compact notice layout
task automatic test_notices_keep_pace(ptr_env env);
  env.bring_up();
  env.engine.set_full_load();
  for (int i = 0; i < 600; i++) begin
    ptr_msg msg;
    int unsigned account = i % 4;
    case (i % 6)
      0: msg = env.engine.mass_cancel(SessionCount, account);
      1: msg = env.engine.cancel(i % SessionCount, account, 9_000_000 + i);
      2: msg = env.engine.mass_cancel(i % SessionCount, 60);
      3: msg = env.engine.new_order(i % SessionCount, account, fresh_client(), i % 16, 700, 5, 0);
      default: begin
        msg = env.engine.mass_quote(i % SessionCount, account);
        repeat ($urandom_range((i % 6 == 4) ? 3 : 40, 1)) msg.add_quote(i % 16, 800, 1010, 5, 5);
      end
    endcase
    env.engine.send(msg);
  end
  env.drain();
  env.check(env.notices.kept.size() == 600, $sformatf(
            "%0d notices for 600 rejected messages", env.notices.kept.size()));
  env.check(env.egress.kept.size() == 100, $sformatf(
            "%0d messages on egress, expected the 100 neutralized mass quotes of accounts 0 and 1",
            env.egress.kept.size()
            ));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
endtask

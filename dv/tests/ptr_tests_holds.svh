// Updates on consecutive edges, kills of every scope, and the holds of ingress ready

// Staged words of one update
typedef struct {
  int unsigned kind;
  int unsigned index;
  bit [31:0] words[8];
  int used;
} update_case_t;

function automatic update_case_t instrument_update(ptr_env env, int unsigned instrument,
                                                   bit restricted);
  update_case_t update;
  update.kind  = KindInstrument;
  update.index = instrument;
  update.used  = 6;
  env.host.instr_words(update.words, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, restricted, 1'b1);
  return update;
endfunction

function automatic update_case_t account_update(int unsigned account, longint unsigned gross_limit,
                                                bit configured);
  update_case_t update;
  update.kind = KindAccount;
  update.index = account;
  update.used = 5;
  update.words = '{default: 0};
  update.words[0] = gross_limit[31:0];
  update.words[1] = gross_limit[63:32];
  update.words[2] = 32'h7fff_ffff;
  update.words[3] = 32'h7fff_ffff;
  update.words[4] = {15'b0, configured, 16'b0};
  return update;
endfunction

function automatic update_case_t throttle_update(int unsigned account, int unsigned message_rate,
                                                 bit enabled);
  update_case_t update;
  update.kind = KindThrottle;
  update.index = {16'b0, 1'b1, account[14:0]};
  update.used = 3;
  update.words = '{default: 0};
  update.words[0] = message_rate;
  update.words[1] = 1000;
  update.words[2] = {31'b0, enabled};
  return update;
endfunction

// Account, instrument and throttle updates queued during a paused 256-entry message, then
// applied at the first beats of the messages behind it at full load, one per message. Each
// message shows the table it was judged with.
task automatic test_updates_consecutive_edges(ptr_env env);
  int unsigned account = 25;
  int unsigned instrument = 48;
  bit [31:0] applied;
  update_case_t updates[$];
  // Which probes need an entry to show their update, in the small build a probe without one
  // is a one-beat mass cancel
  bit needs_entry[9] = '{1, 0, 1, 1, 0, 0, 1, 1, 0};
  ptr_msg probes[9];
  ptr_msg long_msg;
  ptr_expect item;
  env.bring_up();
  env.host.cfg_instr(instrument, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  env.host.read(RegUpdatesApplied, applied);

  // The slot of the probes holds a quote of notional 2,000 once probe 3 has passed
  updates.push_back(instrument_update(env, instrument, 1'b1));
  updates.push_back(account_update(account, 64'd1 << 40, 1'b0));
  updates.push_back(account_update(account, 64'd1 << 40, 1'b1));
  updates.push_back(instrument_update(env, instrument, 1'b0));
  updates.push_back(throttle_update(account, 0, 1'b1));
  updates.push_back(throttle_update(account, 0, 1'b0));
  updates.push_back(account_update(account, 0, 1'b1));
  updates.push_back(account_update(account, 64'd1 << 40, 1'b1));

  long_msg = env.engine.mass_quote(0, 0);
  add_valid_quotes(long_msg, 256);
  long_msg.gap_before = 0;
  long_msg.gap_inside = (LaneCount > 1) ? 6 : 1;
  env.engine.send(long_msg, 1);
  void'(expect_msg(long_msg, OutPass));
  foreach (probes[i]) begin
    if (LaneCount > 1 || needs_entry[i]) begin
      probes[i] = env.engine.mass_quote(i % SessionCount, account);
      repeat ((LaneCount > 1) ? 3 : 1) probes[i].add_quote(instrument, 990, 1010, 1, 1);
    end else begin
      probes[i] = env.engine.mass_cancel(i % SessionCount, account);
    end
    probes[i].gap_before = 0;
    probes[i].gap_inside = 0;
    env.engine.send(probes[i], 1);
  end

  env.engine.wait_accepted(long_msg, 2);
  foreach (updates[u])
    env.host.commit(updates[u].kind, updates[u].index, updates[u].words, updates[u].used, 1'b0);
  env.check(long_msg.beats_accepted < long_msg.beat_count(),
            "the commits did not all land while the long message was open");
  env.check(env.host.commit_refusals == 0, $sformatf("%0d commits refused", env.host.commit_refusals
            ));

  // Probe i is judged with updates 0 to i
  item = expect_msg(probes[0], OutNeutralized, ReasonNone);
  repeat (probes[0].entries.size()) item.entry_reasons.push_back(ReasonRestricted);
  void'(expect_msg(probes[1], OutDropped, ReasonAccount));
  item = expect_msg(
      probes[2],
      probes[2].entries.size() > 0 ? OutNeutralized : OutPass,
      probes[2].entries.size() > 0 ? ReasonNone : -1
  );
  repeat (probes[2].entries.size()) item.entry_reasons.push_back(ReasonRestricted);
  void'(expect_msg(probes[3], OutPass));
  void'(expect_msg(probes[4], OutDropped, ReasonThrottle));
  void'(expect_msg(probes[5], OutPass));
  item = expect_msg(
      probes[6],
      probes[6].entries.size() > 0 ? OutNeutralized : OutPass,
      probes[6].entries.size() > 0 ? ReasonNone : -1
  );
  repeat (probes[6].entries.size()) item.entry_reasons.push_back(ReasonGross);
  void'(expect_msg(probes[7], OutPass));
  void'(expect_msg(probes[8], OutPass));
  finish_checks(env);

  // Back to back behind the long message, so the updates applied on consecutive first beats
  env.check(
      probes[0].first_edge == long_msg.last_edge + 1, $sformatf(
      "first probe at edge %0d, long message ended at %0d", probes[0].first_edge, long_msg.last_edge
      ));
  for (int i = 1; i < 9; i++) begin
    env.check(probes[i].first_edge == probes[i-1].last_edge + 1, $sformatf(
              "probe %0d at edge %0d, probe %0d ended at %0d",
              i,
              probes[i].first_edge,
              i - 1,
              probes[i-1].last_edge
              ));
  end
  env.cycles(8);
  read_expect(env, RegUpdatesApplied, applied + 8, "UPDATES_APPLIED");
  env.check_exposure();
endtask

// Injected mass cancels of one session and account field that left after an edge
function automatic void injected_after(ptr_env env, int unsigned session, int unsigned account,
                                       longint since, ref longint edges[$]);
  edges.delete();
  foreach (env.egress.kept[i]) begin
    word_t header = env.egress.kept[i].header();
    if (env.egress.kept[i].first_edge > since && header[7:0] == TypeMassCancel && header[95] &&
        header[15:8] == session && header[79:64] == account)
      edges.push_back(env.egress.kept[i].first_edge);
  end
endfunction

// Worst-case mass cancel bounds after the kill edge, for session and all-scope kills and for
// account kills
localparam longint SessionCancelBound = 8 + 3 * SessionCount + 12 + 4;
localparam longint AccountCancelBound = 8 + (2 * AccountCount + 1) * SessionCount + 12 + 4;

// Every scope killed at once during full-load traffic, and refused kill writes
task automatic test_kill_all_scopes_full_load(ptr_env env);
  int unsigned killed_accounts[2] = '{1, 3};
  bit [31:0] refused_writes[$];
  bit [31:0] value;
  bit [31:0] state_before;
  bit [1:0] resp;
  int refused = 0;
  longint first_kill;
  longint all_kill;
  longint account_kills[2];
  longint session_kills[$];
  longint since;
  longint latest;
  bit traffic_done;
  env.bring_up();

  // Scope 3, a session at or above the session count and an account at or above the account
  // count, each as a kill and as an unkill
  refused_writes = '{
      {16'd0, 8'd0, 5'b0, 2'd3, 1'b1},
      {16'd0, 8'(SessionCount), 5'b0, 2'd1, 1'b1},
      {16'd0, 8'd255, 5'b0, 2'd1, 1'b1},
      {16'(AccountCount), 8'd0, 5'b0, 2'd2, 1'b1},
      {16'hffff, 8'd0, 5'b0, 2'd2, 1'b1},
      {16'd0, 8'd0, 5'b0, 2'd3, 1'b0},
      {16'd0, 8'(SessionCount), 5'b0, 2'd1, 1'b0},
      {16'(AccountCount), 8'd0, 5'b0, 2'd2, 1'b0}
  };
  read_expect(env, RegKillsRefused, 0, "KILLS_REFUSED after reset");
  env.host.read(RegKillState, state_before);
  foreach (refused_writes[i]) begin
    env.host.reg_write(RegKill, refused_writes[i], resp);
    refused++;
    env.check(resp == 2'b10, $sformatf(
              "KILL write 0x%08h answered %0d, expected SLVERR", refused_writes[i], resp));
  end
  env.cycles(8);
  read_expect(env, RegKillsRefused, refused, "KILLS_REFUSED");
  read_expect(env, RegKillState, state_before, "KILL_STATE after refused writes");
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  finish_checks(env);

  // Full load of short quotes of accounts 0 to 3 on every session
  env.engine.set_full_load();
  for (int i = 0; i < 400; i++)
    env.engine.send(short_quote(env, i % SessionCount, i % 4, $urandom_range(3 * LaneCount, 1)));
  env.cycles(100);
  since = env.edge_now();

  // Two account kills, a kill of every session and the all-scope kill, back to back, with a
  // refused write among them
  env.host.kill(ScopeAccount, 0, killed_accounts[0]);
  first_kill = env.model.kill_change_edge;
  account_kills[0] = first_kill;
  env.host.kill(ScopeAccount, 0, killed_accounts[1]);
  account_kills[1] = env.model.kill_change_edge;
  env.host.reg_write(RegKill, {16'(AccountCount + 5), 8'd0, 5'b0, 2'd2, 1'b1}, resp);
  refused++;
  env.check(resp == 2'b10, "kill of an account past the account count not refused under load");
  for (int s = 0; s < SessionCount; s++) begin
    env.host.kill(ScopeSession, s);
    session_kills.push_back(env.model.kill_change_edge);
  end
  env.host.kill(ScopeAll);
  all_kill = env.model.kill_change_edge;
  env.engine.wait_idle();
  env.drain();

  // One mass cancel per enabled session for each killed account, and at least one of the
  // session and all-scope kills for every session
  foreach (killed_accounts[a]) begin
    for (int s = 0; s < SessionCount; s++) begin
      longint edges[$];
      injected_after(env, s, killed_accounts[a], since, edges);
      env.check(edges.size() == 1, $sformatf(
                "%0d mass cancels of account %0d in session %0d, expected 1",
                edges.size(),
                killed_accounts[a],
                s
                ));
      if (a == 0 && edges.size() > 0)
        env.check(edges[0] <= first_kill + KillInjectSlack, $sformatf(
                  "account %0d mass cancel of session %0d left at edge %0d, bound %0d",
                  killed_accounts[a],
                  s,
                  edges[0],
                  first_kill + KillInjectSlack
                  ));
      foreach (edges[i])
      env.check(edges[i] <= account_kills[a] + AccountCancelBound, $sformatf(
                "account %0d mass cancel of session %0d left at edge %0d, worst-case bound %0d",
                killed_accounts[a],
                s,
                edges[i],
                account_kills[a] + AccountCancelBound
                ));
      foreach (edges[i]) begin
        if (edges[i] > latest) latest = edges[i];
        $display("mass cancel of account %0d in session %0d left %0d edges after its kill",
                 killed_accounts[a], s, edges[i] - account_kills[a]);
      end
    end
  end
  for (int s = 0; s < SessionCount; s++) begin
    longint edges[$];
    injected_after(env, s, 32'hffff, since, edges);
    env.check(edges.size() >= 1, $sformatf("no all-scope mass cancel in session %0d", s));

    // The session kill's cancel is the first one or went into it, and the all-scope kill's is
    // the last one or went into an earlier one
    if (edges.size() > 0)
      env.check(
          edges[0] <= session_kills[s] + SessionCancelBound &&
                    edges[$] <= all_kill + SessionCancelBound,
          $sformatf(
          "session %0d mass cancels left at edges %0d to %0d, worst-case bounds %0d and %0d",
          s,
          edges[0],
          edges[$],
          session_kills[s] + SessionCancelBound,
          all_kill + SessionCancelBound
          ));
    foreach (edges[i]) begin
      if (edges[i] > latest) latest = edges[i];
      $display(
          "mass cancel of session %0d left %0d edges after its session kill and %0d after the all-scope kill",
          s, edges[i] - session_kills[s], edges[i] - all_kill);
    end
  end
  $display(
      "kills of every scope from edge %0d: the last mass cancel left at edge %0d, %0d after the first kill and %0d after the all-scope kill",
      first_kill, latest, latest - first_kill, latest - all_kill);
  env.cycles(8);
  read_expect(env, RegKillsRefused, refused, "KILLS_REFUSED");

  // Every scope cleared again
  env.host.unkill(ScopeAll);
  for (int s = 0; s < SessionCount; s++) env.host.unkill(ScopeSession, s);
  foreach (killed_accounts[a]) env.host.unkill(ScopeAccount, 0, killed_accounts[a]);
  env.cycles(8);
  for (int i = 0; i < 8; i++)
    void'(send_expect(env, short_quote(env, i % SessionCount, i % 4), OutPass));
  finish_checks(env);
endtask

// Stall edges within a window
function automatic void stalls_between(ptr_env env, longint from_edge, longint to_edge,
                                       ref longint edges[$]);
  edges.delete();
  foreach (env.stall_edges[i])
  if (env.stall_edges[i] >= from_edge && env.stall_edges[i] <= to_edge)
    edges.push_back(env.stall_edges[i]);
endfunction

// Entries of a 256-entry message cycling over N slots of one bank, just under and just over the
// write pool threshold. With every lane reading the bank in every cycle nothing drains, so the
// count settles at 5 x LaneCount + N, which is above 9 x LaneCount + 8 only for N = 4 x
// LaneCount + 9.
task automatic test_hold_write_pool(ptr_env env);
  int unsigned account = 26;
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  // First stall after the first beat: the count passes the threshold after the edge of beat 12
  // (large) or 19 (small), and ready drops for the cycle after the next edge
  longint first_stall = (LaneCount > 1) ? 14 : 21;
  env.bring_up();
  cfg_bank_instruments(env, bank, 4 * LaneCount + 9);
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  for (int over = 0; over < 2; over++) begin
    int slots = 4 * LaneCount + 8 + over;
    longint stalls[$];
    ptr_msg msg = env.engine.mass_quote(0, account);
    settle(env);
    env.cycles(120);
    for (int j = 0; j < 256; j++) begin
      int unsigned instrument = bank_instrument(bank, j % slots);
      env.check(slot_bank(account, instrument) == bank, "entry outside the bank");
      msg.add_quote(instrument, 990, 1010, 1, 1);
    end
    msg.gap_before = 0;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
    env.engine.wait_accepted(msg, msg.beat_count());
    stalls_between(env, msg.first_edge, msg.last_edge, stalls);
    $display("%0d slots in bank %0d: %0d stall cycles, first at beat edge %0d", slots, bank,
             stalls.size(), (stalls.size() > 0) ? stalls[0] - msg.first_edge : -1);
    if (over == 0) begin
      env.check(stalls.size() == 0, $sformatf(
                "%0d slots, just under the threshold, stalled %0d cycles", slots, stalls.size()));
    end else begin
      env.check(
          stalls.size() >= 3 && stalls[0] == msg.first_edge + first_stall &&
                    stalls[1] == stalls[0] + 1 && stalls[2] == stalls[0] + 2 &&
                    (stalls.size() == 3 || stalls[3] > stalls[0] + 3),
          $sformatf(
          "%0d slots: stalls at %0d, %0d, %0d after the first beat, expected %0d to %0d",
          slots,
          (stalls.size() > 0) ? stalls[0] - msg.first_edge : -1,
          (stalls.size() > 1) ? stalls[1] - msg.first_edge : -1,
          (stalls.size() > 2) ? stalls[2] - msg.first_edge : -1,
          first_stall,
          first_stall + 2
          ));
    end
    settle(env);
  end
  finish_checks(env);
endtask

// Quotes of one bank, the next count of them taken in turn from the first slots of the bank
function automatic void add_bank_quotes(ptr_msg msg, int unsigned bank, int slots, int count,
                                        ref int next);
  for (int i = 0; i < count; i++) begin
    msg.add_quote(bank_instrument(bank, next % slots), 990, 1010, 1, 1);
    next++;
  end
endfunction

// Lanes 0 and 2 of beat p quote slot X of bank B and lane 1 slot Y. The beat writes X once, in
// lane 2, so Y opens the lower pool entry and is the one that drains into every copy in the
// cycle to p + 7. A write to X at p + 8 then merges, while lane 0 keeps Y from draining had X
// drained instead. Lane 3 reads bank C in every cycle, so its 23 slots stay live, and the
// count after p + 8 is 44, one below a hold, or 45 with the two entries the other way round.
task automatic test_hold_write_pool_shared_slot(ptr_env env);
  int unsigned account = 26;
  int slots = 4 * LaneCount + 7;
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  int unsigned other = (bank + 1 + $urandom_range(SlotBankCount - 2)) % SlotBankCount;
  int unsigned shared = bank_instrument(other, 0);
  int unsigned between = bank_instrument(other, 1);
  int threshold = 9 * LaneCount + 8;
  int next = 0;
  longint stalls[$];
  ptr_msg first;
  ptr_msg second;
  need_build(1'b1);
  env.bring_up();
  cfg_bank_instruments(env, bank, slots);
  cfg_bank_instruments(env, other, 2);
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);

  // Beats 0 to 7 fill bank C, and beat 8 is beat p
  first = env.engine.mass_quote(0, account);
  add_bank_quotes(first, bank, slots, 31, next);
  first.add_quote(shared, 990, 1010, 1, 1);
  first.add_quote(between, 990, 1010, 1, 1);
  first.add_quote(shared, 990, 1010, 1, 1);
  add_bank_quotes(first, bank, slots, 1, next);

  // Beat p + 2 writes X at p + 8, and lane 0 of beat p + 7 reads bank B
  second = env.engine.mass_quote(0, account);
  add_bank_quotes(second, bank, slots, 3, next);
  second.add_quote(shared, 990, 1010, 1, 1);
  add_bank_quotes(second, bank, slots, 19, next);
  second.add_quote(between, 990, 1010, 1, 1);
  add_bank_quotes(second, bank, slots, 15, next);

  first.gap_before  = 0;
  first.gap_inside  = 0;
  second.gap_before = 0;
  second.gap_inside = 0;
  env.engine.send(first, 1);
  env.engine.send(second, 1);
  void'(expect_msg(first, OutPass));
  void'(expect_msg(second, OutPass));
  env.engine.wait_accepted(second, second.beat_count());
  stalls_between(env, first.first_edge, second.last_edge, stalls);
  $display(
      "slots in banks %0d and %0d: beats at %0d to %0d, %0d stall cycles, pool count up to %0d",
      bank, other, first.first_edge, second.last_edge, stalls.size(), env.model.pool.count_max);
  env.check(second.first_edge == first.last_edge + 1, "the two messages are not back to back");
  env.check(env.model.pool.count_max == threshold, $sformatf(
            "the pool count reached %0d, expected exactly %0d", env.model.pool.count_max, threshold
            ));
  env.check(stalls.size() == 0, $sformatf(
            "%0d stall cycles at a pool count of at most %0d", stalls.size(), threshold));
  settle(env);
  finish_checks(env);
endtask

// Level of one copy of an open-order bank, stepped by the rule in Execution reports
function automatic int order_copy_step(int level, int writes, bit read);
  return level + writes - ((level > 0 && !read) ? 1 : 0);
endfunction

// One-beat cancels reading one open-order bank in every cycle, with fills of orders in that
// bank at the full report rate. Ready is compared at every edge with the bank's two copies,
// stepped here from the cancels and reports actually taken.
task automatic test_hold_order_bank(ptr_env env);
  int unsigned account = 27;
  int unsigned bank = $urandom_range(3);
  int orders = 12;
  int fills = 16;
  int unsigned clients[$];
  longint window_start;
  longint window_end;
  int reports_before;
  bit read_first[longint];
  bit read_second[longint];
  int writes[longint];
  int level_first[longint];
  int level_second[longint];
  int mismatches = 0;
  int holds = 0;
  ptr_msg cancels[$];
  env.bring_up();
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);

  // Buys of 100 whose ids all fall in the bank
  env.engine.set_gaps(0, 0);
  env.engine.min_gap = 4;
  for (int k = 0; k < orders; k++) begin
    int unsigned client = client_in_set(account, bank + 4 * (k + 1), 1);
    ptr_msg msg;
    env.check(order_bank(account, client) == bank, "order outside its bank");
    clients.push_back(client);
    msg = env.engine.new_order(k % SessionCount, account, client, k % 16, 1000, 100, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  settle(env);
  env.cycles(120);
  env.engine.min_gap = 0;
  env.engine.set_full_load();

  // Cancels of those orders back to back, then fills of 1 while they stream
  for (int m = 0; m < 200; m++) begin
    ptr_msg msg = env.engine.cancel(m % SessionCount, account, clients[m%orders]);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    cancels.push_back(msg);
  end
  env.ready_log.delete();
  env.ready_log_on = 1'b1;
  env.engine.wait_accepted(cancels[9]);
  reports_before = env.exchange.taken_edges.size();
  for (int i = 0; i < fills; i++)
    env.exchange.push(order_report(env, 2, account, clients[i%orders], (i % orders) % 16, 0, 1, 1000
                      ));
  env.engine.wait_idle();
  env.ready_log_on = 1'b0;
  window_start = cancels[9].first_edge;
  window_end = cancels[$].first_edge;
  env.check(env.exchange.taken_edges.size() == reports_before + fills,
            "the fills were not all taken while the cancels streamed");

  // Reads and writes of the bank by edge
  foreach (cancels[m]) read_first[cancels[m].first_edge+1] = 1'b1;
  for (int i = reports_before; i < env.exchange.taken_edges.size(); i++) begin
    longint r = env.exchange.taken_edges[i];
    read_second[r+1] = 1'b1;
    if (!writes.exists(r + 5)) writes[r+5] = 0;
    writes[r+5]++;
  end
  level_first[window_start]  = 0;
  level_second[window_start] = 0;
  for (longint e = window_start + 1; e <= window_end; e++) begin
    int written = writes.exists(e) ? writes[e] : 0;
    level_first[e]  = order_copy_step(level_first[e-1], written, read_first.exists(e));
    level_second[e] = order_copy_step(level_second[e-1], written, read_second.exists(e));
  end

  // Ready sampled at edge s belongs to the cycle that started at s - 1, held when a copy had 7
  // or more writes after edge s - 2
  for (longint s = window_start + 2; s <= window_end; s++) begin
    bit held = level_first[s-2] >= 7 || level_second[s-2] >= 7;
    if (!env.ready_log.exists(s)) continue;
    if (held) holds++;
    if (env.ready_log[s] == held) begin
      mismatches++;
      if (mismatches <= 8)
        $display(
            "order bank %0d: ready %0b at edge %0d, copy levels %0d and %0d after edge %0d",
            bank,
            env.ready_log[s],
            s,
            level_first[s-2],
            level_second[s-2],
            s - 2
        );
    end
  end
  $display("order bank %0d: %0d held cycles worked out, %0d edges differ", bank, holds, mismatches);
  env.check(holds > 0, "the fills never raised the bank's hold");
  env.check(mismatches == 0, $sformatf(
            "ingress ready differs from the open-order bank rule at %0d edges", mismatches));
  finish_checks(env);
  env.check_exposure();
endtask

// Instrument updates of one bank applied on consecutive first beats while lanes 1 to 3 read
// changing rows of that bank in every cycle, so the lanes never write the bank's store
task automatic test_hold_instrument_store(ptr_env env);
  int unsigned account = 28;
  int unsigned bank = $urandom_range(3);
  int unsigned rows[2];
  longint stalls[$];
  ptr_msg long_msg;
  ptr_msg probes[$];
  need_build(1'b1);
  env.bring_up();
  rows[0] = 4 * 30 + bank;
  rows[1] = 4 * 31 + bank;
  foreach (rows[i]) env.host.cfg_instr(rows[i], 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  for (int u = 0; u < 8; u++)
    env.host.cfg_instr(4 * (32 + u) + bank, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  settle(env);
  env.cycles(120);

  // A paused long message that the eight commits land in, then one-beat quotes at full load
  // whose three lanes alternate between the two rows
  long_msg = env.engine.mass_quote(0, account);
  for (int j = 0; j < 256; j++) long_msg.add_quote(rows[(j/4)%2], 990, 1010, 1, 1);
  long_msg.gap_before = 0;
  long_msg.gap_inside = 6;
  env.engine.send(long_msg, 1);
  void'(expect_msg(long_msg, OutPass));
  for (int i = 0; i < 24; i++) begin
    ptr_msg msg = env.engine.mass_quote(i % SessionCount, account);
    repeat (3) msg.add_quote(rows[i%2], 990, 1010, 1, 1);
    msg.gap_before = 0;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
    probes.push_back(msg);
  end
  env.engine.wait_accepted(long_msg, 2);
  for (int u = 0; u < 8; u++) begin
    bit [31:0] words[8];
    env.host.instr_words(words, 1000, 90 + u, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b1);
    env.host.commit(KindInstrument, 4 * (32 + u) + bank, words, 6, 1'b0);
  end
  env.check(long_msg.beats_accepted < long_msg.beat_count() && env.host.commit_refusals == 0,
            "the eight commits did not all land while the long message was open");

  env.engine.wait_idle();
  finish_checks(env);

  // Update u is applied at the first beat a0 + u and joins the store an edge later, so the
  // store holds 7 after edge a0 + 7 and 8 after a0 + 8. Stalls at a0 + 8 to a0 + 10, and the
  // lanes, idle then, write two updates out.
  stalls_between(env, probes[0].first_edge, probes[$].last_edge, stalls);
  $display("instrument store of bank %0d: stalls at %0d edges, first at %0d from the first probe",
           bank, stalls.size(), (stalls.size() > 0) ? stalls[0] - probes[0].first_edge : -1);
  env.check(
      stalls.size() == 3 && stalls[0] == probes[0].first_edge + 8 &&
                stalls[2] == probes[0].first_edge + 10,
      $sformatf(
      "instrument store hold at %0d stall edges from %0d, expected 3 from +8",
      stalls.size(),
      (stalls.size() > 0) ? stalls[0] - probes[0].first_edge : -1
      ));
  for (int i = 1; i < 8; i++)
    env.check(probes[i].first_edge == probes[i-1].first_edge + 1,
              "probes before the hold not back to back");
  env.check(probes[8].first_edge == probes[0].first_edge + 11, $sformatf(
            "probe 8 at %0d from the first probe, expected +11",
            probes[8].first_edge - probes[0].first_edge
            ));
  env.check_exposure();
endtask

// A kill's mass cancels waiting, once with one-beat messages streaming and once with a
// message open at the kill
task automatic test_hold_kill_cancels(ptr_env env);
  int unsigned stream_account = 1;
  int unsigned killed_account = 3;
  env.bring_up();
  env.engine.set_full_load();
  for (int open_case = 0; open_case < 2; open_case++) begin
    longint k;
    longint drop_from;
    ptr_msg long_msg;
    ptr_msg msg;
    env.ready_log.delete();
    env.ready_log_on = 1'b1;
    if (open_case == 1) begin
      // Beats 61 cycles apart, so none comes near the abort, whose marked beat is not specified
      long_msg = env.engine.mass_quote(0, stream_account);
      add_valid_quotes(long_msg, 3 * LaneCount);
      long_msg.gap_before = 0;
      long_msg.gap_inside = 60;
      env.engine.send(long_msg, 1);
      void'(expect_msg(long_msg, OutAborted, ReasonKill));
    end else begin
      for (int i = 0; i < 120; i++) begin
        msg = env.engine.mass_cancel(i % SessionCount, stream_account);
        env.engine.send(msg);
        void'(expect_msg(msg, OutPass));
      end
    end
    env.cycles(30);
    env.host.kill(ScopeAccount, 0, killed_account);
    k = env.model.kill_change_edge;
    env.cycles(40);
    env.ready_log_on = 1'b0;

    // With no message open the cancels hold ready for the cycles that start at k + 7 to
    // k + 7 + S. A message open at the kill is aborted at k + 8, its beat there is taken, and
    // the hold starts a cycle later.
    drop_from = k + 8 + open_case;
    for (longint s = k; s <= k + 30; s++) begin
      bit want = !(s >= drop_from && s <= drop_from + SessionCount);
      env.check(env.ready_log.exists(s) && env.ready_log[s] == want, $sformatf(
                "%s: ready %0b at edge k + %0d, expected %0b",
                open_case ? "message open" : "one-beat stream",
                env.ready_log.exists(
                    s
                ) ? env.ready_log[s] : 1'bx,
                s - k,
                want
                ));
    end
    if (open_case == 1)
      env.check(long_msg.first_edge < k && long_msg.last_edge > k + 8,
                "the long message was not open across the kill");
    env.engine.wait_idle();
    finish_checks(env);
    env.host.unkill(ScopeAccount, 0, killed_account);
    env.cycles(40);
  end
  settle(env);
endtask

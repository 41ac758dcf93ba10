// Take-back returns beside updates, and kills that meet a write of SESSION_ENABLE

localparam int unsigned ReturnInstrument = 300;
localparam longint unsigned ReturnLimit = 64'd1 << 40;
localparam int unsigned ReturnFirstAccount = 10;
localparam int unsigned ReturnBurstAccounts = 32;

function automatic void return_account_words(ref bit [31:0] words[8],
                                             input longint unsigned gross_limit, bit mode);
  words = '{default: 0};
  words[0] = gross_limit[31:0];
  words[1] = gross_limit[63:32];
  words[2] = 32'h7fff_ffff;
  words[3] = 32'h7fff_ffff;
  words[4] = {15'b0, 1'b1, 15'b0, mode};
endfunction

// Instruments 300 to 307: reference 1000, band 100, multiplier 3, any price
task automatic return_bring_up(ptr_env env);
  env.bring_up();
  for (int i = 0; i < 8; i++)
    env.host.cfg_instr(ReturnInstrument + i, 1000, 100, 3, 1000, 64'd1_000_000_000, 3, 1'b0);
  env.cycles(16);
endtask

// Reject-mode mass quote that is dropped with ENTRY. Its first entries each quote lots a side on
// consecutive instruments and pass, so with passing above 0 the message is taken back. The last
// entry always fails its collar.
function automatic ptr_msg return_doomed(ptr_env env, int unsigned account, int unsigned instrument,
                                         int passing, int unsigned lots, int gap);
  ptr_msg msg = env.engine.mass_quote(0, account);
  ptr_expect item;
  for (int j = 0; j < passing; j++) msg.add_quote(instrument + j, 1000, 1008, lots, lots);
  msg.add_quote(instrument + passing, 5000, 5008, 1, 1);
  msg.gap_before = gap;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
  item = expect_msg(msg, OutDropped, ReasonEntry);
  repeat (passing) item.entry_reasons.push_back(0);
  item.entry_reasons.push_back(ReasonCollar);
  return msg;
endfunction

// Headroom by peek against the value worked out from the specification and the model's
task automatic return_headroom(ptr_env env, int unsigned account, longint want, string what);
  peek_t seen;
  env.host.peek(account, ReturnInstrument, seen, 1'b0);
  env.check(seen.answered && seen.headroom == want, $sformatf(
            "%s: account %0d headroom %0d, expected %0d (short by %0d)",
            what,
            account,
            seen.headroom,
            want,
            want - seen.headroom
            ));
  env.check(env.model.headroom(account) == want, $sformatf(
            "%s: the model has account %0d headroom %0d, expected %0d",
            what,
            account,
            env.model.headroom(account),
            want
            ));
endtask

// Doomed mass quotes of accounts 2 and 1, the first ending at edge t and the second right
// behind it, and an update of account 5 whose COMMIT has its W handshake at t + offset. The
// second message has one passing entry of 3 lots a side, so it ends at t + 1 in the large build
// and at t + 3 in the small build.
task automatic return_marker_case(ptr_env env, int offset, longint unsigned account5_limit,
                                  int passing);
  bit [31:0] words[8];
  ptr_msg first;
  ptr_msg second;
  longint t;
  int lead = (passing + 2 + LaneCount - 1) / LaneCount - 1;
  int tail = (LaneCount > 1) ? 1 : 3;
  string what = $sformatf("%0d passing entries, commit at t %s %0d", passing,
                          (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);

  return_account_words(words, account5_limit, ModeNeutralize);
  env.host.stage(5, words, 5);
  env.engine.wait_idle();
  t = env.edge_now() + 16;

  // First beat at edge t - lead, 12 - lead edges after the one we send at
  wait_edge(env, t - 13);
  first = return_doomed(env, 2, ReturnInstrument, passing, 2, 12 - lead);
  second = return_doomed(env, 1, ReturnInstrument + 2, 1, 3, 0);
  wait_edge(env, t + offset - 1);
  env.host.commit_staged(KindAccount, 1'b0);
  env.check(env.host.last_commit_resp == 2'b00, {what, ": commit refused"});
  env.check(env.model.write_edge_of[int'(RegCommit)] == t + offset, $sformatf(
            "%s: W handshake at edge %0d, not %0d",
            what,
            env.model.write_edge_of[int'(RegCommit)],
            t + offset
            ));
  env.engine.wait_accepted(second, second.beat_count());
  env.check(first.last_edge == t && second.last_edge == t + tail, $sformatf(
            "%s: messages ended at edges %0d and %0d, not %0d and %0d",
            what,
            first.last_edge,
            second.last_edge,
            t,
            t + tail
            ));
  finish_checks(env);

  // Every quote of accounts 1 and 2 is empty again
  env.check_exposure();
  return_headroom(env, 2, ReturnLimit, what);
  return_headroom(env, 1, ReturnLimit, what);
  return_headroom(env, 5, longint'(account5_limit), what);
endtask

// The reported case, then the sweep with an update that keeps account 5 as it is and with one
// that moves its limit by 7,777 either way. With five passing entries the first message's last
// restore write in the small build comes one edge before the second's, as with one passing
// entry in the large build.
task automatic test_return_update_marker(ptr_env env);
  return_bring_up(env);
  env.cfg_acct(1, ReturnLimit, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cfg_acct(5, ReturnLimit, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);

  return_marker_case(env, 1, ReturnLimit, 1);
  for (int offset = -10; offset <= 8; offset++) return_marker_case(env, offset, ReturnLimit, 1);
  for (int offset = -10; offset <= 8; offset++)
    return_marker_case(env, offset, ReturnLimit + ((offset % 2 != 0) ? 7_777 : 0), 1);
  for (int offset = -10; offset <= 8; offset++)
    return_marker_case(env, offset, ReturnLimit + ((offset % 2 != 0) ? 7_777 : 0), 5);
endtask

// Eight updates queued during a long neutralize-mode message, then applied at the first beats
// of eight doomed messages of eight accounts right behind it. Update i moves the limit of the
// account whose message comes eighth from last.
task automatic return_burst_behind_long(ptr_env env, ref longint unsigned limits[ReturnBurstAccounts]);
  bit [31:0] words[8];
  ptr_msg long_msg;
  ptr_msg doomed[8];
  int refusals = env.host.commit_refusals;

  long_msg = env.engine.mass_quote(0, 0);
  add_valid_quotes(long_msg, 256);
  long_msg.gap_before = 0;
  long_msg.gap_inside = (LaneCount > 1) ? 6 : 1;
  env.engine.send(long_msg, 1);
  void'(expect_msg(long_msg, OutPass));
  foreach (doomed[i]) doomed[i] = return_doomed(env, ReturnFirstAccount + i, ReturnInstrument, 0, 0, 0);

  env.engine.wait_accepted(long_msg, 2);
  for (int i = 0; i < 8; i++) begin
    limits[7-i] = ReturnLimit + 1000 * (i + 1);
    return_account_words(words, limits[7-i], ModeReject);
    env.host.commit(KindAccount, ReturnFirstAccount + 7 - i, words, 5, 1'b0);
  end
  env.check(long_msg.beats_accepted < long_msg.beat_count(),
            "the commits did not all land while the long message was open");
  env.check(env.host.commit_refusals == refusals, "a commit was refused");
  finish_checks(env);

  env.check(doomed[0].first_edge == long_msg.last_edge + 1, $sformatf(
            "first doomed message at edge %0d, the long one ended at %0d",
            doomed[0].first_edge,
            long_msg.last_edge
            ));
  for (int i = 1; i < 8; i++)
    env.check(doomed[i].first_edge == doomed[i-1].last_edge + 1, $sformatf(
              "doomed message %0d at edge %0d, the one before ended at %0d",
              i,
              doomed[i].first_edge,
              doomed[i-1].last_edge
              ));

  env.check_exposure();
  for (int i = 0; i < 8; i++)
    return_headroom(env, ReturnFirstAccount + i, longint'(limits[i]),
                    "eight updates behind a long message");
endtask

// Doomed messages of distinct accounts back to back, every other one taken back, with a COMMIT
// every two cycles for as long as they come. The staged update raises one of those accounts by
// 4,096 when it is first applied and changes nothing after that.
task automatic return_burst_long(ptr_env env, ref longint unsigned limits[ReturnBurstAccounts]);
  bit [31:0] words[8];
  ptr_msg burst[ReturnBurstAccounts];
  int unsigned raised = ReturnFirstAccount + ReturnBurstAccounts / 2;
  int commits = env.host.commits;
  int refusals = env.host.commit_refusals;

  limits[raised - ReturnFirstAccount] += 4096;
  return_account_words(words, limits[raised - ReturnFirstAccount], ModeReject);
  env.host.stage(raised, words, 5);
  env.engine.wait_idle();
  foreach (burst[i])
    burst[i] = return_doomed(env, ReturnFirstAccount + i, ReturnInstrument, i % 2, 2, (i == 0) ? 8 : 0);
  while (burst[ReturnBurstAccounts-1].beats_accepted < burst[ReturnBurstAccounts-1].beat_count())
    env.host.commit_staged(KindAccount, 1'b0);
  $display("%0d commits queued and %0d refused beside %0d doomed messages from edge %0d to %0d",
           env.host.commits - commits, env.host.commit_refusals - refusals, ReturnBurstAccounts,
           burst[0].first_edge, burst[ReturnBurstAccounts-1].last_edge);
  finish_checks(env);
  for (int i = 1; i < ReturnBurstAccounts; i++)
    env.check(burst[i].first_edge == burst[i-1].last_edge + 1, $sformatf(
              "doomed message %0d at edge %0d, the one before ended at %0d",
              i,
              burst[i].first_edge,
              burst[i-1].last_edge
              ));

  env.check_exposure();
  for (int i = 0; i < ReturnBurstAccounts; i++)
    return_headroom(env, ReturnFirstAccount + i, longint'(limits[i]), "doomed burst beside commits");
endtask

task automatic test_return_update_burst(ptr_env env);
  longint unsigned limits[ReturnBurstAccounts];
  return_bring_up(env);
  for (int i = 0; i < ReturnBurstAccounts; i++)
    env.cfg_acct(ReturnFirstAccount + i, ReturnLimit, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(16);
  foreach (limits[i]) limits[i] = ReturnLimit;
  return_burst_behind_long(env, limits);
  return_burst_long(env, limits);
endtask

// Ingress ready sampled from edge from to edge from + 48 is low exactly for the cycles that
// start at edges low_first to low_last
function automatic void kill_ready_window(ptr_env env, longint from, longint low_first,
                                          longint low_last, string what);
  for (longint e = from; e <= from + 48; e++) begin
    bit want = !(e - 1 >= low_first && e - 1 <= low_last);
    if (!env.ready_log.exists(e)) continue;
    env.check(env.ready_log[e] == want, $sformatf(
              "%s: ingress ready %0b in the cycle from edge %0d, expected %0b",
              what,
              env.ready_log[e],
              e - 1,
              want
              ));
  end
endfunction

// Sessions back on and the kills of the case cleared
task automatic kill_enable_restore(ptr_env env, int unsigned scope, int unsigned session,
                                   int unsigned account);
  env.cycles(48);
  env.ready_log_on = 1'b0;
  env.ready_log.delete();
  env.host.enable_sessions((1 << SessionCount) - 1);
  env.host.unkill(scope, session, account);
  env.host.unkill(ScopeAccount, 0, 2);
  env.cycles(16);
endtask

task automatic kill_enable_write(ptr_env env, longint w, string what);
  wait_edge(env, w - 1);
  env.host.enable_sessions(0);
  env.check(env.model.write_edge_of[int'(RegSessionEnable)] == w, $sformatf(
            "%s: SESSION_ENABLE written at edge %0d, not %0d",
            what,
            env.model.write_edge_of[int'(RegSessionEnable)],
            w
            ));
endtask

// Account 2 killed alone at edge k and SESSION_ENABLE cleared at k + offset. Its cancels wait
// from k + 6 and their group starts at k + 8 over the sessions enabled before that edge, so from
// offset 8 every session gets one. Below that the account is dropped as soon as no session is
// enabled, and ready is low from the cycle at k + 7 up to the cycle at whose start it was dropped.
task automatic kill_enable_alone(ptr_env env, int offset);
  int injected_before[];
  longint k;
  string what = $sformatf("account kill, SESSION_ENABLE cleared at k + %0d", offset);

  $display("%s", what);
  count_injected(env, ScopeAccount, 2, injected_before);
  env.ready_log_on = 1'b1;
  env.host.kill(ScopeAccount, 0, 2);
  k = env.model.kill_change_edge;
  kill_enable_write(env, k + offset, what);
  env.cycles(40);
  env.check(injected_count(env, 0, 2) - injected_before[0] == ((offset >= 8) ? 1 : 0), $sformatf(
            "%s: %0d mass cancels of account 2 in session 0", what, injected_count(env, 0, 2) - injected_before[0]));
  for (int s = 1; s < SessionCount; s++)
    env.check(injected_count(env, s, 2) - injected_before[s] == ((offset >= 8) ? 1 : 0), $sformatf(
              "%s: %0d mass cancels of account 2 in session %0d",
              what,
              injected_count(env, s, 2) - injected_before[s],
              s
              ));
  if (offset <= 6) kill_ready_window(env, k, 0, -1, what);
  else if (offset <= 7) kill_ready_window(env, k, k + 7, k + offset, what);
  else kill_ready_window(env, k, k + 7, k + 7 + SessionCount, what);
  kill_enable_restore(env, ScopeAccount, 0, 2);
endtask

// Account 2 killed two edges after a kill whose groups go first, and SESSION_ENABLE cleared
// lead edges before the group of account 2 would start. The earlier groups are sent whole and
// ready is low from the cycle at k + 7 to the later of the cycle of their last cancel and the
// cycle at whose start account 2 was dropped. With lead 0 the group starts at the write's own
// edge over the sessions enabled before it, so account 2 is sent in every session.
typedef enum int {
  AheadAll,
  AheadSession,
  AheadAccount
} kill_ahead_e;

task automatic kill_enable_behind(ptr_env env, kill_ahead_e ahead, int lead);
  int before_all[];
  int before_one[];
  int before_two[];
  longint k;
  longint group_start;
  longint w;
  int ahead_cancels;
  int unsigned scope;
  string what;

  case (ahead)
    AheadAll: begin
      scope = ScopeAll;
      ahead_cancels = SessionCount;
      what = "behind an all-scope kill";
    end
    AheadSession: begin
      scope = ScopeSession;
      ahead_cancels = 1;
      what = "behind a session kill";
    end
    default: begin
      scope = ScopeAccount;
      ahead_cancels = SessionCount;
      what = "behind an account kill";
    end
  endcase
  what = $sformatf("%s, SESSION_ENABLE cleared %0d edges before the group", what, lead);
  $display("account kill %s", what);
  count_injected(env, ScopeAll, 0, before_all);
  count_injected(env, ScopeAccount, 1, before_one);
  count_injected(env, ScopeAccount, 2, before_two);
  env.ready_log_on = 1'b1;
  env.host.kill(scope, 0, 1);
  k = env.model.kill_change_edge;
  env.host.kill(ScopeAccount, 0, 2);
  env.check(env.model.kill_change_edge == k + 2, $sformatf(
            "%s: account 2 killed at edge %0d, not %0d", what, env.model.kill_change_edge, k + 2));
  group_start = k + 8 + ahead_cancels;
  w = group_start - lead;
  kill_enable_write(env, w, what);
  env.cycles(40);

  for (int s = 0; s < SessionCount; s++) begin
    int want_all = (ahead == AheadAll || (ahead == AheadSession && s == 0)) ? 1 : 0;
    int want_one = (ahead == AheadAccount) ? 1 : 0;
    env.check(injected_count(env, s, 'hffff) - before_all[s] == want_all, $sformatf(
              "%s: %0d session mass cancels in session %0d, expected %0d",
              what,
              injected_count(env, s, 'hffff) - before_all[s],
              s,
              want_all
              ));
    env.check(injected_count(env, s, 1) - before_one[s] == want_one, $sformatf(
              "%s: %0d mass cancels of account 1 in session %0d, expected %0d",
              what,
              injected_count(env, s, 1) - before_one[s],
              s,
              want_one
              ));
    env.check(injected_count(env, s, 2) - before_two[s] == ((lead == 0) ? 1 : 0), $sformatf(
              "%s: %0d mass cancels of account 2 in session %0d",
              what,
              injected_count(env, s, 2) - before_two[s],
              s
              ));
  end
  if (lead == 0) kill_ready_window(env, k, k + 7, group_start - 1 + SessionCount, what);
  else kill_ready_window(env, k, k + 7, (w > group_start - 1) ? w : group_start - 1, what);
  kill_enable_restore(env, scope, 0, 1);
endtask

// The earlier groups need their sessions enabled when they are formed: at k + 6 for the
// all-scope kill and at k + 8 for the account kill
task automatic test_kill_session_disable_edge(ptr_env env);
  env.bring_up();
  for (int offset = 5; offset <= 9; offset++) kill_enable_alone(env, offset);
  for (int lead = 0; lead <= 3; lead++) begin
    if (SessionCount + 1 >= lead) kill_enable_behind(env, AheadAll, lead);
    kill_enable_behind(env, AheadSession, lead);
    if (SessionCount - 1 >= lead) kill_enable_behind(env, AheadAccount, lead);
  end
  finish_checks(env);
endtask

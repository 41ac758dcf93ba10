// Top-level tests that reach logic the other tests leave alone

// Take-back credit beside an update credit. A reject-mode mass quote of account 2 is dropped on
// its last entry, and a gross-limit update of account 1 (same values, so a credit of 0) is
// committed at each offset from 0 to 20 cycles after the doomed message's next-to-last beat.
// Early in that sweep the update's credit meets the charge that the dropped message returns, which
// then waits behind it. Headroom of account 2 must come back whole every time.
task automatic test_return_beside_update(ptr_env env);
  quote_case_t cases[$];
  bit [31:0] words[8];
  ptr_expect item;

  env.bring_up();
  env.cfg_acct(2, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(16);

  // Account 1 as the bring-up left it
  words = '{default: 0};
  words[0] = 0;
  words[1] = 32'd1 << 8;
  words[2] = 32'h7fff_ffff;
  words[3] = 32'h7fff_ffff;
  words[4] = {15'b0, 1'b1, 15'b0, ModeNeutralize};

  for (int offset = 0; offset <= 20; offset++) begin
    env.host.stage(1, words, 5);

    // 20,000 charged on the first entry, then an entry outside its collar
    cases.delete();
    cases.push_back(quote_case(offset % 16, 990, 1010, 10, 10, 0));
    cases.push_back(quote_case((offset + 1) % 16, 800, 1010, 10, 10, ReasonCollar));
    item = send_cases(env, 0, 2, cases);
    env.engine.wait_accepted(item.msg, item.msg.beat_count() - 1);
    env.cycles(offset);
    env.host.commit_staged(KindAccount);
    finish_checks(env);

    // The whole limit is free again, and one more unit is GROSS
    cases.delete();
    cases.push_back(quote_case(6, 1000, 1000, 50, 50, 0));
    void'(send_cases(env, 0, 2, cases));
    cases.delete();
    cases.push_back(quote_case(7, 1000, 0, 1, 0, ReasonGross));
    void'(send_cases(env, 0, 2, cases));
    finish_checks(env);

    // Take the probe quote off again
    cases.delete();
    cases.push_back(quote_case(6, 1000, 1000, 0, 0, 0));
    void'(send_cases(env, 0, 2, cases));
    finish_checks(env);
  end
endtask

// Two fences at once. Reject-mode accounts 2 and 3 each have a mass quote dropped on its last
// entry, back to back, so the second fence is set while the first still runs. A mass cancel of
// each account, after the second fence is set and before the first ends, must find its own
// account fenced.
task automatic test_fence_two_accounts(ptr_env env);
  ptr_msg doomed;
  ptr_msg behind;
  ptr_expect item;

  env.bring_up();
  for (int account = 2; account <= 3; account++) begin
    doomed = env.engine.mass_quote(0, account);
    add_valid_quotes(doomed, 2);
    doomed.entries[1][63:32] = 850;
    doomed.entries[1][111:96] = 10;
    doomed.gap_before = (account == 2) ? 20 : 0;
    doomed.gap_inside = 0;
    env.engine.send(doomed, 1);
    item = expect_msg(doomed, OutDropped, ReasonEntry);
    item.entry_reasons.push_back(0);
    item.entry_reasons.push_back(ReasonCollar);
  end
  for (int account = 2; account <= 3; account++) begin
    behind = env.engine.mass_cancel(0, account);
    behind.gap_before = (account == 2) ? 8 : 0;
    env.engine.send(behind, 1);
    void'(expect_msg(behind, OutDropped, ReasonFence));
  end
  finish_checks(env);

  // Both fences end, and both accounts pass again
  for (int account = 2; account <= 3; account++) begin
    behind = env.engine.mass_cancel(0, account);
    behind.gap_before = 40;
    env.engine.send(behind, 1);
    void'(expect_msg(behind, OutPass));
  end
  finish_checks(env);
endtask

// Entry reasons that the other tests leave out: LONG and SHORT on mass quotes in both modes,
// INSTRUMENT on new orders, then an ack and an exchange reject for an open order and a read of an
// address that is not in the map
task automatic test_order_and_quote_limits(ptr_env env);
  quote_case_t cases[$];
  report_t report;
  longint taken;
  bit [31:0] data;
  bit [1:0] resp;

  env.bring_up();
  env.cfg_acct(4, 64'd1 << 40, 100, 100, ModeNeutralize);
  env.cfg_acct(5, 64'd1 << 40, 100, 100, ModeReject);
  env.cycles(8);
  for (int unsigned account = 4; account <= 5; account++) begin
    cases.delete();
    cases.push_back(quote_case(1, 990, 1010, 100, 100, 0));
    cases.push_back(quote_case(2, 990, 1010, 101, 0, ReasonLong));
    cases.push_back(quote_case(3, 990, 1010, 0, 101, ReasonShort));
    void'(send_cases(env, 0, account, cases));
    finish_checks(env);
  end

  // Orders judged by the model alone
  env.engine.send(env.engine.new_order(0, 0, 901, 100, 1000, 5, 0));
  env.engine.send(env.engine.new_order(0, 2, 903, 100, 1000, 5, 1));
  env.engine.send(env.engine.new_order(0, 0, 905, 4, 1000, 5, 0));
  env.engine.send(env.engine.new_order(0, 0, 906, 5, 1000, 5, 1));
  finish_checks(env);

  // Ack, then exchange reject, of the two open orders
  report = env.exchange.build(1, 0, 0, 4, 0, 1, 0, 1000, 905);
  report.delay = 0;
  report_now(env, report, taken);
  report = env.exchange.build(4, 0, 0, 5, 1, 1, 0, 1000, 906);
  report.delay = 0;
  report_now(env, report, taken);
  env.cycles(32);

  env.host.reg_read(12'h7f0, data, resp);
  env.check(resp == 2'b10, $sformatf("a read of 0x7f0 answered %0d, not SLVERR", resp));
  finish_checks(env);
endtask

// Nine commits during init, when the update queue holds eight: the ninth is refused with SLVERR
// and the eight queued ones apply once init is done
task automatic test_commit_queue_full(ptr_env env);
  bit [31:0] words  [8];
  bit [31:0] status;

  env.bring_up();
  env.reset(3);
  env.host.instr_words(words, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b1);
  for (int index = 0; index < 9; index++) begin
    env.host.commit(KindInstrument, 40 + index, words, 6, 0);
    env.check(env.host.last_commit_resp == ((index < 8) ? 2'b00 : 2'b10), $sformatf(
              "commit %0d answered %0d", index, env.host.last_commit_resp));
  end
  env.host.read(RegStatus, status);
  env.check(!status[0], "init already done, the commits did not land during init");
  env.check(status[12], "the update queue is not full during init");
  env.wait_init();
  env.host.enable_sessions((1 << SessionCount) - 1);
  env.cycles(4);
  read_expect(env, RegUpdatesApplied, 8, "UPDATES_APPLIED");
  finish_checks(env);
endtask

// New orders whose side byte is neither 0 nor 1, in both modes: each is dropped whole for SIDE
// and leaves its slot alone, and a buy of the same key afterwards is the only open quantity
localparam int unsigned ModeAccounts[2] = '{0, 2};

task automatic test_order_side_byte(ptr_env env);
  ptr_msg msg;
  ptr_expect item;

  env.bring_up();
  env.engine.min_gap = 4;
  foreach (ModeAccounts[i]) begin
    int unsigned account = ModeAccounts[i];
    msg = env.engine.new_order(0, account, 920 + i, 4, 1000, 5, 2 + 5 * i);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, (i == 1) ? ReasonEntry : ReasonNone);
    item.entry_reasons.push_back(ReasonSide);
    msg = env.engine.new_order(0, account, 930 + i, 4, 1000, 5, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  finish_checks(env);
endtask

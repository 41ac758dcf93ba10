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

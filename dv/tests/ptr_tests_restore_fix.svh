// Take-back of a reject-mode mass quote that a framing error ends

// A reject-mode mass quote whose first entry fails NOTIONAL and whose second passes, ended by a
// long framing error on the beat of its last entry. The message is dropped with LENGTH and both
// judged entries are taken back. The account held no slot before, so afterwards its headroom is
// exactly its gross limit. In the large build one passing filler entry pushes the last entry onto
// the second beat, because a framing error on the first beat writes nothing at all.
task automatic test_restore_reject_framing(ptr_env env);
  int unsigned account = 38;
  longint gross_limit = 338_924_986;
  int unsigned instruments[$];
  ptr_msg msg;
  ptr_expect item;
  peek_t seen;

  env.bring_up();
  env.host.cfg_instr(5, 1000, 100, 2, 1000, 64'd500_000, 3, 1'b0);
  env.cfg_acct(account, gross_limit, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cycles(8);

  // Instrument 5 bids 1000 x 400 at multiplier 2, a side notional of 800,000
  msg = env.engine.mass_quote(0, account);
  msg.add_quote(5, 1000, 0, 400, 0);
  msg.add_quote(9, 990, 1010, 20, 20);
  while (msg.positions() % LaneCount != 0) msg.add_quote(11, 1000, 0, 10, 0);
  msg.add_quote(10, 1000, 1010, 10, 10);
  msg.frame = FrameLong;
  msg.extra_beats = 1;
  msg.gap_before = 3;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);

  // Entries on the beats ahead of the one that reveals the error are judged, the last one is not
  item = expect_msg(msg, OutDropped, ReasonLength);
  item.entry_reasons.push_back(ReasonNotional);
  for (int j = 1; j < msg.entries.size() - 1; j++) item.entry_reasons.push_back(0);
  item.entry_reasons.push_back(-1);
  finish_checks(env);
  settle(env);
  env.cycles(40);

  env.check(env.model.headroom(account) == gross_limit, $sformatf(
            "model headroom %0d, worked out %0d", env.model.headroom(account), gross_limit));
  foreach (msg.entries[j]) instruments.push_back(msg.entries[j][31:0]);
  foreach (instruments[i]) begin
    env.host.peek(account, instruments[i], seen, 1'b1);
    env.check(seen.answered && seen.headroom == gross_limit, $sformatf(
              "instrument %0d: peeked headroom %0d, expected %0d (%0d too high)",
              instruments[i],
              seen.headroom,
              gross_limit,
              seen.headroom - gross_limit
              ));
    env.check(!seen.found || (seen.notional == 0 && seen.live_bid == 0 && seen.live_ask == 0),
              $sformatf(
              "instrument %0d: slot left with notional %0d, live %0d/%0d",
              instruments[i],
              seen.notional,
              seen.live_bid,
              seen.live_ask
              ));
  end
  env.check_exposure();
endtask

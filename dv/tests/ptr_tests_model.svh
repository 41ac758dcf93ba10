// Cases found by the reference model in random runs

// Two slots of one account quoted by one long mass quote, then cancelled side by side, A first
// and B some edges later. Both end empty, so both are freed, and a peek of either finds no slot.
// Under Verilator, soak_wide seed 1 (small) read A as found with B's version after this sequence.
task automatic test_freed_slot_version(ptr_env env);
  int unsigned account = 47;
  int unsigned slot_a = 32'h0a08;
  int unsigned slot_b = 32'h0aff;
  int entry_a = 196;
  int entry_b = 219;
  int count = 226;
  int gaps[3] = '{9, 4, 14};
  env.bring_up();
  env.host.cfg_instr(slot_a, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  env.host.cfg_instr(slot_b, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
  env.cfg_acct(account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  foreach (gaps[g]) begin
    ptr_msg msg = env.engine.mass_quote(account % SessionCount, account);
    int unsigned version_a;
    int unsigned version_b;
    longint taken[4];
    for (int j = 0; j < count; j++) begin
      if (j == entry_a) msg.add_quote(slot_a, 990, 1000, 20, 30);
      else if (j == entry_b) msg.add_quote(slot_b, 980, 1010, 40, 50);
      else msg.add_quote(j % 16, 990, 1000, 1, 1);
    end
    env.engine.send(msg);
    settle(env);
    version_a = version_of(msg, entry_a);
    version_b = version_of(msg, entry_b);

    // A's two sides four edges apart, then B's two sides, the first of them gaps[g] edges after
    // A's second, as the soak had them
    report_now(env, quote_report(env, 3, account, slot_a, 0, 0, 990, version_a), taken[0]);
    wait_edge(env, taken[0] + 2);
    report_now(env, quote_report(env, 3, account, slot_a, 1, 0, 1000, version_a), taken[1]);
    wait_edge(env, taken[1] + gaps[g] - 2);
    report_now(env, quote_report(env, 3, account, slot_b, 0, 0, 980, version_b), taken[2]);
    wait_edge(env, taken[2] + 3);
    report_now(env, quote_report(env, 3, account, slot_b, 1, 0, 1010, version_b), taken[3]);
    $display("cancels of A at %0d and %0d, of B at %0d and %0d", taken[0], taken[1], taken[2],
             taken[3]);

    // Every peek field of both keys is compared with the model, which has freed them
    settle(env);
    env.check(!env.model.slots.exists(longint'({16'(account), slot_a})) &&
              !env.model.slots.exists(longint'({16'(account), slot_b})),
              "the model keeps a slot that the cancels emptied");
  end

  // The soak's run of acks, a fill and cancels of the account, at its relative edges, on slots
  // quoted by one message
  begin
    int unsigned chain_instruments[22] = '{
        'h019, 'h03d, 'h008, 'h015, 'h01b, 'h006, 'ha08, 'h00d, 'h00b, 'h017, 'h022, 'h025, 'h029, 'h0a1, 'h4dd, 'h9c8, 'h9e5, 'haff, 'hb3f, 'hdd9, 'hf73, 'hf90};
    int chain_edges[50] = '{
        0, 2, 13, 16, 53, 60, 87, 271, 314, 327, 334, 347, 355, 367, 371, 381,
        395, 399, 411, 420, 432, 436, 449, 459, 468, 471, 485, 496, 499, 504, 507, 515,
        531, 536, 552, 558, 571, 573, 576, 580, 589, 594, 603, 612, 622, 632, 635, 642,
        649, 653};
    int chain_types[50] = '{
        1, 1, 1, 1, 1, 2, 1, 1, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3,
        3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3};
    int chain_slots[50] = '{
        0, 1, 2, 3, 4, 5, 6, 7, 5, 5, 2, 2, 8, 8, 7, 7, 3, 3, 9, 9, 4, 4, 10, 10, 11, 11,
        12, 12, 1, 1, 13, 13, 14, 14, 15, 15, 16, 16, 6, 6, 17, 17, 18, 18, 19, 19, 20, 20, 21, 21};
    int chain_sides[50] = '{
        0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1,
        0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
    int chain_stale[50] = '{
        0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
        0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    ptr_msg msg = env.engine.mass_quote(account % SessionCount, account);
    int unsigned versions[22];
    longint start;
    longint taken;
    foreach (chain_instruments[i]) begin
      if (chain_instruments[i] >= 16) begin
        env.host.cfg_instr(chain_instruments[i], 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
      end
    end
    env.cycles(16);
    foreach (chain_instruments[i]) begin
      msg.add_quote(chain_instruments[i], 990 - i, 1000 + i, 10 + i, 20 + i);
    end
    env.engine.send(msg);
    settle(env);
    foreach (versions[i]) versions[i] = version_of(msg, i);
    start = env.edge_now() + 4;
    foreach (chain_edges[k]) begin
      int i = chain_slots[k];
      wait_edge(env, start + chain_edges[k] - 2);
      report_now(env, quote_report(env, chain_types[k], account, chain_instruments[i],
                                   chain_sides[k], (chain_types[k] == 2) ? 5 : 0,
                                   chain_sides[k] ? 1000 + i : 990 - i,
                                   chain_stale[k] ? 0 : versions[i]), taken);
      if (taken != start + chain_edges[k]) begin
        $display("report %0d of the run taken at %0d, %0d edges off", k, taken,
                 taken - start - chain_edges[k]);
      end
    end
    settle(env);
  end
  finish_checks(env);
endtask

// What becomes of the quote entry that is in flight on a slot when a single-order cancel empties it
typedef enum int {
  InFlightFenced,
  InFlightRejected,
  InFlightAccepted,
  InFlightTakenBack
} in_flight_kind_e;

// The model's record of a slot as a peek should read it
function automatic peek_t model_slot(ptr_env env, int unsigned account, int unsigned instrument);
  longint key = longint'({16'(account), 32'(instrument)});
  ptr_model_pkg::slot_t slot;
  if (!env.model.slots.exists(key)) return slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
  slot = env.model.slots[key];
  return slot_want(1'b1, slot.bid_quantity, slot.ask_quantity, int'(slot.position), slot.version,
                   slot.version_closed, slot.notional, int'(slot.open_buy),
                   int'(slot.open_sell), slot.open_notional);
endfunction

// A slot with a closed quote and an open sell of 2, then a cancel of that order at r and a mass
// quote whose entry on the slot is taken at r + entry_offset
task automatic order_cancel_case(ptr_env env, int unsigned account, int unsigned instrument,
                                 in_flight_kind_e kind, int entry_offset);
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int offset = entry_offset - ((LaneCount > 1) ? 0 : 1);
  int unsigned version;
  longint key = longint'({16'(account), 32'(instrument)});
  longint taken;
  string what = $sformatf("%s entry at r + %0d", kind.name(), entry_offset);
  ptr_msg msg;
  ptr_expect item;

  // The quote, the order, and both sides of the quote cancelled
  msg = env.engine.mass_quote(session, account);
  msg.add_quote(instrument, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  void'(send_expect(env, env.engine.new_order(session, account, client, instrument, 1000, 2, 1),
                    OutPass));
  settle(env);
  report_now(env, quote_report(env, 3, account, instrument, 0, 0, 990, version), taken);
  report_now(env, quote_report(env, 3, account, instrument, 1, 0, 1000, version), taken);
  settle(env);
  env.check(env.model.slots.exists(key), {what, ": the model frees the slot before the order cancel"});

  // A reject-mode drop ahead, so that the entry's message falls in its fence
  if (kind == InFlightFenced) begin
    ptr_msg doomed = env.engine.mass_quote(session, account);
    doomed.add_quote(0, 990, 1000, 1, 1);
    doomed.add_quote(1, 880, 1000, 1, 1);
    item = send_expect(env, doomed, OutDropped, ReasonEntry);
    item.entry_reasons = '{0, ReasonCollar};
  end

  msg = env.engine.mass_quote(session, account);
  case (kind)
    InFlightFenced: begin
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutDropped, ReasonFence));
    end
    InFlightRejected: begin
      msg.add_quote(instrument, 880, 1000, 5, 5);
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = '{ReasonCollar};
    end
    InFlightAccepted: begin
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutPass));
    end
    default: begin
      msg.add_quote(instrument, 990, 1000, 5, 5);
      msg.add_quote(2, 880, 1000, 1, 1);
      item = expect_msg(msg, OutDropped, ReasonEntry);
      item.entry_reasons = '{0, ReasonCollar};
    end
  endcase
  launch_at_offset(env, order_report(env, 3, account, client, instrument, 1, 0, 1000), msg, offset);
  check_offset(env, msg, offset);
  settle(env);

  // The entry comes before the cancel, so only a fenced entry leaves the slot empty and freed
  env.check(env.model.slots.exists(key) == (kind != InFlightFenced), $sformatf(
            "%s: the model %s the slot", what, env.model.slots.exists(key) ? "keeps" : "frees"));
  check_slot(env, account, instrument, model_slot(env, account, instrument), what);
  env.cycles(64);
endtask

// Under Verilator, soak_wide seed 1 (small) kept a slot that a single-order cancel had emptied
// while a fenced quote entry of the account was in flight on it, and read its version
task automatic test_order_cancel_in_flight(ptr_env env);
  int unsigned reject_account = 47;
  int unsigned neutralize_account = 46;
  int unsigned instrument = 4;
  env.bring_up();
  env.cfg_acct(reject_account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cfg_acct(neutralize_account, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  for (int entry_offset = 4; entry_offset <= 8; entry_offset++) begin
    order_cancel_case(env, reject_account, instrument++, InFlightFenced, entry_offset);
  end
  for (int entry_offset = 7; entry_offset <= 8; entry_offset++) begin
    order_cancel_case(env, neutralize_account, instrument++, InFlightRejected, entry_offset);
    order_cancel_case(env, neutralize_account, instrument++, InFlightAccepted, entry_offset);
    order_cancel_case(env, reject_account, instrument++, InFlightTakenBack, entry_offset);
  end
  finish_checks(env);
endtask

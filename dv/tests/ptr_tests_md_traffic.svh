// Market-data reference prices: collar edges, orders, drops, load and resets

// Prices exactly at the collar edge and one past it, measured from market-data prices that the
// host price would fail
task automatic test_md_collar_edge(ptr_env env);
  int unsigned plain = MdFirst;
  int unsigned negative = MdFirst + 1;
  int unsigned zero_band = MdFirst + 2;
  int unsigned top = MdFirst + 3;
  int unsigned bottom = MdFirst + 4;
  quote_case_t passing[$];
  quote_case_t failing[$];
  int unsigned accounts[2] = '{0, 2};

  md_bring_up(env);
  md_instr(env, zero_band, 1'b1, 0);
  md_instr(env, top, 1'b1, 32'hffff_fffe);
  md_instr(env, bottom, 1'b1, 32'hffff_ffff);
  md_write(env, plain, 5000);
  md_write(env, negative, -3000);
  md_write(env, zero_band, 7777);
  md_write(env, top, 32'sh7fff_ffff);
  md_write(env, bottom, 32'sh8000_0000);
  env.cycles(8);

  // Differences of exactly the band pass, one more fails, on either side; the widest bands take
  // differences up to 2^32 - 1 without overflow
  passing = '{
      quote_case(plain, 4900, 5100, 5, 5, 0),
      quote_case(plain, 4899, 5000, 0, 5, 0),
      quote_case(plain, 5000, 5101, 5, 0, 0),
      quote_case(negative, -3100, -2900, 5, 5, 0),
      quote_case(zero_band, 7777, 7777, 5, 5, 0),
      quote_case(zero_band, 7777, 7778, 5, 0, 0),
      quote_case(top, 32'sh8000_0001, 32'sh7fff_ffff, 5, 5, 0),
      quote_case(bottom, 32'sh8000_0000, 32'sh7fff_ffff, 5, 5, 0)
  };
  failing = '{
      quote_case(plain, 4899, 5100, 5, 5, ReasonCollar),
      quote_case(plain, 4900, 5101, 5, 5, ReasonCollar),
      quote_case(plain, 990, 1010, 5, 5, ReasonCollar),
      quote_case(negative, -3101, -2900, 5, 5, ReasonCollar),
      quote_case(negative, -3100, -2899, 5, 5, ReasonCollar),
      quote_case(zero_band, 7776, 7777, 5, 5, ReasonCollar),
      quote_case(zero_band, 7777, 7778, 5, 5, ReasonCollar),
      quote_case(top, 32'sh8000_0000, 32'sh7fff_ffff, 5, 5, ReasonCollar),
      quote_case(plain, 4900, 5100, 5, 5, 0)
  };
  env.engine.set_gaps(1, 6);
  foreach (accounts[a]) begin
    void'(md_send(env, accounts[a], passing));
    void'(md_send(env, accounts[a], failing));
    env.drain();
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), plain, 4900, 5, 0, 0));
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), plain, 5101, 5, 1,
                             ReasonCollar));
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), negative, -2900, 5, 1,
                             0));
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), negative, -3101, 5, 0,
                             ReasonCollar));
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), zero_band, 7777, 5,
                             1, 0));
    env.engine.send(md_order(env, TypeNewOrder, accounts[a], fresh_client(), zero_band, 7776, 5,
                             0, ReasonCollar));
    env.drain();
  end
  finish_checks(env);
endtask

// New orders and replaces judged against market-data prices, fresh, stale and at the edge at
// which a record becomes visible to the order's entry beat
task automatic md_order_visibility(ptr_env env, int unsigned account, int unsigned instrument,
                                   int offset, bit replace, int unsigned client);
  longint first;
  longint entry_edge;
  bit seen = offset <= 0;
  ptr_msg msg;
  msg = md_order(env, replace ? TypeReplace : TypeNewOrder, account, client, instrument, 5000, 5,
                 0, seen ? 0 : ReasonCollar);
  env.engine.wait_idle();
  first = env.edge_now() + MdCaseSpacing;

  // The order entry travels in the header beat in the large build and in the next beat in the
  // small one
  entry_edge = first + ((LaneCount > 1) ? 0 : 1);
  fork
    begin
      md_at(env, first - 10, instrument, 2000);
      md_at(env, entry_edge - 1 + offset, instrument, 5000);
    end
    send_at(env, msg, first);
  join
  env.engine.wait_accepted(msg, msg.beat_count());
  env.check(msg.first_edge == first, $sformatf(
            "order meant for edge %0d taken at %0d", first, msg.first_edge));
endtask

task automatic test_md_single_orders(ptr_env env);
  int unsigned priced = MdFirst;
  int unsigned stale = MdFirst + 1;
  int unsigned moving = MdFirst + 2;
  int unsigned accounts[2] = '{0, 2};

  md_bring_up(env);
  md_write(env, priced, 5000);
  env.engine.set_gaps(1, 4);
  foreach (accounts[a]) begin
    int unsigned account = accounts[a];
    int unsigned open_buy = fresh_client();
    int unsigned open_sell = fresh_client();
    int unsigned moving_buy = fresh_client();

    // New orders against the market-data price, which the host price of 1000 would judge
    // otherwise, and against a word never written
    md_write(env, priced, 5000);
    env.engine.send(md_order(env, TypeNewOrder, account, open_buy, priced, 4950, 5, 0, 0));
    env.engine.send(md_order(env, TypeNewOrder, account, open_sell, priced, 5100, 5, 1, 0));
    env.engine.send(md_order(env, TypeNewOrder, account, fresh_client(), priced, 5101, 5, 1,
                             ReasonCollar));
    env.engine.send(md_order(env, TypeNewOrder, account, fresh_client(), priced, 1000, 5, 0,
                             ReasonCollar));
    env.engine.send(md_order(env, TypeNewOrder, account, fresh_client(), stale, 1000, 5, 0,
                             ReasonReference));
    env.drain();

    // Replaces of the open orders: to a fresh price, past the band, and onto a cleared word
    env.engine.send(md_order(env, TypeReplace, account, open_buy, priced, 5080, 7, 0, 0));
    env.engine.send(md_order(env, TypeReplace, account, open_sell, priced, 4899, 7, 1,
                             ReasonCollar));
    env.drain();
    md_write(env, priced, 0, 1'b1);
    env.engine.send(md_order(env, TypeReplace, account, open_buy, priced, 5050, 3, 0,
                             ReasonReference));
    env.drain();
    md_write(env, priced, 5000);
    env.engine.send(md_order(env, TypeReplace, account, open_buy, priced, 5050, 3, 0, 0));
    env.drain();

    // A record at the last edge the order's entry beat sees, and at the edge of that beat
    for (int offset = -1; offset <= 1; offset++) begin
      md_order_visibility(env, account, moving, offset, 1'b0,
                          (offset == -1) ? moving_buy : fresh_client());
    end
    for (int offset = -1; offset <= 1; offset++) begin
      md_order_visibility(env, account, moving, offset, 1'b1, moving_buy);
    end
    env.drain();
  end
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Records for instruments past the table and clear flags, counted by MD_RECORDS and MD_DROPS
task automatic test_md_drops_and_clears(ptr_env env);
  int unsigned kept = MdFirst;
  int unsigned cleared = MdFirst + 1;
  int unsigned late = MdFirst + 20;
  int unsigned random_set[$] = '{MdFirst + 2, MdFirst + 3, InstrumentCount, 24'hff_ffff};
  int records = 0;
  int drops = 0;
  quote_case_t cases[$];
  bit [31:0] status;
  bit [31:0] price;
  bit [31:0] age;
  longint w;
  longint clear_read;
  longint base;

  md_bring_up(env);

  // Records past the table never alias onto a row of it
  md_write(env, kept, 3000);
  records++;
  md_write(env, InstrumentCount + kept, 9999);
  md_write(env, InstrumentCount, 9999);
  md_write(env, 24'hff_ffff, 9999);
  md_write(env, 24'h80_0000 + kept, 9999);
  drops += 4;

  // A clear flag leaves the word invalid whatever its price, and the last record wins
  md_write(env, cleared, 5555, 1'b1);
  records++;
  env.md.push(cleared, 5600, 1'b1);
  env.md.push(cleared, 5700);
  env.md.push(cleared, 5800, 1'b1);
  env.md.wait_idle();
  records += 3;

  // An instrument not configured yet takes its record, which counts once it is configured
  md_write(env, late, 7000);
  records++;

  md_peek_poll(env, kept, status, price, age, w, clear_read);
  env.check(status[1] && price == 3000, $sformatf(
            "instrument %0d after records past the table: valid %0b, price %0d", kept, status[1],
            price));
  md_peek_invalid(env, cleared, "after a clear flag");
  md_peek_invalid(env, InstrumentCount + kept, "past the table");
  md_peek_poll(env, late, status, price, age, w, clear_read);
  env.check(status[1] && price == 7000, $sformatf(
            "instrument %0d not configured: valid %0b, price %0d", late, status[1], price));

  cases = '{
      md_probe(kept, 3000, 0),
      md_probe(cleared, 5800, ReasonReference),
      md_probe(cleared, 5800, 0, 0),
      md_probe(late, 7000, ReasonInstrument)
  };
  void'(md_send(env, 0, cases));
  env.drain();
  md_instr(env, late);
  env.cycles(8);
  cases = '{md_probe(late, 7000, 0), md_probe(kept, 3000, 0)};
  void'(md_send(env, 0, cases));
  void'(md_send(env, 2, cases));
  env.drain();
  md_read_counter(env, RegMdRecords, records, "MD_RECORDS");
  md_read_counter(env, RegMdDrops, drops, "MD_DROPS");

  // Random records, a third of them clears and a third past the table, read back while they
  // stream and after; the model counts them
  env.md.set_random(100, 8, 30, 30, random_set);
  repeat (6) begin
    bit [31:0] value;
    env.cycles(40);
    env.host.read(RegMdRecords, value);
    env.host.read(RegMdDrops, value);
  end
  env.md.stop_random();
  env.md.wait_idle();
  env.cycles(4);
  begin
    bit [31:0] taken;
    bit [31:0] dropped;
    env.host.read(RegMdRecords, taken);
    env.host.read(RegMdDrops, dropped);
    env.check(dropped > drops && taken > records, $sformatf(
              "random records: MD_RECORDS %0d and MD_DROPS %0d did not grow", taken, dropped));
  end

  // Host clears count in MD_CLEARS and erase every word
  md_clear_base(env, base);
  md_clear_base(env, base);
  env.cycles(MdSweepEdges + 8);
  md_read_counter(env, RegMdClears, 2, "MD_CLEARS");
  cases = '{md_probe(kept, 3000, ReasonReference), md_probe(late, 7000, ReasonReference)};
  void'(md_send(env, 0, cases));
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Valid traffic on the market-data instruments, whose prices move by at most MdJitter
localparam int MdJitter = 5;

function automatic int md_centre(int unsigned instrument);
  return 3000 + 100 * int'(instrument - MdFirst);
endfunction

function automatic void md_valid_message(ptr_env env, int unsigned account);
  int unsigned session = $urandom_range(SessionCount - 1);
  ptr_msg msg;
  if ($urandom_range(3) != 0) begin
    msg = env.engine.mass_quote(session, account);
    repeat ($urandom_range(8, 1)) begin
      int unsigned instrument = MdFirst + $urandom_range(MdInstruments - 1);
      int centre = md_centre(instrument);
      if ($urandom_range(4) == 0) begin
        msg.add_quote($urandom_range(15), 990, 1010, $urandom_range(50), $urandom_range(50));
      end else begin
        msg.add_quote(instrument, centre - $urandom_range(60, 1), centre + $urandom_range(60, 1),
                      $urandom_range(50), $urandom_range(50));
      end
    end
  end else begin
    int unsigned instrument = MdFirst + $urandom_range(MdInstruments - 1);
    msg = env.engine.new_order(session, account, fresh_client(), instrument,
                               md_centre(instrument) + $urandom_range(120) - 60,
                               $urandom_range(50, 1), $urandom_range(1));
  end
  env.engine.send(msg);
endfunction

// One record at every edge while the ingress runs at full load and reports come at full rate:
// no ingress stall and md_tready_o never low, so every record is taken at the edge after the one
// before
task automatic test_md_full_load(ptr_env env);
  bit traffic_done = 1'b0;
  int observed = 0;
  int pushed = 0;
  longint previous_taken;
  longint first_taken = -1;
  bit [31:0] taken;
  bit [31:0] dropped;

  md_bring_up(env);
  for (int i = 0; i < MdInstruments; i++) md_write(env, MdFirst + i, md_centre(MdFirst + i));
  env.cycles(8);
  env.engine.set_full_load();
  env.exchange.delay_max = 0;
  // Neutralize-mode accounts only, so that L can be measured on nearly every message
  for (int i = 0; i < 400; i++) md_valid_message(env, $urandom_range(1));

  // The source is kept a few records ahead, so it never runs dry
  previous_taken = env.md.last_accept_edge();
  repeat (4) begin
    env.md.push(MdFirst, md_centre(MdFirst));
    pushed++;
  end
  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1'b1;
    end
    while (!traffic_done) begin
      int unsigned pick = $urandom_range(99);
      int unsigned instrument = MdFirst + $urandom_range(MdInstruments - 1);
      @(posedge env.ctrl.clk);
      #(DriveDelay + 1);
      if (first_taken < 0 && env.md.last_accept_edge() != previous_taken)
        first_taken = env.md.last_accept_edge();
      if (pick < 85)
        env.md.push(instrument, md_centre(instrument) + $urandom_range(2 * MdJitter) - MdJitter);
      else if (pick < 95) env.md.push($urandom_range(15), $urandom());
      else env.md.push(InstrumentCount + $urandom_range(1000), $urandom());
      pushed++;
    end
    while (!traffic_done) begin
      @(posedge env.ctrl.clk);
      while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
      if (env.exchange.queue.size() < 2) begin
        if ($urandom_range(1) == 0) env.exchange.random_order_activity(1);
        else env.exchange.random_activity(1);
      end
    end
  join
  env.md.wait_idle();
  settle(env);

  env.check(first_taken >= 0 && env.md.last_accept_edge() - first_taken + 1 == pushed, $sformatf(
            "%0d records pushed one an edge, the first taken at edge %0d and the last at %0d",
            pushed, first_taken, env.md.last_accept_edge()));
  env.check(env.exchange.sent > 100, $sformatf("only %0d reports taken", env.exchange.sent));
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.check(env.l_samples > 50 && env.l_wrong == 0 && env.m_wrong == 0, "L or M wrong");
  env.wait_reads();
  env.host.read(RegMdRecords, taken);
  env.host.read(RegMdDrops, dropped);
  env.check(int'(taken) + int'(dropped) == pushed + MdInstruments, $sformatf(
            "MD_RECORDS %0d and MD_DROPS %0d, %0d records sent", taken, dropped,
            pushed + MdInstruments));
  md_read_counter(env, RegMdReference, 0, "MD_REFERENCE");
endtask

// A reset with records and messages in flight, records taken from the end of the reset sweep,
// and records streaming at every edge across the end of init
task automatic test_md_reset_mid_traffic(ptr_env env);
  localparam int Stream = InitLimit + 400;
  int unsigned watched = MdFirst;
  int unsigned random_set[$] = '{MdFirst, MdFirst + 1, MdFirst + 2, InstrumentCount + 3};
  quote_case_t cases[$];
  longint released;
  longint stream_start;
  longint first;
  ptr_msg msg;
  int seen_price;

  md_bring_up(env);
  for (int i = 0; i < MdInstruments; i++) md_write(env, MdFirst + i, md_centre(MdFirst + i));
  env.md.set_random(70, 6, 5, 5, random_set);
  env.engine.set_gaps(1, 2);
  for (int i = 0; i < 60; i++) md_valid_message(env, i % 4);
  env.cycles(150 + $urandom_range(50));
  env.reset(3);
  expectations.delete();
  md_reference_expected = 0;
  released = env.edge_now();
  env.md.stop_random();
  env.md.wait_idle();

  // The first record after the reset is taken at r + 129, r being two edges after the release
  md_write(env, watched, 3000);
  env.check(env.md.last_accept_edge() == released + 2 + MdSweepEdges + 1, $sformatf(
            "first record after a reset released after edge %0d taken at %0d", released,
            env.md.last_accept_edge()));
  md_configure_after_reset(env);
  md_wait_init(env);
  cases = '{md_probe(watched, 3000, 0), md_probe(watched + 1, 1000, ReasonReference)};
  void'(md_send(env, 0, cases));
  env.drain();
  check_expectations(env);

  // Records at every edge from the end of the reset sweep to past the end of init, the price
  // rising by 1000 an edge, so a message after init sees exactly one of them
  env.reset(2);
  md_reference_expected = 0;
  released = env.edge_now();
  stream_start = released + 2 + MdSweepEdges + 1;
  if (env.watchdog < env.edge_now() + 4 * Stream) env.watchdog = env.edge_now() + 4 * Stream;
  for (int k = 0; k < Stream; k++) env.md.push(watched, 1000 * k);
  md_configure_after_reset(env);
  md_wait_init(env);
  first = env.edge_now() + MdCaseSpacing;
  seen_price = 1000 * int'(first + ((LaneCount > 1) ? 0 : 1) - 1 - stream_start);
  cases = '{md_probe(watched, seen_price, 0)};
  md_send_at(env, 0, cases, first, msg);
  env.md.wait_idle();
  env.check(env.md.last_accept_edge() == stream_start + Stream - 1, $sformatf(
            "records from edge %0d on, the last taken at %0d", stream_start,
            env.md.last_accept_edge()));
  env.check(stream_start < env.model.init_edge && first < stream_start + Stream, $sformatf(
            "records from edge %0d to %0d do not span the end of init at %0d and the message at %0d",
            stream_start, stream_start + Stream - 1, env.model.init_edge, first));
  env.drain();
  cases = '{md_probe(watched, 1000 * (Stream - 1), 0)};
  void'(md_send(env, 2, cases));
  finish_checks(env);
endtask

// The maximum-age update at its marker: a long message keeps the maximum age it started with,
// and the message right behind it takes the new one
task automatic test_md_max_age_marker(ptr_env env);
  int unsigned aged = MdFirst;
  longint base;
  longint unit;

  md_bring_up(env, 1);
  unit = md_unit(env);
  md_clear_base(env, base);
  if (env.watchdog < base + 4 * unit + 20000) env.watchdog = base + 4 * unit + 20000;
  env.engine.set_full_load();

  // Stamped 1 and judged at C = 2, so the age is 1 throughout
  md_at(env, base + unit + 10, aged, 3000);
  wait_edge(env, base + 2 * unit + 10);
  md_marker_case(env, 0, 0, md_probe(aged, 3000, 0), '{md_probe(aged, 3000, ReasonReference),
                 md_probe(aged, 3000, 0, 0)}, MdUpdateMaxAge, 0, 0);
  md_marker_case(env, 0, 0, md_probe(aged, 3000, ReasonReference), '{md_probe(aged, 3000, 0)},
                 MdUpdateMaxAge, 0, 1);
  md_marker_case(env, 2, 3, md_probe(aged, 3000, 0), '{md_probe(aged, 3000, ReasonReference)},
                 MdUpdateMaxAge, 0, 0);
  md_marker_case(env, 2, 3, md_probe(aged, 3000, ReasonReference), '{md_probe(aged, 3000, 0)},
                 MdUpdateMaxAge, 0, 1);
  env.check(env.edge_now() < base + 3 * unit, "the long messages ran into the next age unit");
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Peeks with PEEK_STATUS read from the edge after the start

// Peeks whose read of the report copy waited behind a report's, at w + 3
int peeks_behind_report;

// Status reads that fell on the edges where busy changes, for a read of the report copy at
// w + 2 and at w + 3: the first read that shows busy (w + 1), the last (x + 2) and the first
// that shows it clear (x + 3)
int busy_edge_reads[2][3];

// Starts a peek and reads PEEK_STATUS back to back from a few cycles after the write, then every
// result register
task automatic peek_and_poll(ptr_env env, int unsigned account, int unsigned instrument,
                             int wait_cycles);
  bit [31:0] value;
  bit [ 1:0] resp;
  bit busy_read[longint];
  longint start;
  longint x;
  longint first_clear = -1;
  int behind;
  env.host.write(RegPeekAccount, account);
  env.host.write(RegPeekInstrument, instrument);
  fork
    env.host.reg_write(RegPeekStart, 1, resp);
    begin
      env.cycles(wait_cycles);
      // The data of a read taken at edge a comes on R in the cycle after a, so the read returns
      // one edge after the one that took it
      repeat (10) begin
        env.host.read(RegPeekStatus, value);
        busy_read[env.edge_now()-1] = value[0];
      end
    end
  join
  for (bit [11:0] addr = RegPeekHeadroomLow; addr <= RegPeekFlags; addr += 4) begin
    env.host.read(addr, value);
  end
  if (env.model.peek_read_edge == env.model.peek_start_edge + 3) peeks_behind_report++;

  // Busy by the peek paragraphs: set from w, clear from x + 2, and a read taken at a shows the
  // value after a - 1. The start w and the read x are the model's.
  start = env.model.peek_start_edge;
  x = env.model.peek_read_edge;
  env.check(x == start + 2 || x == start + 3, $sformatf(
            "peek started at edge %0d reads the report copy at %0d", start, x));
  behind = (x == start + 3) ? 1 : 0;
  foreach (busy_read[a]) begin
    bit want = a >= start + 1 && a <= x + 2;
    env.check(busy_read[a] == want, $sformatf(
              "PEEK_STATUS read taken at edge %0d shows busy %0b, expected %0b (start %0d, read %0d)",
              a,
              busy_read[a],
              want,
              start,
              x
              ));
    if (a > start && !busy_read[a] && first_clear < 0) first_clear = a;
    if (a == start + 1) busy_edge_reads[behind][0]++;
    if (a == x + 2) busy_edge_reads[behind][1]++;
    if (a == x + 3) busy_edge_reads[behind][2]++;
  end
  env.check(first_clear >= 0 && first_clear == env.model.peek_clear_read, $sformatf(
            "peek started at edge %0d: first read showing busy clear at %0d, the testbench has %0d",
            start,
            first_clear,
            env.model.peek_clear_read
            ));
endtask

// Quiet peeks of a slot that exists and of one that does not, with the first status read at
// four offsets from the start, peeks that meet a report's read of the report copy, and peeks
// back to back while quotes, orders and reports move the slot and the account
task automatic test_peek_edges(ptr_env env);
  ptr_msg msg;
  int exact_before;
  int free_before;
  env.bring_up(32);
  env.host.cfg_instr(WideInstrumentUp, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  commit_account(env, CountingAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize,
                 2'b00);
  env.cycles(8);
  msg = env.engine.mass_quote(0, CountingAccount);
  msg.add_quote(WideInstrumentUp, 990, 1010, 5, 5);
  void'(send_expect(env, msg, OutPass));
  env.drain();
  env.cycles(40);
  exact_before = env.model.peeks_exact;
  free_before  = env.model.peeks_free;

  for (int i = 0; i < 32; i++) begin
    peek_and_poll(env, CountingAccount, (i % 2) ? WideInstrumentUp : WideInstrumentUp + 1, i % 4);
    env.cycles(4);
  end

  // A report whose read of the report copy falls in the cycle the peek would take
  for (int i = 0; i < 32; i++) begin
    report_t report = quote_report(env, 4, CountingAccount, WideInstrumentUp + 2 + i % 3, 0, 1,
                                   1000, NoVersion);
    env.exchange.push(report);
    env.cycles(i % 12);
    peek_and_poll(env, CountingAccount, WideInstrumentUp, i % 3);
    env.cycles(40);
  end

  // Nothing here is taken back or updated, so the model knows every result, and some of these
  // peeks must have met a report's read
  env.check(env.model.peeks_exact - exact_before == 64, $sformatf(
            "the model judged %0d of the 64 peeks without traffic", env.model.peeks_exact -
            exact_before));
  env.check(peeks_behind_report > 0, "no peek met a report's read of the report copy");

  // The same meetings with the first status read at every offset for every report delay. Above,
  // the offset follows the delay, so the peeks that meet a report's read all poll on one parity
  // and never read busy at x + 3.
  for (int i = 0; i < 36; i++) begin
    report_t report = quote_report(
        env, 4, CountingAccount, WideInstrumentUp + 2 + i % 3, 0, 1, 1000, NoVersion
    );
    env.exchange.push(report);
    env.cycles(i % 12);
    peek_and_poll(env, CountingAccount, WideInstrumentUp, i / 12);
    env.cycles(40);
  end
  foreach (busy_edge_reads[b, k]) begin
    string edge_name[3] = '{"w + 1", "x + 2", "x + 3"};
    env.check(busy_edge_reads[b][k] > 0, $sformatf(
              "no PEEK_STATUS read fell on edge %s of a peek whose read was at w + %0d",
              edge_name[k],
              b + 2
              ));
  end

  // Quotes, single orders, reports and fills on the peeked slot and beside it, with a peek
  // always running
  begin
    bit done = 1'b0;
    int observed = env.egress.kept.size();
    env.engine.set_gaps(4, 16);
    for (int i = 0; i < 600; i++) begin
      if (i % 5 == 4) begin
        msg = env.engine.new_order(0, CountingAccount, fresh_client(), WideInstrumentUp,
                                   1000 - i % 9, 1 + i % 6, i % 2);
      end else begin
        msg = env.engine.mass_quote(0, CountingAccount);
        msg.add_quote(WideInstrumentUp + ((i % 3 == 2) ? 1 : 0), 990 - i % 7, 1010 + i % 5,
                      1 + i % 9, 1 + i % 4);
      end
      env.engine.send(msg);
    end
    fork
      begin
        env.engine.wait_idle();
        done = 1'b1;
      end
      while (!done) peek_and_poll(env, CountingAccount, WideInstrumentUp, $urandom_range(2));
      while (!done) begin
        env.cycles($urandom_range(8, 2));
        while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
        case ($urandom_range(3))
          0: env.exchange.push(quote_report(env, 2, CountingAccount, WideInstrumentUp,
                                            $urandom_range(1), 1, 1000, NoVersion));
          1: env.exchange.random_order_activity(1);
          default: env.exchange.random_activity(1);
        endcase
      end
    join
    env.drain();

    // Fills of one live quote with nothing else in flight
    msg = env.engine.mass_quote(0, CountingAccount);
    msg.add_quote(WideInstrumentUp, 990, 1010, 60000, 60000);
    void'(send_expect(env, msg, OutPass));
    env.drain();
    while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
    done = 1'b0;
    fork
      begin
        repeat (200) begin
          env.cycles($urandom_range(8, 2));
          void'(push_fill(env, CountingAccount));
        end
        while (!env.exchange.idle()) env.cycles(1);
        done = 1'b1;
      end
      while (!done) peek_and_poll(env, CountingAccount, WideInstrumentUp, $urandom_range(2));
    join
    env.drain();
  end
  env.check(env.model.peeks_free == free_before, $sformatf(
            "%0d peeks left unjudged although nothing was taken back or updated",
            env.model.peeks_free - free_before));
  $display("peeks judged %0d, %0d of them behind a report's read", env.model.peeks_exact -
           exact_before, peeks_behind_report);
  $display(
      "status reads at w + 1, x + 2 and x + 3: %0d, %0d and %0d with x at w + 2, %0d, %0d and %0d at w + 3",
      busy_edge_reads[0][0], busy_edge_reads[0][1], busy_edge_reads[0][2], busy_edge_reads[1][0],
      busy_edge_reads[1][1], busy_edge_reads[1][2]);
endtask

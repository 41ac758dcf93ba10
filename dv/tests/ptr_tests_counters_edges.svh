// Counters read back to back around events that come one at a time

localparam int EdgesRounds = 24;

// One event of each kind that REPORTS_UNKNOWN counts, and a good report beside them
task automatic unknown_report(ptr_env env, int kind);
  report_t report;
  case (kind)
    0: report = quote_report(env, 2, CountingAccount, InstrumentCount - 1, 0, 1, 1000, 5);
    1: begin
      report = quote_report(env, 2, CountingAccount, WideInstrumentUp, 0, 1, 1000, NoVersion);
      report.data[71:64] = 8'd2 + 8'($urandom_range(200));
    end
    2: report = quote_report(env, 2, AccountCount, WideInstrumentUp, 0, 1, 1000, 5);
    3: report = quote_report(env, 2, CountingAccount, InstrumentCount + $urandom_range(9), 0, 1,
                             1000, 5);
    4: report = order_report(env, 2, CountingAccount, 32'h00c0_ffee + $urandom_range(99),
                             WideInstrumentUp, 0, 1, 1000);
    5: report = quote_report(env, 1, CountingAccount, WideInstrumentUp, 0, 1, 1000, NoVersion);
    default: begin
      env.exchange.malformed((kind == 6) ? ShapeBadKeep : ShapeBadLast);
      return;
    end
  endcase
  env.exchange.push(report);
endtask

// Audit records in flight when one burst gets an error response, then records made while the
// writer is halted, then the clear
task automatic audit_error_round(ptr_env env, int flying, int halted, bit [1:0] resp);
  review_audit_fail_resp = resp;
  review_audit_fail_at = review_audit_responses + flying;
  env.engine.set_gaps(0, 0);
  repeat (flying + 4) env.engine.send(short_quote(env, 0, 0, 1));
  env.engine.wait_idle();
  env.cycles(60);
  env.engine.set_gaps(0, 12);
  repeat (halted) env.engine.send(short_quote(env, 0, 0, 1));
  env.engine.wait_idle();
  env.cycles(60);
  env.host.write(RegAuditControl, 1);
  env.cycles(60);
  review_audit_fail_at = 0;
  env.engine.set_gaps(0, 4);
  repeat (6) env.engine.send(short_quote(env, 0, 0, 1));
  env.engine.wait_idle();
  env.cycles(60);
  env.audit.take();
endtask

// Each kind of report that REPORTS_UNKNOWN counts, one at a time with REPORTS_IN and
// REPORTS_UNKNOWN read back to back; notices under notice backpressure with NOTICES and the
// message counters read; audit error responses, and records that leave the FIFO while their
// addresses wait, with AUDIT_DROPS read alone. The model gives
// every read its value from the counters' edges, so each read compares exactly.
task automatic test_counters_edges(ptr_env env);
  bit [11:0] registers[$];
  bit [11:0] focus = '0;
  bit done = 1'b0;
  int reads = 0;
  ptr_msg msg;

  env.watchdog = 2_000_000;
  env.bring_up(32);
  start_review(env);
  for (int a = 4; a < 8; a++) begin
    env.cfg_acct(a, 64'(20_000 + $urandom_range(2_000_000)), 500 + $urandom_range(5000),
                 500 + $urandom_range(5000), 1'($urandom_range(1)));
  end
  env.host.cfg_instr(WideInstrumentUp, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  commit_account(env, CountingAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize,
                 2'b00);
  env.cycles(8);
  msg = env.engine.mass_quote(0, CountingAccount);
  msg.add_quote(WideInstrumentUp, 990, 1010, 5, 5);
  void'(send_expect(env, msg, OutPass));
  env.drain();

  registers = '{RegReportsIn, RegReportsUnknown};
  fork
    begin
      for (int round = 0; round < EdgesRounds; round++) begin
        for (int kind = 0; kind < 8; kind++) begin
          unknown_report(env, kind);
          env.cycles(24 + $urandom_range(3));
        end
      end
      while (!env.exchange.idle()) env.cycles(1);
      env.cycles(40);
      $display("counters_edges: reports done at edge %0d", env.edge_now());

      // Notices of several beats that leave at random
      registers = '{RegMsgIn, RegMsgPassed, RegMsgDropped, RegEntryIn, RegEntryRejected, RegNotices};
      env.notices.ready_percent = 30;
      env.egress.ready_percent  = 60;
      env.engine.set_gaps(0, 30);
      for (int i = 0; i < 4 * EdgesRounds; i++) begin
        msg = env.engine.mass_quote(i % SessionCount, 4 + i % 4);
        add_mixed_quotes(msg, $urandom_range(40, 1), 50);
        env.engine.send(msg);
      end
      env.engine.wait_idle();
      env.notices.ready_percent = 100;
      env.egress.ready_percent  = 100;
      env.drain();
      $display("counters_edges: notices done at edge %0d", env.edge_now());

      // Audit error responses, read alone
      focus = RegAuditDrops;
      env.audit_ring(AuditRingBase, AuditRingBytes);
      review_audit_on = 1'b1;
      for (int round = 0; round < 6; round++) begin
        audit_error_round(env, 2 + round, 1 + round % 3, (round % 2) ? 2'b11 : 2'b10);
      end
      review_audit_on = 1'b0;

      // Write data ahead of its address and both readies at random, so that records leave the
      // FIFO at their last data beat with their addresses still waiting, and the FIFO fills
      env.dma.early_data = 1'b1;
      env.dma.ready_percent = 35;
      env.engine.set_full_load();
      for (int i = 0; i < 10 * EdgesRounds; i++) begin
        if (i % 3 == 0) env.engine.send(env.engine.mass_cancel(i % SessionCount, i % 4));
        else env.engine.send(short_quote(env, i % SessionCount, i % 4, 1 + $urandom_range(2)));
        if (i % 40 == 39) begin
          env.engine.wait_idle();
          env.cycles(200);
          env.audit.take();
        end
      end
      env.engine.wait_idle();
      env.dma.ready_percent = 100;
      env.cycles(200);
      env.audit.take();
      env.dma.early_data = 1'b0;
      done = 1'b1;
      $display("counters_edges: audit done at edge %0d", env.edge_now());
    end
    read_back_to_back(env, registers, focus, done, reads);
  join
  env.drain();
  check_reads_judged(env, reads);
endtask

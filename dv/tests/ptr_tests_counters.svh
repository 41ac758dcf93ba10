// Counted registers read while their events are in flight

localparam int unsigned CountingAccount = 21;
localparam int unsigned CountingSession = 1;

// A KILL write of scope 3, refused with SLVERR
task automatic refuse_kill(ptr_env env);
  bit [1:0] resp;
  env.host.reg_write(RegKill, {16'($urandom), 8'($urandom), 5'b0, 2'd3, 1'($urandom)}, resp);
  env.check(resp == 2'b10, $sformatf("a KILL write of scope 3 got resp %0d", resp));
endtask

// An account commit whose long limit has bit 31 set, refused with SLVERR
task automatic refuse_limits(ptr_env env);
  bit [31:0] words[8] = '{default: 0};
  bit [ 1:0] resp;
  words[0] = 32'd1_000_000;
  words[2] = 32'h8000_0000 | $urandom;
  words[3] = 32'd100;
  words[4] = 32'h0001_0000;
  env.host.stage(CountingAccount, words, 5);
  env.host.reg_write(RegCommit, KindAccount, resp);
  env.check(resp == 2'b10, $sformatf(
            "an account commit with a long limit of 2^31 got resp %0d", resp));
endtask

// Reads the registers back to back in random order, or only the focus while one is set, until
// done is set
task automatic read_back_to_back(ptr_env env, ref bit [11:0] registers[$], ref bit [11:0] focus,
                                 ref bit done, ref int reads);
  while (!done) begin
    bit [31:0] value;
    env.host.read((focus != 0) ? focus : registers[$urandom_range(registers.size()-1)], value);
    reads++;

    // Leave the read channel free for an edge, so that the other reads of the test get it
    env.cycles(1 + $urandom_range(1));
  end
endtask

task automatic check_reads_judged(ptr_env env, int reads);
  env.check(reads > 1000, $sformatf("only %0d counted registers read", reads));
  env.check(env.model.reads_exact > 1000, $sformatf("only %0d reads judged",
                                                     env.model.reads_exact));
  $display("counted registers read %0d times while their events were in flight", reads);
endtask

// A buy fill of a version the slot does not hold, which moves only the position and, with the
// position at its top bound, saturates
function automatic report_t saturating_fill(ptr_env env);
  return quote_report(env, 2, CountingAccount, WideInstrumentUp, 0, $urandom_range(FillMax, 1),
                      1000, NoVersion);
endfunction

// Random traffic with framing errors, reject-mode drops, reports, malformed reports, fills past
// the position bound, refused KILL writes and account commits, a session kill and unkill and
// egress backpressure, while the host reads the counters, AUDIT_HEAD and AUDIT_DROPS back to
// back. Then bursts of saturating fills, of each refusal, of stalls behind a full egress path and
// of records dropped on a full audit FIFO, while the host reads only the register they move. The
// testbench judges every read against the edges at which the model lets each event move its
// count.
task automatic test_counters_in_flight(ptr_env env);
  bit [11:0] registers[$];
  bit [11:0] focus = '0;
  bit traffic_done = 1'b0;
  bit reading_done = 1'b0;
  int reads = 0;
  int observed = 0;
  ptr_msg msg;

  env.watchdog = 2_000_000;
  env.bring_up(32);
  for (int a = 4; a < 8; a++) begin
    env.cfg_acct(a, 64'(20_000 + $urandom_range(2_000_000)), 500 + $urandom_range(5000),
                 500 + $urandom_range(5000), 1'($urandom_range(1)));
  end
  env.host.cfg_instr(WideInstrumentUp, 1000, 100, 1, FillMax, 64'd1 << 40, 3, 1'b0);
  commit_account(env, CountingAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize,
                 2'b00);
  env.cycles(8);

  // A slot whose position sits just below the top bound
  msg = env.engine.mass_quote(0, CountingAccount);
  msg.add_quote(WideInstrumentUp, 990, 1010, 5, 5);
  void'(send_expect(env, msg, OutPass));
  move_position(env, CountingAccount, WideInstrumentUp, PositionMax - 2000);

  env.audit_ring(AuditBase, 64 * 1024);
  env.dma.ready_percent = 30;
  for (bit [11:0] addr = RegMsgIn; addr <= RegFillsSaturated; addr += 4) registers.push_back(addr);
  registers.push_back(RegAuditHead);
  registers.push_back(RegAuditDrops);

  env.engine.set_gaps(2, 6);
  env.egress.ready_percent  = 70;
  env.notices.ready_percent = 80;
  for (int i = 0; i < 600; i++) begin
    if ($urandom_range(11) == 0) begin
      msg = env.engine.mass_quote($urandom_range(SessionCount - 1), $urandom_range(3));
      add_mixed_quotes(msg, $urandom_range(20, 2), 10);
      msg.frame = frame_e'($urandom_range(FrameKeep, FrameShort));
      msg.frame_beat = $urandom_range(msg.beat_count() - 1);
      msg.extra_beats = 1 + $urandom_range(3);
      env.engine.send(msg);
    end else begin
      random_message(env, $urandom_range(7), 8, 40);
    end
  end

  fork
    begin
      env.engine.wait_idle();
      traffic_done = 1'b1;
      $display("counters: traffic done at edge %0d", env.edge_now());
      env.egress.ready_percent  = 100;
      env.notices.ready_percent = 100;
      env.drain();

      // Bursts that move one register at close edges, read alone
      focus = RegFillsSaturated;
      repeat (120) env.exchange.push(saturating_fill(env));
      while (!env.exchange.idle()) env.cycles(1);
      env.cycles(40);
      $display("counters: fills done at edge %0d", env.edge_now());
      focus = RegKillsRefused;
      repeat (40) refuse_kill(env);
      env.cycles(8);
      focus = RegLimitsRefused;
      repeat (20) refuse_limits(env);
      env.cycles(8);
      $display("counters: refusals done at edge %0d", env.edge_now());

      // Egress held until the egress path holds the ingress
      focus = RegStallCycles;
      env.egress.ready_percent = 0;
      env.engine.set_full_load();
      for (int i = 0; i < 150; i++) begin
        msg = env.engine.mass_quote(i % SessionCount, i % 2);
        add_valid_quotes(msg, 10);
        env.engine.send(msg);
      end
      env.cycles(2500);
      env.egress.ready_percent = 100;
      env.engine.wait_idle();
      env.drain();
      focus = RegAuditDrops;
      env.dma.ready_percent = 0;
      for (int i = 0; i < 40; i++) begin
        env.engine.send(env.engine.mass_cancel(i % SessionCount, i % 4));
      end
      env.engine.wait_idle();
      env.cycles(100);
      env.dma.ready_percent = 100;
      env.cycles(100);
      reading_done = 1'b1;
      $display("counters: reading done at edge %0d", env.edge_now());
    end
    read_back_to_back(env, registers, focus, reading_done, reads);
    while (!traffic_done) begin
      env.cycles(40);
      while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
      env.exchange.random_activity(2);
      env.exchange.random_order_activity(1);
      if ($urandom_range(5) == 0) env.exchange.malformed(ShapeBadKeep);
      if ($urandom_range(2) == 0) env.exchange.push(saturating_fill(env));
    end

    while (!traffic_done) begin
      env.egress.ready_percent = $urandom_range(100, 10);
      env.cycles(40);
    end
    while (!traffic_done) begin
      env.cycles($urandom_range(300, 20));
      if ($urandom_range(1)) refuse_kill(env);
      else refuse_limits(env);
    end
    while (!traffic_done) begin
      env.cycles($urandom_range(400, 50));
      env.audit.take();
    end
    begin
      env.cycles(2500);
      env.host.kill(ScopeSession, CountingSession);
      env.cycles(400);
      env.host.unkill(ScopeSession, CountingSession);
    end
  join

  env.drain();
  for (int waited = 0; waited < 20000 && !env.exchange.idle(); waited++) env.cycles(1);
  env.check(env.exchange.idle(), "execution reports still waiting for the report port");
  check_reads_judged(env, reads);
endtask

// Records dropped for room in a 256-byte ring that the host empties at random, and on a full
// FIFO, while the host reads AUDIT_DROPS and AUDIT_HEAD back to back
task automatic test_audit_drops_in_flight(ptr_env env);
  bit [11:0] registers[$] = '{RegAuditDrops, RegAuditHead};
  bit [11:0] focus = '0;
  bit traffic_done = 1'b0;
  int reads = 0;
  env.bring_up();
  env.audit_ring(AuditBase + 64'h300, 256);
  env.dma.ready_percent = 70;
  env.engine.set_gaps(1, 8);
  // The large build moves the same messages in a quarter of the beats, so it sends more of them
  // to give the host as many reads
  for (int i = 0; i < ((LaneCount > 1) ? 1000 : 400); i++) begin
    if (i % 50 < 10) env.engine.send(env.engine.mass_cancel(i % SessionCount, i % 4));
    else env.engine.send(short_quote(env, i % SessionCount, i % 4, $urandom_range(60, 1)));
  end
  fork
    begin
      env.engine.wait_idle();
      env.drain();
      traffic_done = 1'b1;
    end
    read_back_to_back(env, registers, focus, traffic_done, reads);
    while (!traffic_done) begin
      env.cycles(($urandom_range(3) == 0) ? $urandom_range(400, 150) : $urandom_range(60, 5));
      env.audit.take();
    end
    while (!traffic_done) begin
      env.cycles($urandom_range(200, 20));
      env.dma.ready_percent = $urandom_range(100, 0);
    end
  join
  env.dma.ready_percent = 100;
  env.drain();
  check_reads_judged(env, reads);
endtask

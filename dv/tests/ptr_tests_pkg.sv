// Top-level tests, selected by +TEST=<name>

// Expectation fields are read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
// The expectation constructor names its arguments after the members it sets
/* verilator lint_off VARHIDDEN */
// The package holds the expectation class next to the tests
/* verilator lint_off DECLFILENAME */
package ptr_tests_pkg;
  timeunit 1ps; timeprecision 1ps;

  import ptr_cfg_pkg::*;
  import ptr_env_pkg::*;

  typedef enum int {
    OutPass,
    OutNeutralized,
    OutDropped,
    OutAborted
  } outcome_e;

  // What the test itself expects of one message, from the specification
  class ptr_expect;
    ptr_msg msg;
    outcome_e outcome;
    int reason;
    int entry_reasons[$];
    int abort_beat;

    function new(ptr_msg msg, outcome_e outcome, int reason = -1);
      this.msg = msg;
      this.outcome = outcome;
      this.reason = reason;
      abort_beat = -1;
    endfunction
  endclass

  ptr_expect expectations[$];

  localparam int ReportWaitLimit = 100;
  localparam int unsigned ProbeInstrument = 34;

  function automatic ptr_expect expect_msg(ptr_msg msg, outcome_e outcome, int reason = -1);
    ptr_expect item = new(msg, outcome, reason);
    expectations.push_back(item);
    return item;
  endfunction

  // Entry helper: quote entry with its expected reason
  typedef struct {
    int unsigned instrument;
    int bid_price;
    int ask_price;
    int unsigned bid_qty;
    int unsigned ask_qty;
    int reason;
  } quote_case_t;

  function automatic quote_case_t quote_case(int unsigned instrument, int bid_price, int ask_price,
                                             int unsigned bid_qty, int unsigned ask_qty,
                                             int reason);
    quote_case_t item;
    item.instrument = instrument;
    item.bid_price = bid_price;
    item.ask_price = ask_price;
    item.bid_qty = bid_qty;
    item.ask_qty = ask_qty;
    item.reason = reason;
    return item;
  endfunction

  // Mass quote from cases, expected outcome from the account's mode
  function automatic ptr_expect send_cases(ptr_env env, int unsigned session, int unsigned account,
                                           quote_case_t cases[$], bit keep_gaps = 0);
    ptr_msg msg = env.engine.mass_quote(session, account);
    bit any_rejected = 0;
    ptr_expect item;
    foreach (cases[i]) begin
      msg.add_quote(cases[i].instrument, cases[i].bid_price, cases[i].ask_price, cases[i].bid_qty,
                    cases[i].ask_qty);
      if (cases[i].reason != 0) any_rejected = 1;
    end
    env.engine.send(msg, keep_gaps);
    if (!any_rejected) item = expect_msg(msg, OutPass);
    else if (env.mode_of[account] == ModeReject) item = expect_msg(msg, OutDropped, ReasonEntry);
    else item = expect_msg(msg, OutNeutralized, ReasonNone);
    foreach (cases[i]) item.entry_reasons.push_back(cases[i].reason);
    return item;
  endfunction

  // Compare what left the gate with the test's expectations
  function automatic void check_expectations(ptr_env env);
    foreach (expectations[i]) begin
      ptr_expect item = expectations[i];
      ptr_msg msg = item.msg;
      word_t header = msg.header();
      ptr_rx_msg out = env.egress.find(header, 1);
      ptr_rx_msg notice = (item.outcome == OutPass) ? null : env.notices.find(header);
      string tag = $sformatf(
          "message type %0d session %0d sequence %0d account %0d",
          msg.msg_type,
          msg.session,
          msg.seq_num,
          msg.account
      );
      if (out != null) out.matched = 1;
      if (notice != null) notice.matched = 1;

      case (item.outcome)
        OutPass: begin
          env.check(out != null && !out.aborted, {tag, " should leave whole"});
          if (out != null)
            for (int p = 0; p < msg.positions(); p++) begin
              env.check(out.word(p) == ((p == 0) ? header : msg.entries[p-1]), $sformatf(
                        "%s position %0d changed on egress", tag, p));
            end
        end
        OutNeutralized: begin
          env.check(out != null && !out.aborted, {tag, " should leave neutralized"});
          if (out != null)
            for (int p = 1; p < msg.positions(); p++) begin
              word_t want = msg.entries[p-1];
              if (item.entry_reasons.size() > p - 1 && item.entry_reasons[p-1] > 0)
                want[127:96] = '0;
              if (item.entry_reasons.size() <= p - 1 || item.entry_reasons[p-1] >= 0)
                env.check(
                    out.word(p) == want, $sformatf(
                    "%s entry %0d on egress: %032h, expected %032h", tag, p - 1, out.word(p), want
                    ));
            end
          env.check(notice != null, {tag, " should have a notice"});
          if (notice != null) env.check(notice.notice_flags() [0], {tag, " notice lacks bit 0"});
        end
        OutDropped: begin
          env.check(out == null, {tag, " should not reach egress"});
          env.check(notice != null, {tag, " should have a notice"});
          if (notice != null) env.check(notice.notice_flags() [1], {tag, " notice lacks bit 1"});
        end
        OutAborted: begin
          env.check(out != null && out.aborted, {tag, " should leave aborted"});
          if (out != null && item.abort_beat >= 0)
            env.check(out.beats.size() == item.abort_beat + 1, $sformatf(
                      "%s aborted after %0d beats, expected %0d",
                      tag,
                      out.beats.size(),
                      item.abort_beat + 1
                      ));
          env.check(notice != null, {tag, " should have a notice"});
          if (notice != null) env.check(notice.notice_flags() [2], {tag, " notice lacks bit 2"});
        end
        default: ;
      endcase

      if (notice != null && item.reason >= 0)
        env.check(notice.reason() == item.reason, $sformatf(
                  "%s notice reason 0x%02h, expected 0x%02h", tag, notice.reason(), item.reason));
      if (notice != null)
        foreach (item.entry_reasons[j]) begin
          if (item.entry_reasons[j] >= 0) begin
            int unsigned seen = notice.entry_reason(j);
            env.check(
                seen == item.entry_reasons[j], $sformatf(
                "%s entry %0d reason 0x%02h, expected 0x%02h", tag, j, seen, item.entry_reasons[j]
                ));
            env.check(notice.entry_rejected(j) == (item.entry_reasons[j] != 0), $sformatf(
                      "%s entry %0d bitmap bit wrong", tag, j));
          end
        end
    end
    // Notices that no expectation took
    foreach (expectations[i]) begin
      ptr_rx_msg notice = env.notices.find(expectations[i].msg.header());
      if (notice != null) begin
        notice.matched = 1;
        env.check(0, $sformatf(
                  "unexpected notice for message type %0d session %0d sequence %0d",
                  expectations[i].msg.msg_type,
                  expectations[i].msg.session,
                  expectations[i].msg.seq_num
                  ));
      end
    end
    expectations.delete();
  endfunction

  task automatic finish_checks(ptr_env env);
    env.drain();
    check_expectations(env);
  endtask

  task automatic need_build(bit large_build);
    if ((LaneCount > 1) != large_build)
      $fatal(1, "this test is written for the %s build only", large_build ? "large" : "small");
  endtask

  task automatic read_expect(ptr_env env, bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    env.host.read(addr, value);
    env.check(value == want, $sformatf("%s reads %0d, expected %0d", what, value, want));
  endtask

  // Entries that pass against instruments 0 to 15 of the default bring-up, never locked
  function automatic void add_valid_quotes(ptr_msg msg, int entries);
    repeat (entries) begin
      int bid = 1000 - $urandom_range(100);
      int ask = bid + $urandom_range(100, 1);
      msg.add_quote($urandom_range(15), bid, ask, $urandom_range(1000), $urandom_range(1000));
    end
  endfunction

  // Entries with a few collar, quantity and instrument rejections
  function automatic void add_mixed_quotes(ptr_msg msg, int entries, int bad_percent);
    repeat (entries) begin
      int bid = 1000 - $urandom_range(100);
      int ask = bid + $urandom_range(100);
      int unsigned instrument = $urandom_range(15);
      int unsigned bid_qty = $urandom_range(1000);
      if (ask > 1100) ask = 1100;
      if ($urandom_range(99) < bad_percent)
        case ($urandom_range(
            3
        ))
          0: bid = 880;
          1: bid_qty = 1001;
          2: instrument = 100 + $urandom_range(50);
          default: ask = bid - 1;
        endcase
      msg.add_quote(instrument, bid, ask, bid_qty, $urandom_range(1000));
    end
  endfunction

  // Random client ids spread the orders over every open-order set, so no bank's write queue
  // fills and holds the ingress
  bit used_clients[int unsigned];
  int unsigned recent_clients[$];

  function automatic int unsigned fresh_client();
    int unsigned client;
    do client = $urandom(); while (used_clients.exists(client));
    used_clients[client] = 1'b1;
    recent_clients.push_back(client);
    if (recent_clients.size() > 4) void'(recent_clients.pop_front());
    return client;
  endfunction

  // One of the last few new orders' ids, or a fresh one when there is none
  function automatic int unsigned recent_client();
    if (recent_clients.size() == 0) return fresh_client();
    return recent_clients[$urandom_range(recent_clients.size()-1)];
  endfunction

  function automatic void random_message(ptr_env env, int unsigned account, int bad_percent,
                                         int max_entries);
    int unsigned session = $urandom_range(SessionCount - 1);
    int unsigned pick = $urandom_range(9);
    ptr_msg msg;
    if (pick < 6) begin
      msg = env.engine.mass_quote(session, account);
      add_mixed_quotes(msg, $urandom_range(max_entries, 1), bad_percent);
    end else if (pick < 8) begin
      msg = env.engine.new_order(
          session,
          account,
          fresh_client(),
          $urandom_range(
              15
          ),
          950 + $urandom_range(
              100
          ),
          $urandom_range(
              50, 1
          ),
          $urandom_range(
              1)
      );
    end else if (pick < 9) begin
      msg = env.engine.cancel(session, account, recent_client());
    end else begin
      msg = env.engine.mass_cancel(session, account);
    end
    env.engine.send(msg);
  endfunction

  // Traffic in which every message passes
  function automatic void valid_message(ptr_env env, int unsigned account, int max_entries);
    int unsigned session = $urandom_range(SessionCount - 1);
    ptr_msg msg;
    if ($urandom_range(3) != 0) begin
      msg = env.engine.mass_quote(session, account);
      add_valid_quotes(msg, $urandom_range(max_entries, 1));
    end else begin
      msg = env.engine.new_order(
          session,
          account,
          fresh_client(),
          $urandom_range(
              15
          ),
          950 + $urandom_range(
              100
          ),
          $urandom_range(
              50, 1
          ),
          $urandom_range(
              1)
      );
    end
    env.engine.send(msg);
  endfunction

  // Mass quotes, single orders, a cancel and a mass cancel in one mode
  task automatic basic_flow(ptr_env env, int unsigned account);
    bit reject = (env.mode_of[account] == ModeReject);
    quote_case_t cases[$];
    ptr_msg msg;
    ptr_expect item;
    int unsigned client = 70 + account * 10;

    env.engine.set_gaps(3, 5);
    cases = '{
        quote_case(0, 990, 1010, 10, 10, 0),
        quote_case(1, 995, 1000, 20, 0, 0),
        quote_case(2, 900, 1100, 0, 5, 0)
    };
    void'(send_cases(env, 0, account, cases));
    cases = '{
        quote_case(3, 990, 1010, 10, 10, 0),
        quote_case(4, 850, 1010, 10, 10, ReasonCollar),
        quote_case(5, 990, 1010, 10, 10, 0),
        quote_case(6, 990, 1010, 1500, 10, ReasonQuantity),
        quote_case(7, 990, 1010, 10, 10, 0)
    };
    void'(send_cases(env, 0, account, cases));

    // A reject-mode drop fences the account for a while
    if (reject) env.drain();

    msg = env.engine.new_order(0, account, client, 8, 1000, 5, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));

    msg = env.engine.new_order(0, account, client + 1, 8, 1000, 5000, 1);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, reject ? ReasonEntry : ReasonNone);
    item.entry_reasons.push_back(ReasonQuantity);
    if (reject) env.drain();

    msg = env.engine.replace(0, account, client, 8, 1001, 3, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));

    msg = env.engine.cancel(0, account, client);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));

    msg = env.engine.cancel(0, account, client + 5);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonUnknownId));
    if (reject) env.drain();

    msg = env.engine.mass_cancel(0, account);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));

    // Same again on the other sessions, back to back
    env.engine.set_full_load();
    for (int s = 1; s < SessionCount; s++) begin
      cases = '{quote_case(9, 990, 1010, 10, 10, 0), quote_case(10, 990, 1010, 10, 10, 0)};
      void'(send_cases(env, s, account, cases));
      msg = env.engine.mass_cancel(s, account);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
    end
    finish_checks(env);
  endtask

  task automatic test_neutralize_basic(ptr_env env);
    env.bring_up();
    basic_flow(env, 0);
  endtask

  task automatic test_reject_basic(ptr_env env);
    env.bring_up();
    basic_flow(env, 2);
  endtask

  // Every entry check, at and one past each edge
  task automatic test_lane_checks(ptr_env env);
    quote_case_t cases[$];
    ptr_msg msg;
    ptr_expect item;

    env.bring_up();
    env.host.cfg_instr(1, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b1);
    env.host.cfg_instr(3, 300, 100, 1, 1000, 64'd1_000_000_000, 0, 1'b0);
    env.host.cfg_instr(4, 1000, 100, 1, 1000, 64'd1_000_000_000, 1, 1'b0);
    env.host.cfg_instr(5, 1000, 100, 3, 1000, 64'd30_000, 3, 1'b0);
    env.host.cfg_instr(6, 1000, 100, 1, 1000, 64'd1_000_000_000, 2, 1'b0);
    env.host.cfg_instr(7, -300, 100, 1, 1000, 64'd1_000_000_000, 0, 1'b0);
    env.host.cfg_instr(8, 1000, 100, 1, 1000, 64'd10_000, 3, 1'b0);
    env.host.cfg_instr(9, 1000, 100, 1, 1000, 64'd9_999, 3, 1'b0);
    env.host.cfg_instr(10, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b0);
    env.engine.set_gaps(2, 4);

    cases = '{
        quote_case(0, 990, 1010, 10, 10, 0),
        quote_case(InstrumentCount, 990, 1010, 10, 10, ReasonInstrument),
        quote_case(32'hffff_ffff, 990, 1010, 10, 10, ReasonInstrument),
        quote_case(40, 990, 1010, 10, 10, ReasonInstrument),
        quote_case(10, 990, 1010, 10, 10, ReasonInstrument),
        quote_case(1, 990, 1010, 10, 10, ReasonRestricted),
        quote_case(1, 1010, 990, 10, 10, ReasonRestricted),
        quote_case(0, 1010, 990, 10, 10, ReasonCrossed),
        quote_case(0, 1001, 1000, 2000, 10, ReasonCrossed),
        quote_case(0, 1000, 1000, 10, 10, 0),
        quote_case(0, 1010, 990, 10, 0, 0),
        quote_case(0, 1010, 990, 0, 10, 0),
        quote_case(0, 990, 1010, 1000, 1000, 0),
        quote_case(0, 990, 1010, 1001, 10, ReasonQuantity),
        quote_case(0, 990, 1010, 10, 1001, ReasonQuantity),
        quote_case(0, 850, 1010, 1001, 10, ReasonQuantity),
        quote_case(0, 900, 1100, 10, 10, 0),
        quote_case(0, 899, 1010, 10, 10, ReasonCollar),
        quote_case(0, 990, 1101, 10, 10, ReasonCollar),
        quote_case(0, 899, 1010, 0, 10, 0),
        quote_case(0, 990, 1101, 10, 0, 0),
        quote_case(0, 32'sh8000_0000, 1010, 10, 10, ReasonCollar),
        quote_case(7, 32'sh8000_0000, -300, 10, 10, ReasonCollar),
        quote_case(3, 299, 301, 10, 0, 0),
        quote_case(3, 300, 302, 10, 10, 0),
        quote_case(3, 290, 301, 10, 10, ReasonTick),
        quote_case(3, 290, 401, 10, 10, ReasonCollar),
        quote_case(4, 998, 1004, 10, 10, 0),
        quote_case(4, 999, 1004, 10, 10, ReasonTick),
        quote_case(4, 998, 1002, 10, 10, ReasonTick),
        quote_case(4, 996, 1000, 10, 10, 0),
        quote_case(6, 992, 1008, 10, 10, 0),
        quote_case(6, 993, 1008, 10, 10, ReasonTick),
        quote_case(7, -302, -300, 10, 10, 0),
        quote_case(7, -301, -298, 10, 10, ReasonTick),
        quote_case(7, -299, -298, 10, 10, 0),
        quote_case(5, 1000, 0, 10, 0, 0),
        quote_case(5, 1000, 0, 11, 0, ReasonNotional),
        quote_case(8, 1000, 1000, 10, 10, 0),
        quote_case(8, 990, 1000, 10, 10, 0),
        quote_case(9, 1000, 1010, 10, 0, ReasonNotional),
        quote_case(9, 990, 1000, 10, 10, ReasonNotional),
        quote_case(9, 990, 1001, 10, 9, 0)
    };
    void'(send_cases(env, 0, 0, cases));
    void'(send_cases(env, 1 % SessionCount, 2, cases));

    // Single orders take the same checks
    msg = env.engine.new_order(0, 0, 500, 1, 1000, 5, 0);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonNone);
    item.entry_reasons.push_back(ReasonRestricted);
    msg = env.engine.new_order(0, 0, 501, 0, 1101, 5, 1);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonNone);
    item.entry_reasons.push_back(ReasonCollar);
    msg = env.engine.new_order(0, 0, 502, 0, 1100, 1000, 1);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    msg = env.engine.new_order(0, 0, 503, 9, 1000, 10, 0);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonNone);
    item.entry_reasons.push_back(ReasonNotional);
    finish_checks(env);
  endtask

  task automatic test_locked_quotes(ptr_env env);
    quote_case_t cases [$];
    quote_case_t locked[$];
    env.bring_up();
    cases = '{
        quote_case(0, 1000, 1000, 10, 10, 0),
        quote_case(0, 1000, 1000, 0, 10, 0),
        quote_case(0, 1001, 1000, 10, 10, ReasonCrossed)
    };
    locked = '{
        quote_case(0, 1000, 1000, 10, 10, ReasonLocked),
        quote_case(0, 1000, 1000, 0, 10, 0),
        quote_case(0, 1000, 1000, 10, 0, 0),
        quote_case(0, 1001, 1000, 10, 10, ReasonCrossed),
        quote_case(1, 1000, 1000, 1001, 10, ReasonLocked)
    };
    void'(send_cases(env, 0, 0, cases));
    void'(send_cases(env, 0, 2, cases));
    env.drain();
    env.host.set_control(1'b1);
    env.cycles(4);
    void'(send_cases(env, 0, 0, locked));
    void'(send_cases(env, 0, 2, locked));
    env.drain();
    env.host.set_control(1'b0);
    env.cycles(4);
    void'(send_cases(env, 0, 0, cases));
    finish_checks(env);
  endtask

  // An instrument update committed while a 256-entry message is open
  task automatic test_update_during_long(ptr_env env);
    bit [31:0] words[8];
    ptr_msg long_msg;
    ptr_msg next_msg;
    ptr_expect item;

    env.bring_up();
    env.engine.set_full_load();
    long_msg = env.engine.mass_quote(0, 0);
    repeat (256) long_msg.add_quote(0, 990, 1010, 10, 10);
    next_msg = env.engine.mass_quote(0, 0);
    repeat (3) next_msg.add_quote(0, 990, 1010, 10, 10);

    env.host.instr_words(words, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b1, 1'b1);
    env.host.stage(0, words, 6);
    env.engine.send(long_msg);
    env.engine.send(next_msg);
    env.engine.wait_accepted(long_msg, 2);
    env.host.commit_staged(KindInstrument);
    env.check(long_msg.beats_accepted < long_msg.beat_count(),
              "the commit did not land while the long message was open");

    void'(expect_msg(long_msg, OutPass));
    item = expect_msg(next_msg, OutNeutralized, ReasonNone);
    repeat (3) item.entry_reasons.push_back(ReasonRestricted);
    finish_checks(env);
  endtask

  // Updates against back-to-back one-beat mass quotes
  task automatic test_updates_back_to_back_quotes(ptr_env env);
    bit [31:0] words[8];
    bit traffic_done;
    int applied_before;
    bit [31:0] applied;

    need_build(1'b1);
    env.bring_up(8);
    env.engine.set_full_load();
    env.host.read(RegUpdatesApplied, applied);
    applied_before   = applied;
    env.host.commits = 0;
    for (int i = 0; i < 400; i++) begin
      ptr_msg msg = env.engine.mass_quote(i % SessionCount, i % 2);
      repeat (3) msg.add_quote($urandom_range(7), 905, 1095, 10, 10);
      env.engine.send(msg);
    end
    fork
      begin
        env.engine.wait_idle();
        traffic_done = 1;
      end
      // Four commits behind seven staging writes, each applied at the next message boundary
      while (!traffic_done) begin
        int unsigned instrument = $urandom_range(7);
        env.host.instr_words(words, 1000, ($urandom_range(1) != 0) ? 90 : 100, 1, 1000,
                             64'd1_000_000_000, 3, 1'b0, 1'b1);
        env.host.stage(instrument, words, 6);
        repeat (4) env.host.commit_staged(KindInstrument, 1'b0);
      end
    join
    env.drain();
    env.check(env.host.commit_refusals == 0, $sformatf(
              "%0d commits refused", env.host.commit_refusals));
    env.cycles(8);
    read_expect(env, RegUpdatesApplied, applied_before + env.host.commits, "UPDATES_APPLIED");
  endtask

  // Valid traffic under random egress ready: the byte stream must come out unchanged
  task automatic test_egress_backpressure(ptr_env env);
    int kept_index;
    bit traffic_done;
    env.bring_up();
    env.engine.set_gaps(1, 3);
    env.egress.ready_percent = 40;
    env.ready_rule = 1;
    for (int i = 0; i < 200; i++) begin
      int unsigned account = (i % 3 == 0) ? 2 : 0;
      ptr_msg msg;
      if (i % 5 == 4)
        msg = env.engine.new_order(i % SessionCount, account, 2000 + i, i % 16, 1000, 5, i % 2);
      else if (i % 11 == 10) msg = env.engine.mass_cancel(i % SessionCount, account);
      else begin
        msg = env.engine.mass_quote(i % SessionCount, account);
        add_valid_quotes(msg, $urandom_range(24, 1));
      end
      env.engine.send(msg);
      if (i == 100) env.engine.set_full_load();
    end
    fork
      begin
        env.engine.wait_idle();
        traffic_done = 1;
      end
      while (!traffic_done) begin
        env.cycles(100);
        env.egress.ready_percent = $urandom_range(90, 10);
      end
    join
    env.egress.ready_percent = 100;
    env.drain();
    env.check(env.egress.aborted.size() == 0, "aborted messages on egress");
    env.check(env.egress.kept.size() == env.engine.sent.size(), $sformatf(
              "%0d messages left, %0d sent", env.egress.kept.size(), env.engine.sent.size()));
    kept_index = 0;
    foreach (env.engine.sent[i]) begin
      ptr_msg msg = env.engine.sent[i];
      if (kept_index >= env.egress.kept.size()) break;
      for (int p = 0; p < msg.positions(); p++) begin
        env.check(env.egress.kept[kept_index].word(p
                  ) == ((p == 0) ? msg.header() : msg.entries[p-1]), $sformatf(
                  "message %0d position %0d differs on egress", i, p));
      end
      kept_index++;
    end
  endtask

  // Framing errors on both sides of the drop-or-abort boundary
  function automatic ptr_msg framed(ptr_env env, int unsigned account, int beats, frame_e frame,
                                    int frame_beat);
    ptr_msg msg = env.engine.mass_quote(0, account);
    add_valid_quotes(msg, beats * LaneCount - 1);
    msg.frame = frame;
    msg.frame_beat = frame_beat;
    msg.extra_beats = 2;
    msg.gap_before = 3;
    msg.gap_inside = 0;
    return msg;
  endfunction

  task automatic test_framing_errors(ptr_env env);
    int errors_sent;
    int boundary = int'(LatencyL) - 6;
    bit fence_open;
    ptr_msg first;
    ptr_msg fenced;
    ptr_msg probe;
    env.bring_up();
    foreach (env.mode_of[account]) begin
      if (account != 0 && account != 2) continue;
      for (int kind = 0; kind < 3; kind++) begin
        int error_beats[$] = '{0, 1, boundary, boundary + 1, boundary + 3};
        foreach (error_beats[k]) begin
          int b = error_beats[k];
          int beats = (kind == 1) ? b + 1 : b + 3;
          frame_e frame = (kind == 0) ? FrameShort : (kind == 1) ? FrameLong : FrameKeep;
          ptr_msg msg = framed(env, account, beats, frame, b);
          ptr_msg good = env.engine.mass_quote(0, account);
          ptr_expect item;
          if (kind == 1 && b == 0) begin
            msg = env.engine.mass_cancel(0, account);
            msg.frame = FrameLong;
            msg.extra_beats = 1;
            msg.gap_before = 3;
          end
          // Start clear of the fence that the previous framing error set
          if (fence_open) msg.gap_before = 40;
          env.engine.send(msg, 1);
          errors_sent++;
          add_valid_quotes(good, 2);
          env.engine.send(good);

          // An error after the first beat of a mass quote fences the account, dropped or aborted
          fence_open = b > 0;
          if (account == 0 && b > boundary) begin
            item = expect_msg(msg, OutAborted, ReasonLength);
            item.abort_beat = b;
          end else begin
            void'(expect_msg(msg, OutDropped, ReasonLength));
          end
          if (fence_open) void'(expect_msg(good, OutDropped, ReasonFence));
          else void'(expect_msg(good, OutPass));
        end
      end
    end

    // A fenced message keeps FENCE over its own framing error and sets no fence. Counted from the
    // first message's first beat, its fence ends at edge 25 (small) or 26 (large), a fence of the
    // second would end at 30 or 31, and the mass cancel starts at 29.
    first = framed(env, 0, 4, FrameShort, 1);
    fenced = framed(env, 0, 4, FrameShort, 1);
    probe = env.engine.mass_cancel(0, 0);
    first.gap_before = 40;
    fenced.gap_before = 3;
    probe.gap_before = 22;
    env.engine.send(first, 1);
    env.engine.send(fenced, 1);
    env.engine.send(probe, 1);
    errors_sent += 2;
    void'(expect_msg(first, OutDropped, ReasonLength));
    void'(expect_msg(fenced, OutDropped, ReasonFence));
    void'(expect_msg(probe, OutPass));
    finish_checks(env);
    env.check(
        fenced.first_edge == first.first_edge + 5 && probe.first_edge == first.first_edge + 29,
        $sformatf(
        "fence probe started at %0d and %0d edges after the first message",
        fenced.first_edge - first.first_edge,
        probe.first_edge - first.first_edge
        ));
    read_expect(env, RegFramingErrors, errors_sent, "FRAMING_ERRORS");
  endtask

  // Session enable, sequence gaps, duplicates and resync
  function automatic ptr_msg seq_msg(ptr_env env, int unsigned session, int unsigned seq_num,
                                     int unsigned account = 0);
    ptr_msg msg = env.engine.mass_cancel(session, account);
    msg.seq_num   = seq_num;
    msg.seq_fixed = 1;
    env.engine.send(msg);
    return msg;
  endfunction

  task automatic test_session_sequence(ptr_env env);
    ptr_msg msg;
    env.bring_up();
    env.host.enable_sessions(1);
    env.cycles(4);
    env.engine.set_gaps(0, 3);

    void'(expect_msg(seq_msg(env, 0, 100), OutPass));
    void'(expect_msg(seq_msg(env, 0, 101), OutPass));
    void'(expect_msg(seq_msg(env, 0, 103), OutDropped, ReasonSequence));
    void'(expect_msg(seq_msg(env, 0, 104), OutPass));
    void'(expect_msg(seq_msg(env, 0, 104), OutDropped, ReasonSequence));
    void'(expect_msg(seq_msg(env, 0, 102), OutDropped, ReasonSequence));
    void'(expect_msg(seq_msg(env, 0, 105), OutPass));
    void'(expect_msg(seq_msg(env, 1, 1), OutDropped, ReasonSession));
    void'(expect_msg(seq_msg(env, SessionCount, 1), OutDropped, ReasonSession));
    void'(expect_msg(seq_msg(env, 255, 1), OutDropped, ReasonSession));

    // Bad type leaves the sequence alone, a bad count moves it
    msg = env.engine.mass_cancel(0, 0);
    msg.msg_type = 7;
    msg.seq_num = 106;
    msg.seq_fixed = 1;
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonType));
    msg = env.engine.mass_cancel(0, 0);
    msg.msg_type = 0;
    msg.seq_num = 106;
    msg.seq_fixed = 1;
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonType));
    void'(expect_msg(seq_msg(env, 0, 106), OutPass));
    msg = env.engine.cancel(0, 0, 9);
    msg.seq_num = 107;
    msg.seq_fixed = 1;
    msg.count_fixed = 1;
    msg.count = 1;
    msg.add_order(0, 1000, 1, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonLength));
    void'(expect_msg(seq_msg(env, 0, 108), OutPass));
    msg = env.engine.mass_quote(0, 0);
    msg.seq_num = 109;
    msg.seq_fixed = 1;
    env.engine.send(msg);
    void'(expect_msg(msg, OutDropped, ReasonLength));
    void'(expect_msg(seq_msg(env, 0, 110, 60), OutDropped, ReasonAccount));
    void'(expect_msg(seq_msg(env, 0, 111, AccountCount), OutDropped, ReasonAccount));
    void'(expect_msg(seq_msg(env, 0, 112), OutPass));
    env.drain();

    // Resync, then wrap-around
    env.host.write(RegSeqResync, 1);
    env.cycles(4);
    void'(expect_msg(seq_msg(env, 0, 5000), OutPass));
    void'(expect_msg(seq_msg(env, 0, 5001), OutPass));
    void'(expect_msg(seq_msg(env, 0, 4999), OutDropped, ReasonSequence));
    env.drain();
    env.host.write(RegSeqResync, 1);
    env.cycles(4);
    void'(expect_msg(seq_msg(env, 0, 32'hffff_fffe), OutPass));
    void'(expect_msg(seq_msg(env, 0, 32'hffff_ffff), OutPass));
    void'(expect_msg(seq_msg(env, 0, 0), OutPass));
    void'(expect_msg(seq_msg(env, 0, 32'h7fff_ffff), OutDropped, ReasonSequence));
    void'(expect_msg(seq_msg(env, 0, 32'h8000_0000), OutPass));
    void'(expect_msg(seq_msg(env, 0, 1), OutDropped, ReasonSequence));
    void'(expect_msg(seq_msg(env, 0, 32'h8000_0001), OutPass));
    env.drain();

    // The other session on its own
    env.host.enable_sessions((1 << SessionCount) - 1);
    env.cycles(4);
    void'(expect_msg(seq_msg(env, 1, 7), OutPass));
    void'(expect_msg(seq_msg(env, 1, 8), OutPass));
    void'(expect_msg(seq_msg(env, 0, 32'h8000_0002), OutPass));
    finish_checks(env);
  endtask

  // Reset in mid-traffic, then a register access and a beat in the first cycle after it
  task automatic test_reset_mid_traffic(ptr_env env);
    ptr_msg msg;
    bit [31:0] value;
    bit [1:0] resp;
    bit [31:0] id_value;
    bit [31:0] status;

    env.bring_up();
    env.engine.set_gaps(1, 2);
    for (int i = 0; i < 60; i++) valid_message(env, i % 4, 12);
    env.cycles(150 + $urandom_range(50));
    env.reset(3);
    expectations.delete();
    msg = env.engine.mass_cancel(0, 0);
    msg.gap_before = 0;
    env.engine.send(msg, 1);
    fork
      env.host.reg_read(RegId, id_value, resp);
      env.host.reg_write(RegControl, 1, resp);
    join
    env.check(id_value == IdValue, $sformatf("ID read after reset gave 0x%08h", id_value));
    env.check(resp == 2'b00, "CONTROL write after reset refused");
    env.host.read(RegStatus, status);
    env.check(!status[0], "STATUS.init_done already high right after reset");
    env.host.read(RegControl, value);
    env.check(value == 1, "CONTROL does not hold the write made after reset");
    env.wait_init();
    void'(expect_msg(msg, OutDropped, ReasonSession));
    env.drain();
    check_expectations(env);

    // The gate works normally again
    env.host.enable_sessions((1 << SessionCount) - 1);
    env.default_tick_classes();
    for (int i = 0; i < 16; i++) begin
      env.host.cfg_instr(i, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
    end
    for (int a = 0; a < 4; a++) begin
      env.cfg_acct(a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff,
                   (a >= 2) ? ModeReject : ModeNeutralize);
    end
    env.cycles(8);
    for (int i = 0; i < 40; i++) valid_message(env, i % 4, 12);
    env.drain();
  endtask

  // Commits accepted during init are applied after it
  task automatic test_commit_after_reset(ptr_env env);
    bit [31:0] words[8];
    bit [31:0] status;
    quote_case_t cases[$];

    env.bring_up();
    env.reset(3);
    env.host.commit_staged(KindInstrument);
    env.host.instr_words(words, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0, 1'b1);
    env.host.commit(KindInstrument, 20, words, 6);
    env.cfg_acct(5, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.host.read(RegStatus, status);
    env.check(!status[0], "init already done, the commits did not land during init");
    env.check(status[11:8] == 3, $sformatf(
              "update queue level %0d during init, expected 3", status[11:8]));
    env.wait_init();
    env.host.enable_sessions((1 << SessionCount) - 1);
    env.cycles(4);
    read_expect(env, RegUpdatesApplied, 3, "UPDATES_APPLIED");
    cases = '{
        quote_case(20, 990, 1010, 10, 10, 0),
        quote_case(21, 990, 1010, 10, 10, ReasonInstrument)
    };
    void'(send_cases(env, 0, 5, cases));
    finish_checks(env);
  endtask

  // One-beat reject-mode message behind a long one
  task automatic test_reject_queue_behind_long(ptr_env env);
    ptr_msg long_msg;
    ptr_msg short_msg;
    ptr_msg alone;
    ptr_rx_msg long_out;
    ptr_rx_msg short_out;

    env.bring_up();
    env.engine.set_full_load();
    long_msg = env.engine.mass_quote(0, 2);
    add_valid_quotes(long_msg, 256);
    short_msg = env.engine.mass_cancel(0, 2);
    env.engine.send(long_msg);
    env.engine.send(short_msg);
    env.drain();
    long_out  = env.egress.find(long_msg.header());
    short_out = env.egress.find(short_msg.header());
    env.check(long_out != null && short_out != null, "a message is missing on egress");
    if (long_out != null && short_out != null) begin
      env.check(long_out.first_edge == long_msg.last_edge + LatencyM, $sformatf(
                "long message left %0d edges after its last beat",
                long_out.first_edge - long_msg.last_edge
                ));
      env.check(short_out.first_edge == long_out.last_edge + 1, $sformatf(
                "short message left at %0d, long one ended at %0d",
                short_out.first_edge,
                long_out.last_edge
                ));
    end

    env.cycles(50);
    alone = env.engine.mass_cancel(0, 3);
    env.engine.send(alone);
    env.drain();
    short_out = env.egress.find(alone.header());
    env.check(short_out != null && short_out.first_edge == alone.last_edge + LatencyM,
              "M not exact for a one-beat message on a free egress");
    env.check(env.m_samples >= 2 && env.m_wrong == 0, "M samples missing or wrong");
  endtask

  // Random mixed traffic at full load with egress ready high
  task automatic test_latency_full_load(ptr_env env);
    env.bring_up();
    env.engine.set_full_load();
    for (int i = 0; i < 400; i++) random_message(env, $urandom_range(3), 3, 8);
    env.drain();
    env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
    env.check(env.l_samples > 50 && env.l_wrong == 0, "L samples missing or wrong");
    env.check(env.m_wrong == 0, "M wrong");
  endtask

  // Every entry of 256-entry mass quotes on one slot, at full load
  task automatic test_mq_hot_instrument(ptr_env env);
    env.bring_up();
    env.engine.set_full_load();
    for (int m = 0; m < 6; m++) begin
      ptr_msg msg = env.engine.mass_quote(0, (m < 4) ? 0 : m - 2);
      for (int j = 0; j < 256; j++) begin
        int bid = 1000 - $urandom_range(105);
        msg.add_quote(3, bid, bid + $urandom_range(20), $urandom_range(1000), $urandom_range(1000));
      end
      env.engine.send(msg);
    end
    env.drain();
    env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
    env.check(env.l_wrong == 0 && env.m_wrong == 0, "latency wrong");
  endtask

  // Long random run: gaps, modes, limits, updates, egress ready and reports
  task automatic test_random_traffic(ptr_env env);
    bit traffic_done;
    int observed;
    env.bring_up(32);
    for (int a = 0; a < 8; a++) begin
      env.cfg_acct(a, 64'(20_000 + $urandom_range(2_000_000)), 500 + $urandom_range(5000),
                   500 + $urandom_range(5000), 1'($urandom_range(1)));
    end
    env.host.write(RegAuditBaseLow, 32'h0010_0000);
    env.host.write(RegAuditBaseHigh, 0);
    env.host.write(RegAuditSize, 32'h0010_0000);
    env.host.write(RegAuditControl, 1);
    env.dma.ready_percent = 60;
    env.engine.set_gaps(2, 6);
    env.egress.ready_percent  = 70;
    env.notices.ready_percent = 80;
    for (int i = 0; i < 1500; i++) begin
      random_message(env, $urandom_range(7), 8, 40);
      if (i % 300 == 299) env.engine.set_gaps($urandom_range(3), $urandom_range(8));
    end
    fork
      begin
        env.engine.wait_idle();
        traffic_done = 1;
      end
      while (!traffic_done) begin
        env.cycles(150 + $urandom_range(150));
        env.host.cfg_instr($urandom_range(15), 1000, 60 + $urandom_range(60), 1 + $urandom_range(3),
                           1000, 64'(1_000_000 + $urandom_range(5_000_000)), $urandom_range(3),
                           $urandom_range(19) == 0);
      end
      while (!traffic_done) begin
        env.cycles(40);
        while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
        env.exchange.random_activity(2);
        env.exchange.random_order_activity(1);
        if ($urandom_range(15) == 0) env.exchange.malformed(ShapeBadKeep);
        env.egress.ready_percent = $urandom_range(100, 30);
      end
    join
    env.egress.ready_percent  = 100;
    env.notices.ready_percent = 100;
    env.cycles(200);
    env.drain();
    for (int waited = 0; waited < 20000 && !env.exchange.idle(); waited++) env.cycles(1);
    env.check(env.exchange.idle(), "execution reports still waiting for the report port");
    env.check(env.dma.records_beats > 0, "no audit record reached host memory");
  endtask

  // Exposure cases: slots and headroom
  task automatic exposure_setup(ptr_env env);
    env.bring_up();
    for (int i = 30; i < 34; i++) env.host.cfg_instr(i, 10, 5, 1, 1000, 64'd1 << 40, 3, 1'b0);
  endtask

  task automatic test_same_instrument_twice(ptr_env env);
    quote_case_t cases[$];
    exposure_setup(env);
    env.cfg_acct(4, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.cfg_acct(5, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
    env.cfg_acct(6, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.cfg_acct(7, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
    env.cycles(8);
    env.engine.set_gaps(0, 40);

    // Header and both entries share the first beat in the large build
    cases = '{quote_case(30, 10, 0, 15, 0, ReasonGross), quote_case(30, 10, 0, 10, 0, 0)};
    void'(send_cases(env, 0, 4, cases));
    cases = '{quote_case(30, 16, 0, 6, 0, ReasonCollar), quote_case(30, 10, 0, 6, 0, 0)};
    void'(send_cases(env, 0, 6, cases));
    cases = '{quote_case(30, 10, 0, 6, 0, 0), quote_case(30, 10, 0, 10, 0, 0)};
    void'(send_cases(env, 0, 5, cases));
    cases = '{quote_case(31, 10, 0, 15, 0, ReasonGross), quote_case(31, 10, 0, 10, 0, 0)};
    void'(send_cases(env, 0, 7, cases));
    finish_checks(env);
  endtask

  task automatic test_shared_slots_headroom_edge(ptr_env env);
    quote_case_t cases[$];
    exposure_setup(env);
    env.cfg_acct(8, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.cfg_acct(9, 100, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.cycles(8);
    env.engine.set_full_load();

    // S = 31, T = 32; beat boundaries after entries 2, 6 and 10 in the large build
    cases = '{
        quote_case(33, 10, 10, 0, 0, 0),
        quote_case(33, 10, 10, 0, 0, 0),
        quote_case(31, 10, 0, 10, 0, 0),
        quote_case(32, 10, 0, 8, 0, ReasonGross),
        quote_case(31, 10, 0, 10, 0, 0),
        quote_case(31, 10, 0, 5, 0, 0),
        quote_case(32, 10, 0, 5, 0, 0),
        quote_case(32, 10, 0, 6, 0, ReasonGross),
        quote_case(31, 10, 0, 4, 0, 0),
        quote_case(32, 10, 0, 6, 0, 0),
        quote_case(31, 10, 0, 5, 0, ReasonGross),
        quote_case(32, 10, 0, 10, 0, 0)
    };
    void'(send_cases(env, 0, 8, cases));

    // The same meeting across two back-to-back messages
    cases = '{quote_case(31, 10, 0, 10, 0, 0)};
    void'(send_cases(env, 0, 9, cases, 1));
    cases = '{quote_case(32, 10, 0, 8, 0, ReasonGross), quote_case(31, 10, 0, 10, 0, 0)};
    void'(send_cases(env, 0, 9, cases, 1));
    finish_checks(env);
  endtask

  task automatic test_long_limit_back_to_back_orders(ptr_env env);
    ptr_msg msg;
    ptr_expect item;
    need_build(1'b1);
    exposure_setup(env);
    env.cfg_acct(10, 64'd1 << 40, 100, 100, ModeNeutralize);
    env.cfg_acct(11, 64'd1 << 40, 100, 100, ModeReject);
    env.cycles(8);
    env.engine.set_full_load();
    for (int a = 10; a < 12; a++) begin
      int unsigned client = a * 10;
      msg = env.engine.new_order(0, a, client + 1, 30, 10, 60, 0);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
      msg = env.engine.new_order(0, a, client + 2, 30, 10, 60, 0);
      env.engine.send(msg);
      item = expect_msg(msg, OutDropped, (a == 11) ? ReasonEntry : ReasonNone);
      item.entry_reasons.push_back(ReasonLong);
      msg = env.engine.new_order(0, a, client + 3, 30, 10, 40, 0);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
      msg = env.engine.new_order(0, a, client + 4, 30, 10, 100, 1);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
      msg = env.engine.new_order(0, a, client + 5, 30, 10, 1, 1);
      env.engine.send(msg);
      item = expect_msg(msg, OutDropped, (a == 11) ? ReasonEntry : ReasonNone);
      item.entry_reasons.push_back(ReasonShort);
    end
    finish_checks(env);
  endtask

  // Reject-mode doom in the first and in the last beat, with the fence edges
  task automatic doom_case(ptr_env env, int doomed_entry, int after_gap, bit fenced);
    int count = 20;
    int fence = 16 + (count + LaneCount - 1) / LaneCount;
    ptr_msg doomed = env.engine.mass_quote(0, 12);
    ptr_msg behind = env.engine.mass_cancel(0, 12);
    ptr_msg other;
    ptr_msg edge_msg;
    ptr_expect item;

    add_valid_quotes(doomed, count);
    doomed.entries[doomed_entry][63:32] = 850;
    doomed.entries[doomed_entry][111:96] = 10;
    doomed.gap_before = 60;
    doomed.gap_inside = 0;
    env.engine.send(doomed, 1);
    item = expect_msg(doomed, OutDropped, ReasonEntry);
    for (int j = 0; j < count; j++) begin
      item.entry_reasons.push_back((j == doomed_entry) ? ReasonCollar : 0);
    end

    behind.gap_before = 0;
    env.engine.send(behind, 1);
    void'(expect_msg(behind, OutDropped, ReasonFence));
    other = env.engine.mass_cancel(0, 13);
    other.gap_before = 0;
    env.engine.send(other, 1);
    void'(expect_msg(other, OutPass));

    // Select edge d = t_last + 5, fence through d + F; the third message starts at t_last + 3 + gap
    edge_msg = env.engine.mass_cancel(0, 12);
    edge_msg.gap_before = fence + 2 + after_gap;
    env.engine.send(edge_msg, 1);
    void'(expect_msg(edge_msg, fenced ? OutDropped : OutPass, fenced ? ReasonFence : -1));
  endtask

  task automatic test_reject_doom_first_last(ptr_env env);
    exposure_setup(env);
    env.cfg_acct(12, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
    env.cfg_acct(13, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
    env.cycles(8);
    doom_case(env, 0, 0, 1'b1);
    doom_case(env, 19, 0, 1'b1);
    doom_case(env, 0, 1, 1'b0);
    doom_case(env, 19, 1, 1'b0);
    finish_checks(env);
  endtask

  // Quote-slot set of the specification, instrument ^ (account reversed into the top W bits)
  localparam int unsigned SlotSetBits = (LaneCount > 1) ? 14 : 11;

  function automatic int unsigned slot_set(int unsigned account, int unsigned instrument);
    int unsigned reversed = 0;
    for (int i = 0; i < SlotSetBits; i++) begin
      if (account[i]) reversed |= 1 << (SlotSetBits - 1 - i);
    end
    return (instrument ^ reversed) & ((1 << SlotSetBits) - 1);
  endfunction

  // The instrument that puts an account's quote in a given set
  function automatic int unsigned instrument_in_set(int unsigned account, int unsigned set_index);
    return slot_set(account, set_index);
  endfunction

  // More keys than quote slots, so some sets overflow
  task automatic test_full_set(ptr_env env);
    int accounts = (AccountCount > 1024) ? 1024 : AccountCount;
    int instruments = (SlotCount + accounts - 1) / accounts + 2;
    int capacity_rejects;
    int other_rejects;
    int keys_in_set[int];
    int overflow;

    env.watchdog = 400000;
    env.exposure_account_limit = 16;
    env.bring_up(instruments);
    for (int a = 0; a < accounts; a++) begin
      env.cfg_acct(a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    end
    env.cycles(8);
    env.engine.set_full_load();
    for (int a = 0; a < accounts; a++) begin
      ptr_msg msg = env.engine.mass_quote(a % SessionCount, a);
      for (int i = 0; i < instruments; i++) msg.add_quote(i, 990, 1010, 1, 1);
      env.engine.send(msg);
    end
    env.drain();
    foreach (env.notices.kept[n]) begin
      word_t word0 = env.notices.kept[n].header();
      int unsigned count = 32'(word0[31:16]);
      for (int j = 0; j < count; j++) begin
        int unsigned reason = env.notices.kept[n].entry_reason(j);
        if (reason == ReasonCapacity) capacity_rejects++;
        else if (reason != 0) other_rejects++;
      end
    end
    env.check(capacity_rejects >= accounts * instruments - SlotCount, $sformatf(
              "%0d CAPACITY rejections for %0d keys and %0d slots",
              capacity_rejects,
              accounts * instruments,
              SlotCount
              ));
    env.check(other_rejects == 0, $sformatf("%0d entries rejected for another reason", other_rejects
              ));

    // Every key is new and every entry fits its limits, so a set keeps its first 4 keys
    for (int a = 0; a < accounts; a++) begin
      for (int i = 0; i < instruments; i++) begin
        int unsigned set_index = slot_set(a, i);
        if (!keys_in_set.exists(set_index)) keys_in_set[set_index] = 0;
        keys_in_set[set_index]++;
      end
    end
    overflow = 0;
    foreach (keys_in_set[set_index]) begin
      if (keys_in_set[set_index] > 4) overflow += keys_in_set[set_index] - 4;
    end
    env.check(capacity_rejects == overflow, $sformatf(
              "%0d CAPACITY rejections, %0d keys find their set full", capacity_rejects, overflow));
  endtask

  // One single-entry mass quote, quantities 1 and 1
  function automatic ptr_expect send_key(ptr_env env, int unsigned account, int unsigned instrument,
                                         int price, int reason);
    quote_case_t cases[$];
    cases = '{quote_case(instrument, price, price + 10, 1, 1, reason)};
    return send_cases(env, account % SessionCount, account, cases);
  endfunction

  // Five quote keys in one slot set: the fifth finds the set full, the four stay and requote
  task automatic test_slot_set_full(ptr_env env);
    int unsigned neutralize_accounts[5] = '{5, 6, 17, 40, 63};
    int unsigned reject_accounts[5] = '{9, 18, 33, 50, 62};
    int unsigned first_set = $urandom_range((1 << SlotSetBits) - 1);
    env.bring_up();
    env.engine.set_gaps(0, 4);
    for (int pass = 0; pass < 2; pass++) begin
      bit reject = pass == 1;
      int unsigned accounts[5] = reject ? reject_accounts : neutralize_accounts;
      int unsigned set_index = reject ? (first_set ^ 2) : first_set;
      int unsigned instruments[5];
      int unsigned neighbor;

      foreach (accounts[k]) begin
        instruments[k] = instrument_in_set(accounts[k], set_index);
        env.check(slot_set(accounts[k], instruments[k]) == set_index, $sformatf(
                  "account %0d instrument %0d falls in set %0d, not %0d",
                  accounts[k],
                  instruments[k],
                  slot_set(
                      accounts[k], instruments[k]
                  ),
                  set_index
                  ));
        env.host.cfg_instr(instruments[k], 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
        env.cfg_acct(accounts[k], 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff,
                     reject ? ModeReject : ModeNeutralize);
      end
      neighbor = instrument_in_set(accounts[4], set_index ^ 1);
      env.host.cfg_instr(neighbor, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
      env.cycles(16);

      foreach (accounts[k]) begin
        void'(send_key(env, accounts[k], instruments[k], 990, (k < 4) ? 0 : ReasonCapacity));
      end

      // A dropped reject-mode quote fences its account, so let the fence pass before its next one
      env.drain();

      // A requote needs no new way, and a rejected fifth key took none
      void'(send_key(env, accounts[1], instruments[1], 995, 0));
      void'(send_key(env, accounts[4], instruments[4], 995, ReasonCapacity));
      void'(send_key(env, accounts[0], instruments[0], 980, 0));
      env.drain();

      // The same account has room in the next set
      void'(send_key(env, accounts[4], neighbor, 990, 0));
      env.drain();
    end
    finish_checks(env);
  endtask

  // A new order whose order entry arrives 30 cycles after its header
  task automatic test_order_entry_late(ptr_env env);
    ptr_msg msg;
    ptr_expect item;
    need_build(1'b0);
    env.bring_up();
    env.engine.set_gaps(0, 0);

    msg = env.engine.new_order(0, 0, 300, 0, 1000, 5000, 0);
    msg.gap_before = 5;
    msg.gap_inside = 30;
    env.engine.send(msg, 1);
    item = expect_msg(msg, OutAborted, ReasonNone);
    item.abort_beat = 1;
    item.entry_reasons.push_back(ReasonQuantity);

    // The abort fences the account through d + 17, d being 5 edges after the order entry
    msg = env.engine.new_order(0, 0, 299, 0, 1000, 5, 0);
    msg.gap_before = 5;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutDropped, ReasonFence));

    // The aborted order left no open order behind, so its client id is free
    msg = env.engine.new_order(0, 0, 300, 0, 1000, 5, 0);
    msg.gap_before = 30;
    msg.gap_inside = 30;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));

    msg = env.engine.new_order(0, 2, 301, 0, 1000, 5000, 0);
    msg.gap_before = 5;
    msg.gap_inside = 30;
    env.engine.send(msg, 1);
    item = expect_msg(msg, OutDropped, ReasonEntry);
    item.entry_reasons.push_back(ReasonQuantity);

    // A single order dropped for its entry sets no fence
    msg = env.engine.new_order(0, 2, 301, 0, 1000, 5, 1);
    msg.gap_before = 5;
    msg.gap_inside = 30;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
    finish_checks(env);
    read_expect(env, RegMsgAborted, 1, "MSG_ABORTED");
  endtask

  // Open-order set of the specification, the low S bits of client ^ (client >> S) ^ account
  localparam int unsigned OrderSetBits = (LaneCount > 1) ? 12 : 9;

  function automatic int unsigned order_set(int unsigned account, int unsigned client);
    return (client ^ (client >> OrderSetBits) ^ account) & ((1 << OrderSetBits) - 1);
  endfunction

  // Client id number k of a set, with k above the set bits and the low bits chosen to match
  function automatic int unsigned client_in_set(int unsigned account, int unsigned set_index,
                                                int unsigned k);
    int unsigned low = (set_index ^ k ^ account) & ((1 << OrderSetBits) - 1);
    return (k << OrderSetBits) | low;
  endfunction

  // Five new orders in one open-order set: the fifth finds it full, the four stay open
  task automatic test_order_set_full(ptr_env env);
    int unsigned accounts[2] = '{0, 2};
    ptr_msg msg;
    ptr_expect item;
    env.bring_up();
    env.engine.set_gaps(0, 4);
    foreach (accounts[i]) begin
      int unsigned account = accounts[i];
      bit reject = env.mode_of[account] == ModeReject;
      int unsigned set_index = $urandom_range((1 << OrderSetBits) - 1);
      int unsigned clients[5];
      int unsigned other;
      foreach (clients[k]) begin
        clients[k] = client_in_set(account, set_index, k + 1);
        env.check(order_set(account, clients[k]) == set_index, $sformatf(
                  "client %0d falls in set %0d, not %0d",
                  clients[k],
                  order_set(
                      account, clients[k]
                  ),
                  set_index
                  ));
      end

      foreach (clients[k]) begin
        msg = env.engine.new_order(0, account, clients[k], k, 1000, 5, k % 2);
        env.engine.send(msg);
        if (k < 4) void'(expect_msg(msg, OutPass));
        else begin
          item = expect_msg(msg, OutDropped, reject ? ReasonEntry : ReasonNone);
          item.entry_reasons.push_back(ReasonCapacity);
        end
      end

      // The orders stay open, so their ids are duplicates and the set stays full
      for (int k = 0; k < 4; k++) begin
        msg = env.engine.new_order(0, account, clients[k], 8, 1000, 5, 0);
        env.engine.send(msg);
        void'(expect_msg(msg, OutDropped, ReasonDuplicate));
      end
      msg = env.engine.new_order(0, account, clients[4], 9, 1000, 5, 1);
      env.engine.send(msg);
      item = expect_msg(msg, OutDropped, reject ? ReasonEntry : ReasonNone);
      item.entry_reasons.push_back(ReasonCapacity);

      // A replace needs no new way, and the next set still has room
      msg = env.engine.replace(0, account, clients[0], 0, 1001, 3, 0);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
      other = client_in_set(account, set_index ^ 1, 6);
      msg   = env.engine.new_order(0, account, other, 11, 1000, 5, 0);
      env.engine.send(msg);
      void'(expect_msg(msg, OutPass));
    end
    finish_checks(env);
  endtask

  // Fill report sent at once, returns the edge that took its last beat
  task automatic fill_now(ptr_env env, int unsigned account, int unsigned instrument,
                          int unsigned side, int unsigned qty, int price, int unsigned version,
                          output longint taken_edge);
    report_t report = env.exchange.build(2, 0, account, instrument, side, 0, qty, price, version);
    report.delay = 0;
    report_now(env, report, taken_edge);
  endtask

  // Report sent at once, returns the edge that took its last beat
  task automatic report_now(ptr_env env, report_t report, output longint taken_edge);
    int taken_before = env.exchange.taken_edges.size();
    int waited = 0;
    env.exchange.push(report);
    taken_edge = -1;
    while (env.exchange.taken_edges.size() == taken_before && waited < ReportWaitLimit) begin
      @(posedge env.ctrl.clk);
      #(2 * DriveDelay);
      waited++;
    end
    env.check(env.exchange.taken_edges.size() != taken_before, $sformatf(
              "report not taken within %0d edges", ReportWaitLimit));
    if (env.exchange.taken_edges.size() != taken_before) taken_edge = env.exchange.taken_edges[$];
  endtask

  function automatic void expect_entry_drop(ptr_expect item, int count, int bad_entry,
                                            int bad_reason);
    for (int j = 0; j < count; j++) item.entry_reasons.push_back((j == bad_entry) ? bad_reason : 0);
  endfunction

  // A fill for the quote that an undecided reject-mode message replaced moves the position only,
  // and the drop brings the old quote back whole
  task automatic test_fill_during_doom(ptr_env env);
    int unsigned account = 14;
    int count = 60;
    int unsigned version;
    longint fill_edge;
    ptr_msg msg;
    ptr_msg doomed;
    ptr_expect item;

    exposure_setup(env);
    env.cfg_acct(account, 2000, 100, 32'h7fff_ffff, ModeReject);
    env.cycles(8);

    // Live bid of 20 at 10, notional 200
    msg = env.engine.mass_quote(0, account);
    msg.add_quote(30, 10, 0, 20, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    version = {msg.seq_num[23:0], 8'd0};
    env.drain();

    // Requotes the bid first, then fails on its last entry (collar of 5 around 10)
    doomed = env.engine.mass_quote(0, account);
    doomed.add_quote(30, 10, 0, 5, 0);
    repeat (count - 2) doomed.add_quote(31, 10, 0, 1, 0);
    doomed.add_quote(31, 20, 0, 1, 0);
    doomed.gap_before = 0;
    doomed.gap_inside = 0;
    env.engine.send(doomed, 1);
    item = expect_msg(doomed, OutDropped, ReasonEntry);
    expect_entry_drop(item, count, count - 1, ReasonCollar);
    env.engine.wait_accepted(doomed, 2);
    fill_now(env, account, 30, 0, 8, 10, version, fill_edge);
    env.drain();
    env.check(fill_edge > doomed.first_edge && fill_edge + 9 <= doomed.last_edge, $sformatf(
              "fill taken at edge %0d, not applied inside the message at edges %0d to %0d",
              fill_edge,
              doomed.first_edge,
              doomed.last_edge
              ));
    env.cycles(40);

    // Position 8 and the whole bid of 20 again: a buy of 73 breaks the long limit of 100, 72 fits
    msg = env.engine.new_order(0, account, 1400, 30, 10, 73, 0);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonEntry);
    item.entry_reasons.push_back(ReasonLong);
    env.drain();
    msg = env.engine.new_order(0, account, 1401, 30, 10, 72, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    env.drain();

    // The fill credited nothing: headroom is 2000 - 200 - 720 = 1080
    msg = env.engine.mass_quote(0, account);
    msg.add_quote(32, 0, 10, 0, 109);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonEntry);
    item.entry_reasons.push_back(ReasonGross);
    env.drain();
    env.cycles(40);
    msg = env.engine.mass_quote(0, account);
    msg.add_quote(32, 0, 10, 0, 108);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    finish_checks(env);
    env.check(env.model.headroom(account) == 0, $sformatf(
              "model headroom %0d after the last quote, expected 0", env.model.headroom(account)));
  endtask

  // Quote of gross notional exactly n on the price-1 instrument, both sides at 1
  function automatic ptr_msg probe_quote(ptr_env env, int unsigned account, longint notional);
    ptr_msg msg = env.engine.mass_quote(0, account);
    longint bid = (notional > 65535) ? 65535 : notional;
    msg.add_quote(ProbeInstrument, 1, 1, 32'(bid), 32'(notional - bid));
    return msg;
  endfunction

  // Fill credits while other messages are in flight stay, also across a dropped message
  task automatic test_credits_during_messages(ptr_env env);
    int unsigned account_a = 20;
    int unsigned account_b = 21;
    int unsigned version;
    longint taken;
    longint fill_edges[$];
    longint headroom;
    ptr_msg msg;
    ptr_msg first_a;
    ptr_msg second_a;
    ptr_msg doomed;
    ptr_expect item;

    exposure_setup(env);
    env.host.cfg_instr(ProbeInstrument, 1, 0, 1, 65535, 64'd1 << 40, 3, 1'b0);
    env.cfg_acct(account_a, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
    env.cfg_acct(account_b, 100_000, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
    env.cycles(8);

    // Live quote of A to fill: 800 at 10 and 800 at 12, notional 17,600
    msg = env.engine.mass_quote(0, account_a);
    msg.add_quote(30, 10, 12, 800, 800);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    version = {msg.seq_num[23:0], 8'd0};
    msg = env.engine.mass_quote(0, account_b);
    msg.add_quote(30, 10, 12, 100, 0);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    env.drain();

    // A, B, A back to back, each leaving a quote of 2,200 on its slot, three fills of A meanwhile
    env.engine.set_full_load();
    first_a = env.engine.mass_quote(0, account_a);
    repeat (30) first_a.add_quote(31, 10, 12, 100, 100);
    env.engine.send(first_a);
    void'(expect_msg(first_a, OutPass));
    msg = env.engine.mass_quote(1 % SessionCount, account_b);
    repeat (30) msg.add_quote(31, 10, 12, 100, 100);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    second_a = env.engine.mass_quote(0, account_a);
    repeat (30) second_a.add_quote(32, 10, 12, 100, 100);
    env.engine.send(second_a);
    void'(expect_msg(second_a, OutPass));
    env.engine.wait_accepted(first_a, 1);
    fill_now(env, account_a, 30, 0, 50, 10, version, taken);
    fill_edges.push_back(taken);
    fill_now(env, account_a, 30, 1, 30, 12, version, taken);
    fill_edges.push_back(taken);
    fill_now(env, account_a, 30, 0, 20, 10, version, taken);
    fill_edges.push_back(taken);
    env.drain();
    foreach (fill_edges[i]) begin
      env.check(fill_edges[i] >= first_a.first_edge && fill_edges[i] <= second_a.last_edge,
                $sformatf(
                "fill %0d taken at edge %0d, outside the messages at %0d to %0d",
                i,
                fill_edges[i],
                first_a.first_edge,
                second_a.last_edge
                ));
    end

    // A 256-entry reject-mode message of A dropped on its last entry, two fills while it is open
    doomed = env.engine.mass_quote(0, account_a);
    repeat (255) doomed.add_quote(33, 10, 12, 100, 100);
    doomed.add_quote(33, 20, 0, 100, 0);
    env.engine.send(doomed);
    item = expect_msg(doomed, OutDropped, ReasonEntry);
    expect_entry_drop(item, 256, 255, ReasonCollar);
    env.engine.wait_accepted(doomed, 2);
    fill_edges.delete();
    fill_now(env, account_a, 30, 0, 100, 10, version, taken);
    fill_edges.push_back(taken);
    fill_now(env, account_a, 30, 1, 100, 12, version, taken);
    fill_edges.push_back(taken);
    env.drain();
    foreach (fill_edges[i]) begin
      env.check(fill_edges[i] > doomed.first_edge && fill_edges[i] + 9 <= doomed.last_edge,
                $sformatf(
                "fill %0d taken at edge %0d, not applied inside the message at %0d to %0d",
                i,
                fill_edges[i],
                doomed.first_edge,
                doomed.last_edge
                ));
    end
    env.cycles(16 + 256 + 32);

    // 100,000 - 17,600 - 2 x 2,200 + 3,260 of credits
    headroom = env.model.headroom(account_a);
    env.check(headroom == 81_260, $sformatf("model headroom %0d, worked out 81260", headroom));
    env.check(headroom >= 0 && headroom < 2 * 65535, $sformatf(
              "headroom %0d out of the probe's range", headroom));

    // The gate agrees when a quote of headroom + 1 fails and one of exactly headroom passes
    env.engine.set_gaps(0, 0);
    msg = probe_quote(env, account_a, headroom + 1);
    env.engine.send(msg);
    item = expect_msg(msg, OutDropped, ReasonEntry);
    item.entry_reasons.push_back(ReasonGross);
    env.drain();
    env.cycles(40);
    msg = probe_quote(env, account_a, headroom);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    finish_checks(env);
  endtask

  `include "ptr_tests_control.svh"
  `include "ptr_tests_kill_thr.svh"
  `include "ptr_tests_exposure.svh"
  `include "ptr_tests_restore.svh"
  `include "ptr_tests_holds.svh"
  `include "ptr_tests_closure.svh"
  `include "ptr_tests_soak.svh"
  `include "ptr_tests_restore_fix.svh"
  `include "ptr_tests_review.svh"
  `include "ptr_tests_release.svh"
  `include "ptr_tests_discard.svh"
  `include "ptr_tests_model.svh"
  `include "ptr_tests_counters.svh"
  `include "ptr_tests_slot_free.svh"
  `include "ptr_tests_way_hold.svh"
  `include "ptr_tests_lanes.svh"
  `include "ptr_tests_counters_edges.svh"
  `include "ptr_tests_peek_edges.svh"
  `include "ptr_tests_reg_order.svh"
  `include "ptr_tests_touch.svh"
  `include "ptr_tests_md.svh"
  `include "ptr_tests_md_traffic.svh"
  `include "ptr_tests_return.svh"
  `include "ptr_tests_slot_take.svh"

  // Dispatch through a table of runners. Each test is called from a method of its own class,
  // because Verilator inlines package tasks into their caller and a single dispatch task made
  // one C++ function of every test, too large to compile with optimization.
  virtual class ptr_test_runner;
    pure virtual task run(ptr_env env);
  endclass

  ptr_test_runner runners[string];

  function automatic bit add_runner(string name, ptr_test_runner runner);
    runners[name] = runner;
    return 1'b1;
  endfunction

  // One line a test: the runner of test_<name> and its row in the table
  `define PTR_TEST(name) \
  class name``_runner extends ptr_test_runner; \
    static function ptr_test_runner make(); \
      name``_runner runner; \
      runner = new(); \
      return runner; \
    endfunction \
    virtual task run(ptr_env env); \
      test_``name(env); \
    endtask \
  endclass \
  bit name``_listed = add_runner(`"name`", name``_runner::make());

  `PTR_TEST(neutralize_basic)
  `PTR_TEST(reject_basic)
  `PTR_TEST(lane_checks)
  `PTR_TEST(locked_quotes)
  `PTR_TEST(update_during_long)
  `PTR_TEST(updates_back_to_back_quotes)
  `PTR_TEST(egress_backpressure)
  `PTR_TEST(framing_errors)
  `PTR_TEST(session_sequence)
  `PTR_TEST(reset_mid_traffic)
  `PTR_TEST(commit_after_reset)
  `PTR_TEST(reject_queue_behind_long)
  `PTR_TEST(latency_full_load)
  `PTR_TEST(mq_hot_instrument)
  `PTR_TEST(random_traffic)
  `PTR_TEST(same_instrument_twice)
  `PTR_TEST(shared_slots_headroom_edge)
  `PTR_TEST(long_limit_back_to_back_orders)
  `PTR_TEST(reject_doom_first_last)
  `PTR_TEST(full_set)
  `PTR_TEST(order_entry_late)
  `PTR_TEST(fill_during_doom)
  `PTR_TEST(credits_during_messages)
  `PTR_TEST(order_set_full)
  `PTR_TEST(slot_set_full)
  `PTR_TEST(kill_mid_message)
  `PTR_TEST(kill_pin)
  `PTR_TEST(watchdog_expiry)
  `PTR_TEST(unkill)
  `PTR_TEST(kill_during_hold)
  `PTR_TEST(kill_during_restore)
  `PTR_TEST(kill_reports_busy)
  `PTR_TEST(throttle_window_boundary)
  `PTR_TEST(throttle_session_and_account)
  `PTR_TEST(throttle_256_entries)
  `PTR_TEST(throttle_time_step)
  `PTR_TEST(throttle_full_load)
  `PTR_TEST(audit_sustained)
  `PTR_TEST(audit_backpressure)
  `PTR_TEST(audit_ring_wrap)
  `PTR_TEST(audit_time_step)
  `PTR_TEST(audit_reset_outstanding)
  `PTR_TEST(notices_keep_pace)
  `PTR_TEST(kill_throttle_smoke)
  `PTR_TEST(bank_hammer)
  `PTR_TEST(restore_bank_concentrated)
  `PTR_TEST(write_queue_full)
  `PTR_TEST(undo_log_full)
  `PTR_TEST(fill_at_every_offset)
  `PTR_TEST(multiplier_change_live_quote)
  `PTR_TEST(slot_release)
  `PTR_TEST(mq_hot_instrument_fills)
  `PTR_TEST(reports_full_rate)
  `PTR_TEST(squashed_beat_long_short)
  `PTR_TEST(replace_takes_old_out)
  `PTR_TEST(replace_breaks_limit)
  `PTR_TEST(update_during_long_hot)
  `PTR_TEST(restore_fill_window)
  `PTR_TEST(restore_created_slot_holdings)
  `PTR_TEST(kill_mid_message_reports)
  `PTR_TEST(updates_consecutive_edges)
  `PTR_TEST(side_byte_values)
  `PTR_TEST(kill_all_scopes_full_load)
  `PTR_TEST(hold_write_pool)
  `PTR_TEST(hold_write_pool_shared_slot)
  `PTR_TEST(hold_order_bank)
  `PTR_TEST(hold_instrument_store)
  `PTR_TEST(hold_kill_cancels)
  `PTR_TEST(return_beside_update)
  `PTR_TEST(fence_two_accounts)
  `PTR_TEST(order_and_quote_limits)
  `PTR_TEST(commit_queue_full)
  `PTR_TEST(order_side_byte)
  `PTR_TEST(soak)
  `PTR_TEST(soak_wide)
  `PTR_TEST(restore_reject_framing)
  `PTR_TEST(alternating_accounts_credits)
  `PTR_TEST(slot_release_requote)
  `PTR_TEST(restore_bank_reports)
  `PTR_TEST(slot_bank_hot)
  `PTR_TEST(audit_error_response)
  `PTR_TEST(kill_abort_edges)
  `PTR_TEST(unkill_edges)
  `PTR_TEST(kill_during_discard)
  `PTR_TEST(kill_reveal_touch)
  `PTR_TEST(kill_during_framing_discard)
  `PTR_TEST(kill_during_abort_discard)
  `PTR_TEST(discard_hold_edges)
  `PTR_TEST(one_beat_drops_behind_long)
  `PTR_TEST(watchdog_unkill_edges)
  `PTR_TEST(limits_sign_bit)
  `PTR_TEST(position_saturation)
  `PTR_TEST(freed_slot_version)
  `PTR_TEST(order_cancel_in_flight)
  `PTR_TEST(counters_in_flight)
  `PTR_TEST(audit_drops_in_flight)
  `PTR_TEST(slot_free_order_fill)
  `PTR_TEST(slot_free_quote_window)
  `PTR_TEST(slot_free_way_takeover)
  `PTR_TEST(slot_free_two_reports)
  `PTR_TEST(slot_free_two_lanes)
  `PTR_TEST(slot_free_new_order)
  `PTR_TEST(slot_free_order_then_quote)
  `PTR_TEST(slot_free_fenced_after_free)
  `PTR_TEST(slot_way_blocked_by_new_key)
  `PTR_TEST(slot_free_own_key)
  `PTR_TEST(slot_free_own_way_full)
  `PTR_TEST(slot_free_own_way_free_above)
  `PTR_TEST(slot_free_own_way_free_below)
  `PTR_TEST(slot_free_refill_lanes)
  `PTR_TEST(slot_repeat_lanes_fills)
  `PTR_TEST(counters_edges)
  `PTR_TEST(peek_edges)
  `PTR_TEST(reg_order_entries)
  `PTR_TEST(reg_order_headers)
  `PTR_TEST(kill_reveal_touch_window)
  `PTR_TEST(kill_reveal_touch_outside)
  `PTR_TEST(kill_reveal_touch_other_key)
  `PTR_TEST(kill_reveal_zero_keep)
  `PTR_TEST(audit_enable_edge)
  `PTR_TEST(frame_reveal_no_touch)
  `PTR_TEST(replace_other_instrument_way)
  `PTR_TEST(md_visibility_edges)
  `PTR_TEST(md_age_edge)
  `PTR_TEST(md_time_step)
  `PTR_TEST(md_clear_during_long)
  `PTR_TEST(md_clear_after_init)
  `PTR_TEST(md_peek_edges)
  `PTR_TEST(md_saturation)
  `PTR_TEST(md_pull_stale)
  `PTR_TEST(md_source_switch)
  `PTR_TEST(md_collar_edge)
  `PTR_TEST(md_full_load)
  `PTR_TEST(md_reset_mid_traffic)
  `PTR_TEST(md_drops_and_clears)
  `PTR_TEST(md_single_orders)
  `PTR_TEST(md_max_age_marker)
  `PTR_TEST(return_update_marker)
  `PTR_TEST(return_update_burst)
  `PTR_TEST(kill_session_disable_edge)
  `PTR_TEST(slot_take_stale_row)
  `PTR_TEST(slot_take_other_account)
  `PTR_TEST(slot_take_no_write)
  `PTR_TEST(slot_take_restore)

  `undef PTR_TEST

  task automatic run_test(string name, ptr_env env);
    if (!runners.exists(name)) $fatal(1, "unknown test %s", name);
    runners[name].run(env);
  endtask

endpackage

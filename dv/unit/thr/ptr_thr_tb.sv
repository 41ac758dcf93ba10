// Throttle unit testbench
module ptr_thr_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam longint MicroPerToken = 1_000_000;
  localparam longint RefillCap = 1_000_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned InitLimit = AccountCount + 16;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned AccountPool = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  beat_t   beat_s1;
  update_t update_s1;
  logic    configured_s3;
  logic    kill_s3;
  logic    reject_s4;
  logic    init_done;

  ptr_thr u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .ing_thr_beat_s1_i       (beat_s1),
      .ing_thr_update_s1_i     (update_s1),
      .acct_thr_configured_s3_i(configured_s3),
      .kill_thr_hit_s3_i       (kill_s3),
      .thr_acct_reject_s4_o    (reject_s4),
      .thr_init_done_o         (init_done)
  );

  // One cycle of stimulus: a message start, an update marker, or both
  typedef struct {
    bit msg;
    bit inject;
    bit header_ok;
    bit configured;
    bit killed;
    int session;
    int account;
    int count;
    longint unsigned time_ns;
    int expect_reject;
    bit upd;
    bit upd_account;
    int upd_id;
    longint unsigned message_rate;
    longint unsigned entry_rate;
    bit enabled;
    bit model_reject;
    bit eligible;
  } plan_t;

  // Reference model, written from the specification's section on the throttle
  typedef struct {
    bit enabled;
    bit fresh;
    longint unsigned rate;
    longint unsigned level;
    longint unsigned last;
  } bucket_t;

  bucket_t session_bucket[SessionCount][2];
  bucket_t account_bucket[AccountCount][2];

  function automatic void model_reset();
    foreach (session_bucket[s, k]) session_bucket[s][k] = '{default: 0};
    foreach (account_bucket[a, k]) account_bucket[a][k] = '{default: 0};
  endfunction

  function automatic void refill(ref bucket_t bucket, input longint unsigned t);
    longint unsigned elapsed;
    if (!bucket.enabled) return;
    if (bucket.fresh) begin
      bucket.fresh = 0;
      bucket.last  = t;
      return;
    end
    elapsed = (t > bucket.last) ? t - bucket.last : 0;
    if (elapsed > RefillCap) elapsed = RefillCap;
    bucket.level += elapsed * bucket.rate;
    if (bucket.level > bucket.rate * MicroPerToken) bucket.level = bucket.rate * MicroPerToken;
    if (t > bucket.last) bucket.last = t;
  endfunction

  function automatic bit holds(bucket_t bucket, longint unsigned tokens);
    return !bucket.enabled || bucket.level >= tokens * MicroPerToken;
  endfunction

  function automatic void take(ref bucket_t bucket, input longint unsigned tokens);
    if (bucket.enabled) bucket.level -= tokens * MicroPerToken;
  endfunction

  function automatic void configure(ref bucket_t bucket, input longint unsigned rate, input bit en);
    bucket.enabled = en;
    bucket.fresh = 1;
    bucket.rate = rate;
    bucket.level = rate * MicroPerToken;
    bucket.last = 0;
  endfunction

  function automatic void model_step(ref plan_t plan);
    bit pass;
    if (plan.upd) begin
      if (plan.upd_account) begin
        configure(account_bucket[plan.upd_id][0], plan.message_rate, plan.enabled);
        configure(account_bucket[plan.upd_id][1], plan.entry_rate, plan.enabled);
      end else begin
        configure(session_bucket[plan.upd_id][0], plan.message_rate, plan.enabled);
        configure(session_bucket[plan.upd_id][1], plan.entry_rate, plan.enabled);
      end
    end
    plan.eligible = plan.msg && !plan.inject && plan.header_ok && plan.configured
        && !plan.killed;
    plan.model_reject = 0;
    if (!plan.eligible) return;
    refill(session_bucket[plan.session][0], plan.time_ns);
    refill(session_bucket[plan.session][1], plan.time_ns);
    refill(account_bucket[plan.account][0], plan.time_ns);
    refill(account_bucket[plan.account][1], plan.time_ns);
    pass = holds(session_bucket[plan.session][0], 1) && holds(account_bucket[plan.account][0], 1)
        && holds(session_bucket[plan.session][1], plan.count)
        && holds(account_bucket[plan.account][1], plan.count);
    if (pass) begin
      take(session_bucket[plan.session][0], 1);
      take(account_bucket[plan.account][0], 1);
      take(session_bucket[plan.session][1], plan.count);
      take(account_bucket[plan.account][1], plan.count);
    end
    plan.model_reject = !pass;
  endfunction

  // Plan queue and checks
  plan_t plans[$];
  plan_t history[4];
  int unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned checked = 0;
  int unsigned rejects_seen = 0;
  int unsigned directed_checked = 0;
  longint unsigned now_ns = 64'd1000;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) $fatal(1, "too many mismatches");
  endfunction

  function automatic plan_t idle_plan();
    plan_t plan;
    plan = '{default: 0};
    plan.expect_reject = -1;
    return plan;
  endfunction

  function automatic void push_idle(int cycles);
    repeat (cycles) plans.push_back(idle_plan());
  endfunction

  function automatic void push_update(bit account, int id, longint unsigned message_rate,
                                      longint unsigned entry_rate, bit enabled);
    plan_t plan;
    plan = idle_plan();
    plan.upd = 1;
    plan.upd_account = account;
    plan.upd_id = id;
    plan.message_rate = message_rate;
    plan.entry_rate = entry_rate;
    plan.enabled = enabled;
    plans.push_back(plan);
  endfunction

  function automatic plan_t message(int session, int account, int count,
                                    longint unsigned time_ns, int expect_reject = -1);
    plan_t plan;
    plan = idle_plan();
    plan.msg = 1;
    plan.header_ok = 1;
    plan.configured = 1;
    plan.session = session;
    plan.account = account;
    plan.count = count;
    plan.time_ns = time_ns;
    plan.expect_reject = expect_reject;
    return plan;
  endfunction

  function automatic void push_message(int session, int account, int count,
                                       longint unsigned time_ns, int expect_reject = -1);
    plans.push_back(message(session, account, count, time_ns, expect_reject));
  endfunction

  // Drive one plan as cycle 1, the plan two cycles older as cycle 3
  task automatic drive(plan_t plan);
    beat_s1 = '0;
    update_s1 = '0;
    if (plan.msg) begin
      beat_s1.valid = 1'b1;
      beat_s1.first = 1'b1;
      beat_s1.last = 1'b1;
      beat_s1.inject = plan.inject;
      beat_s1.msg_reason = plan.header_ok ? RsnNone : RsnSequence;
      beat_s1.msg.header.session = 8'(plan.session);
      beat_s1.msg.header.account = 16'(plan.account);
      beat_s1.msg.header.count = 16'(plan.count);
      beat_s1.msg.sof_time = plan.time_ns;
    end
    if (plan.upd) begin
      update_s1.kind = UpdThrottle;
      update_s1.index = {plan.upd_account, 15'(plan.upd_id)};
      update_s1.data[0] = 32'(plan.message_rate);
      update_s1.data[1] = 32'(plan.entry_rate);
      update_s1.data[2] = {31'($urandom), plan.enabled};
    end
    configured_s3 = history[2].msg ? history[2].configured : 1'($urandom);
    kill_s3 = history[2].msg ? history[2].killed : 1'($urandom);
  endtask

  // Every cycle: check cycle 4, then take the next plan
  task automatic run_cycle();
    plan_t plan;
    plan_t oldest;
    plan = (plans.size() > 0) ? plans.pop_front() : idle_plan();
    model_step(plan);
    history[3] = history[2];
    history[2] = history[1];
    history[1] = history[0];
    history[0] = plan;
    drive(plan);
    @(negedge clk);
    oldest = history[3];
    if (reject_s4 !== (oldest.eligible && oldest.model_reject)) begin
      fail($sformatf("reject %b, model %b (session %0d account %0d count %0d time %0d)",
                     reject_s4, oldest.model_reject, oldest.session, oldest.account,
                     oldest.count, oldest.time_ns));
    end
    if (oldest.msg) checked++;
    if (reject_s4) rejects_seen++;
    if (oldest.expect_reject >= 0) begin
      directed_checked++;
      if (oldest.model_reject != oldest.expect_reject[0]) begin
        fail($sformatf("model gives %b where the directed case expects %0d (account %0d time %0d)",
                       oldest.model_reject, oldest.expect_reject, oldest.account,
                       oldest.time_ns));
      end
    end
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic run_plans();
    while (plans.size() > 0) run_cycle();
    repeat (4) run_cycle();
  endtask

  task automatic reset_and_init();
    rst_n = 1'b0;
    model_reset();
    foreach (history[i]) history[i] = idle_plan();
    drive(idle_plan());
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    for (int unsigned wait_cycles = 0; !init_done; wait_cycles++) begin
      if (wait_cycles > InitLimit) $fatal(1, "init did not finish in %0d cycles", InitLimit);
      @(posedge clk);
      #1;
    end
  endtask

  // Directed cases
  task automatic case_refill_and_boundary();
    longint unsigned t0;
    longint unsigned t1;
    t0 = now_ns;
    push_update(1, 1, 2, 1000, 1);
    push_message(0, 1, 1, t0, 0);
    push_message(0, 1, 1, t0 + 4, 0);
    push_message(0, 1, 1, t0 + 8, 1);
    // 16 micro-tokens left at t0 + 8, so the last one of the token arrives at t0 + 500000
    t1 = t0 + 500_000;
    push_message(0, 1, 1, t1 - 4, 1);
    push_message(0, 1, 1, t1, 0);
    push_message(0, 1, 1, t1 + 4, 1);
    run_plans();
    now_ns = t1 + 100;
  endtask

  task automatic case_cap();
    longint unsigned t;
    t = now_ns;
    push_update(1, 2, 3, 10, 1);
    push_message(1 % SessionCount, 2, 1, t, 0);
    t += 64'd10_000_000_000;
    push_message(1 % SessionCount, 2, 1, t, 0);
    push_message(1 % SessionCount, 2, 1, t + 4, 0);
    push_message(1 % SessionCount, 2, 1, t + 8, 0);
    push_message(1 % SessionCount, 2, 1, t + 12, 1);
    run_plans();
    now_ns = t + 100;
  endtask

  task automatic case_time_steps();
    longint unsigned t;
    t = now_ns + 64'd5_000_000_000;
    push_update(1, 3, 1, 1000, 1);
    push_message(0, 3, 1, t, 0);
    push_message(0, 3, 1, t - 1_000_000, 1);
    push_message(0, 3, 1, t + 999_996, 1);
    push_message(0, 3, 1, t + 1_000_000, 0);
    push_message(0, 3, 1, t + 64'd6_000_000_000, 0);
    push_message(0, 3, 1, t + 64'd6_000_000_004, 1);
    run_plans();
    now_ns = t + 64'd6_000_001_000;
  endtask

  task automatic case_session_and_account();
    longint unsigned t;
    t = now_ns;
    push_update(0, 1 % SessionCount, 1000, 10, 1);
    push_update(1, 4, 1000, 10, 1);
    push_message(1 % SessionCount, 4, 10, t, 0);
    push_message(1 % SessionCount, 4, 1, t + 4, 1);
    push_update(1, 4, 1000, 5, 1);
    push_update(0, 1 % SessionCount, 1000, 10, 1);
    push_message(1 % SessionCount, 4, 6, t + 8, 1);
    push_message(1 % SessionCount, 4, 5, t + 12, 0);
    push_update(1, 4, 1000, 10, 1);
    push_message(1 % SessionCount, 4, 6, t + 16, 1);
    push_message(1 % SessionCount, 4, 5, t + 20, 0);
    push_update(0, 1 % SessionCount, 0, 0, 0);
    run_plans();
    now_ns = t + 100;
  endtask

  task automatic case_full_message();
    longint unsigned t;
    t = now_ns;
    push_update(1, 5, 1000, 256, 1);
    push_message(0, 5, 256, t, 0);
    push_message(0, 5, 1, t + 4, 1);
    push_message(0, 5, 256, t + 64'd2_000_000, 0);
    push_update(1, 5, 1000, 255, 1);
    push_message(0, 5, 256, t + 64'd4_000_000, 1);
    push_message(0, 5, 255, t + 64'd4_000_004, 0);
    run_plans();
    now_ns = t + 64'd4_001_000;
  endtask

  // An update in the cycle of a message, and one, two and three cycles ahead of it, with a
  // message of the same account in flight ahead of the update
  task automatic case_update_in_flight();
    longint unsigned t;
    t = now_ns;
    push_update(1, 6, 1, 1000, 1);
    push_message(0, 6, 1, t, 0);
    for (int unsigned gap = 0; gap < 4; gap++) begin
      longint unsigned step;
      step = t + 4 + 40 * gap;
      push_message(0, 6, 1, step, 1);
      if (gap == 0) begin
        plan_t plan;
        plan = message(0, 6, 1, step + 4, 0);
        plan.upd = 1;
        plan.upd_account = 1;
        plan.upd_id = 6;
        plan.message_rate = 1;
        plan.entry_rate = 1000;
        plan.enabled = 1;
        plans.push_back(plan);
      end else begin
        push_update(1, 6, 1, 1000, 1);
        for (int unsigned other = 1; other < gap; other++) begin
          push_message(0, 7, 1, step + 4 * other, 0);
        end
        push_message(0, 6, 1, step + 4 * gap, 0);
      end
      push_message(0, 6, 1, step + 4 * gap + 4, 1);
    end
    push_update(1, 6, 1, 1000, 0);
    push_message(0, 6, 1, t + 200, 0);
    push_message(0, 6, 1, t + 204, 0);
    run_plans();
    now_ns = t + 1000;
  endtask

  // Random traffic on a few accounts, so that back-to-back messages share buckets
  function automatic int pick_account();
    int unsigned pick;
    pick = $urandom_range(AccountPool);
    return (pick == AccountPool) ? AccountCount - 1 : 16 + int'(pick);
  endfunction

  task automatic random_traffic(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      plan_t plan;
      int unsigned pick;
      plan = idle_plan();
      pick = $urandom_range(99);
      now_ns += 64'($urandom_range(4, 3));
      if (pick < 2) now_ns += 64'($urandom_range(2_000_000));
      else if (pick < 3) now_ns -= 64'($urandom_range(2_000_000));
      if ($urandom_range(99) < 80) begin
        plan = message($urandom_range(SessionCount - 1), pick_account(),
                       ($urandom_range(3) == 0) ? $urandom_range(256) : $urandom_range(4),
                       now_ns);
        plan.header_ok = $urandom_range(99) < 92;
        plan.configured = $urandom_range(99) < 92;
        plan.killed = $urandom_range(99) < 5;
        plan.inject = $urandom_range(99) < 2;
      end
      if ($urandom_range(99) < 4) begin
        plan.upd = 1;
        plan.upd_account = $urandom_range(1);
        plan.upd_id = plan.upd_account ? pick_account() : $urandom_range(SessionCount - 1);
        plan.message_rate = $urandom_range(40);
        plan.entry_rate = ($urandom_range(3) == 0) ? $urandom_range(2000) : $urandom_range(300);
        plan.enabled = $urandom_range(99) < 85;
      end
      plans.push_back(plan);
      run_cycle();
    end
  endtask

  initial begin
    beat_s1 = '0;
    update_s1 = '0;
    configured_s3 = 1'b0;
    kill_s3 = 1'b0;
    reset_and_init();

    // Times below one millisecond, where a fresh bucket is not refilled to full by the elapsed
    // time alone
    now_ns = 64'd1000;
    case_update_in_flight();
    now_ns = 64'd1_000_000_000;
    case_refill_and_boundary();
    case_cap();
    case_time_steps();
    case_session_and_account();
    case_full_message();
    case_update_in_flight();
    random_traffic(RandomCycles / 2);

    // Reset in mid-traffic, then an update and a message in the first cycle after init
    for (int unsigned i = 0; i < 5; i++) begin
      plans.push_back(message(0, 16, 1, now_ns + 4 * i));
    end
    run_cycle();
    run_cycle();
    #2;
    rst_n = 1'b0;
    #1;
    if (reject_s4 !== 1'b0) fail("reject high in reset");
    plans.delete();
    reset_and_init();
    begin
      plan_t plan;
      plan = message(0, 16, 2, now_ns, 0);
      plan.upd = 1;
      plan.upd_account = 1;
      plan.upd_id = 16;
      plan.message_rate = 1;
      plan.entry_rate = 2;
      plan.enabled = 1;
      plans.push_back(plan);
      push_message(0, 16, 1, now_ns + 4, 1);
      run_plans();
    end
    random_traffic(RandomCycles / 2);

    if (directed_checked < 30) fail($sformatf("only %0d directed checks ran", directed_checked));
    if (rejects_seen < 100) fail($sformatf("only %0d rejects in the run", rejects_seen));
    $display("%0d messages checked, %0d rejects, %0d directed checks", checked, rejects_seen,
             directed_checked);
    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Kill unit testbench
module ptr_kill_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned History = 16;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned ScopeAll = 0;
  localparam int unsigned ScopeSession = 1;
  localparam int unsigned ScopeAccount = 2;
  localparam int unsigned AccountPool = 5;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                    command_valid;
  logic [CsrDataWidth-1:0] command;
  logic                    heartbeat;
  logic [CsrDataWidth-1:0] period;
  logic [            15:0] query_account;
  logic [SessionCount-1:0] session_enable;
  logic                    pin;
  beat_t                   beat_s1;
  logic                    inject_valid;
  logic [             7:0] inject_session;
  logic [            15:0] inject_account;
  logic                    inject_ready;
  logic                    abort;
  logic                    hit_s3;
  logic                    hit_s4;
  logic                    active;
  logic [CsrDataWidth-1:0] state;
  logic                    query_result;

  ptr_kill u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .csr_kill_command_valid_i  (command_valid),
      .csr_kill_command_i        (command),
      .csr_kill_heartbeat_i      (heartbeat),
      .csr_kill_watchdog_period_i(period),
      .csr_kill_query_account_i  (query_account),
      .csr_kill_session_enable_i (session_enable),
      .top_kill_pin_i            (pin),
      .ing_kill_beat_s1_i        (beat_s1),
      .kill_ing_inject_valid_o   (inject_valid),
      .kill_ing_inject_session_o (inject_session),
      .kill_ing_inject_account_o (inject_account),
      .ing_kill_inject_ready_i   (inject_ready),
      .kill_ing_abort_o          (abort),
      .kill_thr_hit_s3_o         (hit_s3),
      .kill_acct_hit_s4_o        (hit_s4),
      .kill_csr_active_o         (active),
      .kill_csr_state_o          (state),
      .kill_csr_query_result_o   (query_result)
  );

  int unsigned error_count = 0;
  longint edge_count = 0;

  function automatic void fail(string what);
    error_count++;
    $error("edge %0d: %s", edge_count, what);
    if (error_count >= ErrorLimit) $fatal(1, "too many mismatches");
  endfunction

  // Reference model of the kill state, written from the specification's section on kill
  typedef struct {
    bit all_host;
    bit all_watchdog;
    bit pin;
    bit [SessionCount-1:0] session;
    bit [AccountCount-1:0] account;
  } kill_state_t;

  kill_state_t now_state;
  kill_state_t state_at[History];
  longint last_change;

  // Kill events by edge, for the abort and the mass cancels
  typedef struct {
    bit valid;
    bit all;
    bit [SessionCount-1:0] session;
    bit account_valid;
    int account;
  } kill_event_t;

  kill_event_t event_at[History];

  // Watchdog
  longint watchdog_start;
  longint unsigned watchdog_period;

  // Waiting mass cancels
  bit [SessionCount-1:0] pending_session;
  bit [AccountCount-1:0] pending_account;
  bit [SessionCount-1:0] service_session;
  int service_account;
  bit service_is_account;
  bit last_group_account;
  int account_next;
  int groups_alternated;
  int accounts_wrapped;

  // Stimulus of the next cycle, decided before the edge that starts it
  bit next_command_valid;
  bit [31:0] next_command;
  bit next_heartbeat;
  bit [31:0] next_period;
  bit next_pin;

  function automatic bit in_scope(kill_state_t s, int session, int account);
    return s.all_host || s.all_watchdog || s.pin || (session < SessionCount && s.session[session])
        || (account < AccountCount && s.account[account]);
  endfunction

  function automatic void model_reset();
    now_state = '{default: 0};
    foreach (state_at[i]) state_at[i] = '{default: 0};
    foreach (event_at[i]) event_at[i] = '{default: 0};
    watchdog_start = 0;
    watchdog_period = 0;
    pending_session = '0;
    pending_account = '0;
    service_session = '0;
    service_account = 0;
    service_is_account = 0;
    last_group_account = 0;
    account_next = 0;
    last_change = 0;
  endfunction

  // Edge n: what the host, the pin and the watchdog did at that edge
  function automatic kill_event_t model_edge(longint n);
    kill_event_t ev;
    bit [1:0] scope;
    int session;
    int account;
    bit kill;
    kill_state_t previous;
    previous = now_state;
    ev = '{default: 0};
    scope = next_command[2:1];
    session = int'(next_command[15:8]);
    account = int'(next_command[31:16]);
    kill = next_command[0];

    if (next_heartbeat || next_period != watchdog_period) watchdog_start = n;
    watchdog_period = next_period;

    // An all-scope unkill while the pin is high does nothing
    if (next_command_valid && scope == ScopeAll && !kill && !next_pin) begin
      now_state.all_host = 0;
      now_state.all_watchdog = 0;
    end
    if (watchdog_period != 0 && !now_state.all_watchdog && n - watchdog_start >= watchdog_period)
    begin
      now_state.all_watchdog = 1;
      ev.all = 1;
    end
    if (next_command_valid && kill && scope == ScopeAll) begin
      now_state.all_host = 1;
      ev.all = 1;
    end
    if (next_command_valid && scope == ScopeSession && session < SessionCount) begin
      now_state.session[session] = kill;
      if (kill) ev.session[session] = 1;
    end
    if (next_command_valid && scope == ScopeAccount && account < AccountCount) begin
      now_state.account[account] = kill;
      if (kill) begin
        ev.account_valid = 1;
        ev.account = account;
      end
    end
    if (next_pin && !now_state.pin) ev.all = 1;
    now_state.pin = next_pin;
    ev.valid = ev.all || ev.account_valid || (|ev.session);
    if (now_state != previous) last_change = n;
    return ev;
  endfunction

  // Mass-cancel request the model expects in the cycle after the current edge. A group runs to
  // its end, session groups and account groups alternate when both wait, and accounts are taken
  // round-robin from the one after the last served.
  function automatic void model_request(output bit valid, output int session, output int account,
                                        output int kind);
    bit accounts_ready;
    valid = 0;
    session = 0;
    account = 0;
    kind = 0;
    accounts_ready = (pending_account != 0) && (session_enable != 0);
    if (service_session != 0) begin
      valid = 1;
      kind = 2;
      for (int s = SessionCount - 1; s >= 0; s--) if (service_session[s]) session = s;
      account = service_is_account ? service_account : 16'hffff;
    end else if (pending_session != 0 && (!accounts_ready || last_group_account)) begin
      valid = 1;
      kind = 1;
      for (int s = SessionCount - 1; s >= 0; s--) if (pending_session[s]) session = s;
      account = 16'hffff;
    end else if (accounts_ready) begin
      valid = 1;
      kind = 3;
      account = -1;
      for (int a = AccountCount - 1; a >= account_next; a--) if (pending_account[a]) account = a;
      if (account < 0) begin
        for (int a = AccountCount - 1; a >= 0; a--) if (pending_account[a]) account = a;
      end
      for (int s = SessionCount - 1; s >= 0; s--) if (session_enable[s]) session = s;
    end
  endfunction

  // Ingress, the part of the framer the kill unit talks to
  typedef struct {
    int session;
    int account;
    int beats;
    int pause_percent;
  } stream_msg_t;

  stream_msg_t stream_q[$];
  bit open;
  bit ended;
  int beats_left;
  bit slot_q;
  bit ready_q;
  bit tvalid;
  bit tlast;
  bit tfirst;
  stream_msg_t current;
  longint first_edge[History];
  stream_msg_t first_msg[History];
  longint fires[$];
  int fire_sessions[$];
  int fire_accounts[$];
  int messages_checked = 0;
  int hits_seen = 0;
  int aborts_taken = 0;

  function automatic void stream_reset();
    stream_q.delete();
    open = 0;
    ended = 0;
    beats_left = 0;
    slot_q = 0;
    ready_q = 0;
    tvalid = 0;
    foreach (first_edge[i]) first_edge[i] = -1;
  endfunction

  // Next beat offered to the framer in this cycle
  function automatic void offer();
    tvalid = 0;
    tfirst = 0;
    tlast = 0;
    if (open) begin
      if ($urandom_range(99) < current.pause_percent) return;
      tvalid = 1;
      tlast = beats_left == 1;
    end else if (stream_q.size() > 0) begin
      if ($urandom_range(99) < stream_q[0].pause_percent) return;
      tvalid = 1;
      tfirst = 1;
      tlast = stream_q[0].beats == 1;
    end
  endfunction

  // The edge that ends this cycle, as the framer sees it
  function automatic void stream_edge(longint n, bit request_valid, bit abort_now);
    bit accept;
    bit abort_take;
    bit slot_d;
    accept = tvalid && ready_q;
    abort_take = abort_now && open && !ended && !(accept && tlast);
    first_edge[n%History] = -1;
    if (accept) begin
      if (tfirst) begin
        current = stream_q.pop_front();
        beats_left = current.beats;
        open = 1;
        ended = 0;
        first_edge[n%History] = n;
        first_msg[n%History] = current;
      end
      beats_left--;
      if (tlast) begin
        open = 0;
        ended = 0;
      end
    end
    if (abort_take) begin
      ended = 1;
      aborts_taken++;
    end
    slot_d = request_valid && (!open || ended);
    ready_q = !slot_d;
    slot_q = slot_d;
  endfunction

  // One cycle: drive, sample at the falling edge, then apply the edge that ends it
  task automatic run_cycle();
    kill_event_t ev;
    kill_state_t seen;
    bit want_valid;
    int want_session;
    int want_account;
    int want_kind;
    bit fire;
    bit valid_seen;
    bit abort_seen;
    longint n;

    // Inputs of the cycle after edge n
    n = edge_count;
    command_valid = next_command_valid;
    command = next_command;
    heartbeat = next_heartbeat;
    period = next_period;
    pin = next_pin;
    ev = model_edge(n);
    event_at[n%History] = ev;
    state_at[n%History] = now_state;
    beat_s1 = '0;
    if (first_edge[n%History] == n) begin
      beat_s1.valid = 1'b1;
      beat_s1.first = 1'b1;
      beat_s1.msg.header.session = 8'(first_msg[n%History].session);
      beat_s1.msg.header.account = 16'(first_msg[n%History].account);
    end
    inject_ready = slot_q;
    if ($urandom_range(3) == 0) query_account = 16'(pick_account());
    offer();
    model_request(want_valid, want_session, want_account, want_kind);

    @(negedge clk);

    // Messages accepted at n - 2 and n - 3 against the state of four edges before them
    for (int back = 2; back <= 3; back++) begin
      longint t;
      bit want_hit;
      t = n - back;
      if (t >= 4 && first_edge[t%History] == t) begin
        seen = state_at[(t-4)%History];
        want_hit = in_scope(seen, first_msg[t%History].session, first_msg[t%History].account);
        if (((back == 2) ? hit_s3 : hit_s4) !== want_hit) begin
          fail($sformatf("hit in cycle %0d of the message at edge %0d is %b, expected %b",
                         back + 1, t, (back == 2) ? hit_s3 : hit_s4, want_hit));
        end
        if (back == 3) begin
          messages_checked++;
          if (want_hit) hits_seen++;
        end
      end else if (((back == 2) ? hit_s3 : hit_s4) !== 1'b0) begin
        fail($sformatf("hit in cycle %0d with no message", back + 1));
      end
    end

    // The abort comes in the cycle that ends at k + 8
    if (abort !== (n >= 7 && event_at[(n-7)%History].valid)) begin
      fail($sformatf("abort is %b, kill event at %0d is %b", abort, n - 7,
                     event_at[(n-7)%History].valid));
    end

    // Mass-cancel request
    if (inject_valid !== want_valid) begin
      fail($sformatf("inject valid %b, expected %b", inject_valid, want_valid));
    end else if (want_valid && (inject_session != 8'(want_session)
                                || inject_account != 16'(want_account))) begin
      fail($sformatf("inject session %0d account %h, expected %0d %h", inject_session,
                     inject_account, want_session, want_account));
    end

    // Register view, exact once four edges have passed since the last change
    if (n - last_change >= 4) begin
      bit [31:0] want_state;
      want_state = '0;
      want_state[0] = now_state.all_host || now_state.all_watchdog || now_state.pin;
      want_state[1] = now_state.pin;
      want_state[2] = now_state.all_watchdog;
      want_state[8+:SessionCount] = now_state.session;
      if (state !== want_state) fail($sformatf("KILL_STATE %h, expected %h", state, want_state));
      if (active !== (want_state[0] || (|now_state.session) || (|now_state.account))) begin
        fail("kill active bit differs");
      end
      if (query_result !== (32'(query_account) < AccountCount
                            && now_state.account[query_account[AccountWidth-1:0]])) begin
        fail("KILL_QUERY_RESULT differs");
      end
    end

    // The edge that ends the cycle
    fire = want_valid && slot_q;
    valid_seen = inject_valid;
    abort_seen = abort;
    @(posedge clk);
    #1;
    edge_count++;
    n = edge_count;
    if (fire) begin
      fires.push_back(n);
      fire_sessions.push_back(want_session);
      fire_accounts.push_back(want_account);
      case (want_kind)
        1: begin
          if (last_group_account) groups_alternated++;
          service_session = pending_session;
          service_session[want_session] = 0;
          service_is_account = 0;
          last_group_account = 0;
          pending_session = '0;
        end
        2: service_session[want_session] = 0;
        3: begin
          if (want_account < account_next) accounts_wrapped++;
          service_account = want_account;
          service_session = session_enable;
          service_session[want_session] = 0;
          service_is_account = 1;
          last_group_account = 1;
          account_next = (want_account + 1) % AccountCount;
          pending_account[want_account] = 0;
        end
        default: ;
      endcase
    end
    if (session_enable == 0) pending_account = '0;
    if (n >= 6 && event_at[(n-6)%History].valid) begin
      kill_event_t joined;
      bit [SessionCount-1:0] joined_sessions;
      joined = event_at[(n-6)%History];
      joined_sessions = joined.session;
      if (joined.all) joined_sessions |= session_enable;
      // A session cancel still waiting in the session group in service is not added again
      if (!service_is_account) joined_sessions &= ~service_session;
      pending_session |= joined_sessions;
      if (joined.account_valid) pending_account[joined.account] = 1;
    end
    stream_edge(n, valid_seen, abort_seen);
    next_command_valid = 0;
    next_heartbeat = 0;
  endtask

  function automatic int pick_account();
    int unsigned pick;
    pick = $urandom_range(AccountPool);
    return (pick == AccountPool) ? AccountCount - 1 : 3 + int'(pick);
  endfunction

  task automatic host(int unsigned scope, bit kill, int session = 0, int account = 0);
    next_command_valid = 1;
    next_command = {16'(account), 8'(session), 5'($urandom), 2'(scope), kill};
    run_cycle();
  endtask

  task automatic cycles(int n);
    repeat (n) run_cycle();
  endtask

  task automatic one_beat_messages(int n, int session, int account);
    repeat (n) stream_q.push_back('{session, account, 1, 0});
  endtask

  task automatic reset();
    rst_n = 1'b0;
    model_reset();
    stream_reset();
    next_command_valid = 0;
    next_command = '0;
    next_heartbeat = 0;
    next_period = '0;
    next_pin = 0;
    command_valid = 0;
    heartbeat = 0;
    period = '0;
    pin = 0;
    beat_s1 = '0;
    inject_ready = 0;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    edge_count = 0;
    ready_q = 1;
  endtask

  // Check that the mass cancels since a given point left at the given edges
  task automatic expect_fires(longint first, int count, string what);
    int found;
    found = 0;
    foreach (fires[i]) begin
      if (fires[i] >= first && fires[i] < first + count) found++;
    end
    if (found != count || (fires.size() > 0 && fires[fires.size()-1] >= first + count)) begin
      foreach (fires[i]) $display("fire at %0d session %0d", fires[i], fire_sessions[i]);
      fail($sformatf("%s: %0d mass cancels from edge %0d, expected %0d", what, found, first,
                     count));
    end
    fires.delete();
    fire_sessions.delete();
    fire_accounts.delete();
  endtask

  // Directed cases
  task automatic case_scopes();
    longint k;
    int enabled;
    enabled = $countones(session_enable);

    // All-scope: messages at k + 3 and k + 4 on both sides of the rule
    one_beat_messages(12, 0, 3);
    k = edge_count;
    host(ScopeAll, 1);
    cycles(20);
    expect_fires(k + 8, enabled, "all-scope kill");
    host(ScopeAll, 0);
    cycles(8);

    // Session kill, a message of that session and one of another
    k = edge_count;
    host(ScopeSession, 1, SessionCount - 1);
    cycles(6);
    one_beat_messages(2, SessionCount - 1, 3);
    one_beat_messages(2, 0, 3);
    cycles(14);
    expect_fires(k + 8, 1, "session kill");
    host(ScopeSession, 0, SessionCount - 1);
    cycles(8);

    // Account kill, then its unkill, then the query
    k = edge_count;
    host(ScopeAccount, 1, 0, 5);
    one_beat_messages(10, 0, 5);
    one_beat_messages(4, 0, 6);
    cycles(24);
    expect_fires(k + 8, enabled, "account kill");
    query_account = 16'd5;
    cycles(2);
    host(ScopeAccount, 0, 0, 5);
    one_beat_messages(8, 0, 5);
    cycles(16);

    // A session past the count and a scope of 3 change nothing
    host(ScopeSession, 1, 200);
    host(3, 1, 0, 5);
    cycles(16);
    expect_fires(0, 0, "ignored commands");
  endtask

  task automatic case_pin();
    longint k;
    k = edge_count;
    next_pin = 1;
    one_beat_messages(10, 0, 4);
    cycles(2);
    // An all-scope unkill while the pin is high is ignored, so the host kill stays after it
    host(ScopeAll, 1);
    cycles(3);
    host(ScopeAll, 0);
    cycles(20);
    next_pin = 0;
    cycles(10);
    if (!state[0]) fail("all-scope host kill lost to an unkill under the pin");
    host(ScopeAll, 0);
    one_beat_messages(6, 0, 4);
    cycles(16);
    if (state[0]) fail("all-scope kill still set after the unkill");
    fires.delete();
  endtask

  task automatic case_watchdog();
    longint k;
    next_period = 32'd20;
    run_cycle();
    for (int i = 0; i < 6; i++) begin
      cycles(18);
      next_heartbeat = 1;
      run_cycle();
    end
    if (now_state.all_watchdog) fail("watchdog fired with heartbeats every 19 edges");

    // A heartbeat in the expiry cycle wins
    cycles(19);
    next_heartbeat = 1;
    run_cycle();
    cycles(1);
    if (now_state.all_watchdog || state[2]) fail("watchdog fired on the heartbeat edge");

    // Without heartbeats it fires 20 edges after the last one
    k = edge_count;
    cycles(30);
    if (!now_state.all_watchdog) fail("watchdog did not fire");

    // An unkill with no heartbeat since lets it fire again at the unkill edge
    cycles(25);
    host(ScopeAll, 0);
    if (!now_state.all_watchdog) fail("watchdog did not fire again at the unkill");

    // Also when the unkill comes sooner after the expiry than one period
    cycles(5);
    host(ScopeAll, 0);
    cycles(2);
    if (!now_state.all_watchdog || !state[2]) fail("watchdog kill cleared by an early unkill");
    cycles(10);
    next_heartbeat = 1;
    run_cycle();
    host(ScopeAll, 0);
    next_period = 32'd0;
    cycles(40);
    if (now_state.all_watchdog) fail("watchdog fired while off");
    fires.delete();
  endtask

  // Worst case of the mass-cancel bound. Account 0 is killed, its cancels start, every other
  // account is killed, and account 0 is killed again, so its second turn comes after every other
  // account, while all-scope and session kills come again and again. Its second mass cancels
  // must still all be injected by k + 8 + (2 x AccountCount + 1) x SessionCount.
  task automatic case_bound();
    longint k;
    longint bound;
    longint last_fire;
    longint last_other;
    int enabled;
    int per_account[int];
    int all_scope;
    enabled = $countones(session_enable);
    fires.delete();
    fire_sessions.delete();
    fire_accounts.delete();
    host(ScopeAccount, 1, 0, 0);
    cycles(8);
    for (int a = 1; a < AccountCount; a++) begin
      host(ScopeAccount, 1, 0, a);
      if (a % 3 == 0) host(ScopeAll, (a % 6) == 0);
      if (a % 5 == 0) host(ScopeSession, 1, a % SessionCount);
    end
    k = edge_count;
    host(ScopeAccount, 1, 0, 0);
    bound = k + 8 + (2 * AccountCount + 1) * SessionCount;
    while (edge_count <= bound + 8) begin
      host(ScopeAll, 1);
      cycles(2);
      host(ScopeAll, 0);
      cycles(2);
    end
    for (int s = 0; s < SessionCount; s++) host(ScopeSession, 0, s);
    for (int a = 0; a < AccountCount; a++) host(ScopeAccount, 0, 0, a);
    last_fire = 0;
    last_other = 0;
    all_scope = 0;
    foreach (fires[i]) begin
      if (fire_accounts[i] == 16'hffff) begin
        all_scope++;
      end else begin
        per_account[fire_accounts[i]]++;
        if (fire_accounts[i] == 0) last_fire = fires[i];
        else last_other = fires[i];
      end
    end
    if (per_account.num() != AccountCount) begin
      fail($sformatf("mass cancels for %0d accounts, expected %0d", per_account.num(),
                     AccountCount));
    end
    foreach (per_account[a]) begin
      if (per_account[a] != ((a == 0) ? 2 * enabled : enabled)) begin
        fail($sformatf("account %0d sent %0d mass cancels", a, per_account[a]));
      end
    end
    if (last_fire == 0 || last_fire > bound) begin
      fail($sformatf("account 0 done at edge %0d, bound %0d", last_fire, bound));
    end
    if (last_fire < last_other) fail("account 0 was not served after every other account");
    if (all_scope < 4 * enabled) fail("too few all-scope mass cancels in the bound case");
    $display("bound case: account 0 done %0d edges after its kill, bound %0d, %0d all-scope cancels",
             last_fire - k, bound - k, all_scope);
    cycles(8);
    fires.delete();
    fire_sessions.delete();
    fire_accounts.delete();
  endtask

  // A message paused at the kill is aborted at k + 8, and the mass cancels follow at once
  task automatic case_abort();
    longint k;
    int enabled;
    enabled = $countones(session_enable);
    stream_q.push_back('{0, 3, 40, 0});
    cycles(3);
    current.pause_percent = 100;
    cycles(3);
    k = edge_count;
    host(ScopeAll, 1);
    cycles(6);
    current.pause_percent = 0;
    cycles(30);
    expect_fires(k + 9, enabled, "after an abort");
    host(ScopeAll, 0);
    cycles(10);

    // A message that ends at k + 8 is not aborted and the cancels follow it
    stream_q.push_back('{0, 3, 9, 0});
    cycles(1);
    k = edge_count;
    host(ScopeAll, 1);
    cycles(30);
    expect_fires(k + 9, enabled, "behind a message ending at k + 8");
    host(ScopeAll, 0);
    cycles(10);
  endtask

  // Clearing every session enable drops the waiting accounts at once, also one edge before their
  // group starts, while a session group in service runs to its end
  task automatic case_drop();
    longint k;
    int enabled;
    enabled = $countones(session_enable);
    fires.delete();

    // Account 2 waits from k + 6 and its group would start at k + 8
    k = edge_count;
    host(ScopeAccount, 1, 0, 2);
    cycles(6);
    session_enable = '0;
    cycles(12);
    expect_fires(k + 8, 0, "account dropped before its group");
    session_enable = '1;
    cycles(12);
    expect_fires(k, 0, "dropped account after the sessions return");

    // Behind a session group, one edge before the account group
    k = edge_count;
    host(ScopeAll, 1);
    host(ScopeAccount, 1, 0, 2);
    cycles(6 + enabled - 1);
    session_enable = '0;
    cycles(12);
    expect_fires(k + 8, enabled, "account dropped behind a session group");
    session_enable = '1;
    host(ScopeAll, 0);
    host(ScopeAccount, 0, 0, 2);
    cycles(12);
    expect_fires(k, 0, "after the drop behind a session group");
  endtask

  // Random commands, pin and heartbeats under traffic with pauses
  task automatic random_run(int n);
    for (int i = 0; i < n; i++) begin
      int unsigned pick;
      pick = $urandom_range(999);
      if (pick < 12) begin
        int unsigned scope;
        scope = $urandom_range(2);
        next_command_valid = 1;
        next_command = {16'(pick_account()), 8'($urandom_range(SessionCount)), 5'($urandom),
                        2'(scope), 1'($urandom_range(99) < 40)};
      end else if (pick < 14 || (next_pin && pick < 40)) begin
        next_pin = !next_pin;
      end else if (pick < 40) begin
        next_heartbeat = 1;
      end else if (pick < 41) begin
        next_period = ($urandom_range(3) == 0) ? 0 : $urandom_range(400, 20);
      end
      if ($urandom_range(999) < 3) session_enable = SessionCount'($urandom);
      if (stream_q.size() < 4) begin
        stream_q.push_back('{$urandom_range(SessionCount - 1), pick_account(),
                             ($urandom_range(3) == 0) ? $urandom_range(40, 2) : 1,
                             ($urandom_range(9) == 0) ? 60 : 5});
      end
      run_cycle();
    end
  endtask

  initial begin
    session_enable = '1;
    query_account = '0;
    reset();
    case_scopes();
    case_drop();
    case_pin();
    case_watchdog();
    case_abort();
    case_bound();
    session_enable = SessionCount'(1);
    case_scopes();
    session_enable = '1;
    random_run(RandomCycles / 2);

    // Reset in mid-traffic, then a kill in the first cycle after it
    #3;
    reset();
    host(ScopeAll, 1);
    one_beat_messages(8, 0, 3);
    cycles(20);
    host(ScopeAll, 0);
    random_run(RandomCycles / 2);

    if (groups_alternated == 0 || accounts_wrapped == 0) fail("group rotation never seen");
    if (messages_checked < 4000 || hits_seen < 500 || messages_checked - hits_seen < 500
        || aborts_taken < 20) begin
      fail($sformatf("too little seen: %0d messages, %0d hits, %0d aborts", messages_checked,
                     hits_seen, aborts_taken));
    end
    $display("%0d messages checked, %0d in scope, %0d aborts taken", messages_checked, hits_seen,
             aborts_taken);
    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Kill unit: kill state by scope, watchdog, abort and mass-cancel requests
//
// Host commands, the synchronized pin and the watchdog all reach the kill state at the edge
// after the kill edge k. A copy of that state delayed to edge k + 4 is what new messages are
// judged against, and a delay line of kill events drives the abort at k + 8 and the mass-cancel
// requests. Waiting mass cancels are kept as one bit per session for the all-scope and session
// kills and one bit per account for the account kills, so no number of kills can overflow them,
// and they are served in groups that alternate, so each waits a bounded number of cycles.
module ptr_kill
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    csr_kill_command_valid_i,
    input logic [CsrDataWidth-1:0] csr_kill_command_i,
    input logic                    csr_kill_heartbeat_i,
    input logic [CsrDataWidth-1:0] csr_kill_watchdog_period_i,
    input logic [            15:0] csr_kill_query_account_i,
    input logic [SessionCount-1:0] csr_kill_session_enable_i,
    input logic                    top_kill_pin_i,

    input beat_t ing_kill_beat_s1_i,

    output logic        kill_ing_inject_valid_o,
    output logic [ 7:0] kill_ing_inject_session_o,
    output logic [15:0] kill_ing_inject_account_o,
    input  logic        ing_kill_inject_ready_i,
    output logic        kill_ing_abort_o,

    output logic kill_thr_hit_s3_o,
    output logic kill_acct_hit_s4_o,

    output logic                    kill_csr_active_o,
    output logic [CsrDataWidth-1:0] kill_csr_state_o,
    output logic                    kill_csr_query_result_o
);

  localparam int unsigned ScopeAll = 0;
  localparam int unsigned ScopeSession = 1;
  localparam int unsigned ScopeAccount = 2;
  localparam int unsigned SeenDelay = 3;
  localparam int unsigned PendingStage = 4;
  localparam int unsigned AbortStage = 6;
  localparam int unsigned EventStages = AbortStage + 1;
  localparam logic [15:0] InjectAllAccount = 16'hffff;
  localparam int unsigned StateAll = 0;
  localparam int unsigned StatePin = 1;
  localparam int unsigned StateWatchdog = 2;
  localparam int unsigned StateSessionLsb = 8;

  typedef struct packed {
    logic kill;
    logic [1:0] scope;
    logic [7:0] session;
    logic [15:0] account;
  } command_t;

  // Host command, decoded
  command_t                    command;
  logic                        command_all;
  logic                        command_session;
  logic                        command_account;
  logic                        session_in_range;
  logic                        account_in_range;
  logic     [SessionWidth-1:0] command_session_index;
  logic     [AccountWidth-1:0] command_account_index;

  assign command.kill = csr_kill_command_i[0];
  assign command.scope = csr_kill_command_i[2:1];
  assign command.session = csr_kill_command_i[15:8];
  assign command.account = csr_kill_command_i[31:16];

  assign session_in_range = 32'(command.session) < SessionCount;
  assign account_in_range = 32'(command.account) < AccountCount;
  assign command_session_index = command.session[SessionWidth-1:0];
  assign command_account_index = command.account[AccountWidth-1:0];

  assign command_all = csr_kill_command_valid_i && (command.scope == 2'(ScopeAll));
  assign command_session = csr_kill_command_valid_i && (command.scope == 2'(ScopeSession))
      && session_in_range;
  assign command_account = csr_kill_command_valid_i && (command.scope == 2'(ScopeAccount))
      && account_in_range;

  // Pin, one more flop so that it reaches the state with the other sources
  logic pin_q;
  logic pin_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= 1'b0;
    end else begin
      pin_q <= top_kill_pin_i;
    end
  end

  assign pin_rise = top_kill_pin_i && !pin_q;

  // An all-scope unkill while the synchronized pin is high is ignored whole
  logic all_unkill;

  assign all_unkill = command_all && !command.kill && !top_kill_pin_i;

  // Watchdog. The count is the number of edges since the last heartbeat, and a heartbeat seen
  // in this cycle was taken at the edge that starts it, so it counts as zero and wins over an
  // expiry at that edge. A new period restarts the count the same way. The count runs on past
  // an expiry, so an all-scope unkill with no heartbeat since finds it expired and the watchdog
  // sets its kill again at the unkill's edge.
  logic                    all_host_q;
  logic                    all_watchdog_q;
  logic [CsrDataWidth-1:0] watchdog_period_q;
  logic [CsrDataWidth-1:0] watchdog_count_q;
  logic [CsrDataWidth-1:0] watchdog_count;
  logic                    watchdog_restart;
  logic                    watchdog_armed;
  logic                    watchdog_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_period_q <= '0;
    end else begin
      watchdog_period_q <= csr_kill_watchdog_period_i;
    end
  end

  assign watchdog_restart = csr_kill_heartbeat_i
      || (csr_kill_watchdog_period_i != watchdog_period_q);
  assign watchdog_count = watchdog_restart ? '0 : watchdog_count_q;
  assign watchdog_armed = !all_watchdog_q || all_unkill;
  assign watchdog_fire = (csr_kill_watchdog_period_i != '0) && watchdog_armed
      && (watchdog_count >= csr_kill_watchdog_period_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_count_q <= '0;
    end else if (watchdog_count != '1) begin
      watchdog_count_q <= watchdog_count + 1'b1;
    end
  end

  // Kill state as the registers show it
  logic [SessionCount-1:0] session_q;
  logic [AccountCount-1:0] account_q;
  logic                    all_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_host_q <= 1'b0;
      all_watchdog_q <= 1'b0;
    end else begin
      if (command_all && command.kill) begin
        all_host_q <= 1'b1;
      end else if (all_unkill) begin
        all_host_q <= 1'b0;
      end
      if (watchdog_fire) begin
        all_watchdog_q <= 1'b1;
      end else if (all_unkill) begin
        all_watchdog_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
    end else if (command_session) begin
      session_q[command_session_index] <= command.kill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      account_q <= '0;
    end else if (command_account) begin
      account_q[command_account_index] <= command.kill;
    end
  end

  assign all_now = all_host_q || all_watchdog_q || pin_q;

  // State seen by new messages, three edges behind the registers
  typedef struct packed {
    logic all;
    logic [SessionCount-1:0] session;
    logic account_valid;
    logic account_kill;
    logic [AccountWidth-1:0] account;
  } seen_step_t;

  seen_step_t                    seen_step_d;
  seen_step_t [   SeenDelay-1:0] seen_step_q;
  logic                          seen_all;
  logic       [SessionCount-1:0] seen_session;
  logic       [AccountCount-1:0] seen_account_q;

  // The account step is registered with the command, so it enters the delay line together
  // with the state it changed and is applied one stage before the end
  logic                          account_step_valid_q;
  logic                          account_step_kill_q;
  logic       [AccountWidth-1:0] account_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      account_step_valid_q <= 1'b0;
      account_step_kill_q  <= 1'b0;
      account_step_q       <= '0;
    end else begin
      account_step_valid_q <= command_account;
      account_step_kill_q  <= command.kill;
      account_step_q       <= command_account_index;
    end
  end

  always_comb begin
    seen_step_d.all           = all_now;
    seen_step_d.session       = session_q;
    seen_step_d.account_valid = account_step_valid_q;
    seen_step_d.account_kill  = account_step_kill_q;
    seen_step_d.account       = account_step_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_step_q <= '0;
    end else begin
      seen_step_q[0] <= seen_step_d;
      for (int unsigned stage = 1; stage < SeenDelay; stage++) begin
        seen_step_q[stage] <= seen_step_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_account_q <= '0;
    end else if (seen_step_q[SeenDelay-2].account_valid) begin
      seen_account_q[seen_step_q[SeenDelay-2].account] <= seen_step_q[SeenDelay-2].account_kill;
    end
  end

  assign seen_all     = seen_step_q[SeenDelay-1].all;
  assign seen_session = seen_step_q[SeenDelay-1].session;

  // Scope of a new message, cycle 1
  beat_t                    beat_s1;
  logic                     hit_s1;
  logic                     hit_s2;
  logic                     hit_s3;
  logic                     hit_s4;
  logic  [SessionWidth-1:0] beat_session;
  logic  [AccountWidth-1:0] beat_account;
  logic                     beat_session_ok;
  logic                     beat_account_ok;

  assign beat_s1 = ing_kill_beat_s1_i;
  assign beat_session = beat_s1.msg.header.session[SessionWidth-1:0];
  assign beat_account = beat_s1.msg.header.account[AccountWidth-1:0];
  assign beat_session_ok = 32'(beat_s1.msg.header.session) < SessionCount;
  assign beat_account_ok = 32'(beat_s1.msg.header.account) < AccountCount;

  assign hit_s1 = beat_s1.valid && beat_s1.first && !beat_s1.inject
      && (seen_all || (beat_session_ok && seen_session[beat_session])
          || (beat_account_ok && seen_account_q[beat_account]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_s2 <= 1'b0;
      hit_s3 <= 1'b0;
      hit_s4 <= 1'b0;
    end else begin
      hit_s2 <= hit_s1;
      hit_s3 <= hit_s2;
      hit_s4 <= hit_s3;
    end
  end

  assign kill_thr_hit_s3_o  = hit_s3;
  assign kill_acct_hit_s4_o = hit_s4;

  // Kill events, delayed to the abort and the mass-cancel requests
  typedef struct packed {
    logic kill;
    logic all;
    logic [SessionCount-1:0] session;
    logic account_valid;
    logic [AccountWidth-1:0] account;
  } event_t;

  event_t                   event_d;
  event_t [EventStages-1:0] event_q;

  always_comb begin
    event_d = '0;
    event_d.all = pin_rise || watchdog_fire || (command_all && command.kill);
    if (command_session && command.kill) begin
      event_d.session[command_session_index] = 1'b1;
    end
    event_d.account_valid = command_account && command.kill;
    event_d.account = command_account_index;
    event_d.kill = event_d.all || event_d.account_valid || (|event_d.session);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q[0] <= event_d;
      for (int unsigned stage = 1; stage < EventStages; stage++) begin
        event_q[stage] <= event_q[stage-1];
      end
    end
  end

  // The framer ignores an abort when no message is open or its last beat comes at this edge
  assign kill_ing_abort_o = event_q[AbortStage].kill;

  // Waiting mass cancels
  event_t                    pending_event;
  logic   [SessionCount-1:0] pending_session_q;
  logic   [AccountCount-1:0] pending_account_q;

  assign pending_event = event_q[PendingStage];

  // Lowest set bit, as an index
  function automatic logic [SessionWidth-1:0] first_session(input logic [SessionCount-1:0] bits);
    logic [SessionWidth-1:0] index;
    index = '0;
    for (int s = SessionCount - 1; s >= 0; s--) begin
      if (bits[s]) begin
        index = SessionWidth'(s);
      end
    end
    return index;
  endfunction

  // The account search runs in two levels of GroupWidth bits, so its depth grows with the log
  // of the account count rather than with the count
  localparam int unsigned GroupWidth = 32;
  localparam int unsigned GroupCount = (AccountCount + GroupWidth - 1) / GroupWidth;
  localparam int unsigned GroupIndexWidth = (GroupCount > 1) ? $clog2(GroupCount) : 1;
  localparam int unsigned MemberWidth = $clog2(GroupWidth);

  function automatic logic [MemberWidth-1:0] first_member(input logic [GroupWidth-1:0] bits);
    logic [MemberWidth-1:0] index;
    index = '0;
    for (int m = GroupWidth - 1; m >= 0; m--) begin
      if (bits[m]) begin
        index = MemberWidth'(m);
      end
    end
    return index;
  endfunction

  function automatic logic [AccountWidth-1:0] first_account(input logic [AccountCount-1:0] bits);
    logic [GroupCount*GroupWidth-1:0] padded;
    logic [           GroupCount-1:0] group_any;
    logic [      GroupIndexWidth-1:0] group;
    logic [           GroupWidth-1:0] members;
    padded = (GroupCount * GroupWidth)'(bits);
    for (int g = 0; g < GroupCount; g++) begin
      group_any[g] = |padded[g*GroupWidth+:GroupWidth];
    end
    group = '0;
    for (int g = GroupCount - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GroupIndexWidth'(g);
      end
    end
    members = padded[group*GroupWidth+:GroupWidth];
    return AccountWidth'({group, first_member(members)});
  endfunction

  // Groups. A group is either every waiting session cancel, taken at once, or one account over
  // the sessions enabled when its turn comes. A group runs to its end, and when both kinds wait
  // the groups alternate, with the accounts taken round-robin from the one after the last served.
  // That keeps the wait of every mass cancel bounded however often kills come.
  logic [SessionCount-1:0] service_session_q;
  logic                    service_account_valid_q;
  logic [AccountWidth-1:0] service_account_q;
  logic                    last_group_account_q;
  logic [AccountWidth-1:0] account_next_q;
  logic                    service_busy;
  logic                    accounts_ready;
  logic                    start_sessions;
  logic                    start_account;
  logic                    drop_accounts;
  logic [AccountCount-1:0] accounts_ahead;
  logic [AccountWidth-1:0] next_account;

  assign service_busy = |service_session_q;
  assign accounts_ready = (|pending_account_q) && (|csr_kill_session_enable_i);
  assign start_sessions = !service_busy && (|pending_session_q)
      && (!accounts_ready || last_group_account_q);
  assign start_account = !service_busy && accounts_ready && !start_sessions;

  // With no session enabled an account has nothing to send, so every waiting one is dropped
  assign drop_accounts = !(|csr_kill_session_enable_i);

  always_comb begin
    for (int unsigned account = 0; account < AccountCount; account++) begin
      accounts_ahead[account] = pending_account_q[account]
          && (AccountWidth'(account) >= account_next_q);
    end
  end

  assign next_account = first_account((|accounts_ahead) ? accounts_ahead : pending_account_q);

  // Request of this cycle
  logic                    inject_fire;
  logic [SessionCount-1:0] request_sessions;
  logic [SessionWidth-1:0] request_session;
  logic [            15:0] request_account;

  always_comb begin
    request_sessions = service_session_q;
    request_account  = service_account_valid_q ? 16'(service_account_q) : InjectAllAccount;
    if (start_sessions) begin
      request_sessions = pending_session_q;
      request_account  = InjectAllAccount;
    end else if (start_account) begin
      request_sessions = csr_kill_session_enable_i;
      request_account  = 16'(next_account);
    end
  end

  assign request_session = first_session(request_sessions);

  assign kill_ing_inject_valid_o = service_busy || start_sessions || start_account;
  assign kill_ing_inject_session_o = 8'(request_session);
  assign kill_ing_inject_account_o = request_account;
  assign inject_fire = kill_ing_inject_valid_o && ing_kill_inject_ready_i;

  // Group state after this edge
  logic [SessionCount-1:0] service_session_d;
  logic [SessionCount-1:0] served;

  always_comb begin
    served = '0;
    served[request_session] = 1'b1;
    service_session_d = service_session_q;
    if (inject_fire) begin
      service_session_d = request_sessions & ~served;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_session_q       <= '0;
      service_account_valid_q <= 1'b0;
      service_account_q       <= '0;
      last_group_account_q    <= 1'b0;
      account_next_q          <= '0;
    end else begin
      service_session_q <= service_session_d;
      if (inject_fire && start_sessions) begin
        service_account_valid_q <= 1'b0;
        last_group_account_q    <= 1'b0;
      end else if (inject_fire && start_account) begin
        service_account_valid_q <= 1'b1;
        service_account_q       <= next_account;
        last_group_account_q    <= 1'b1;
        account_next_q          <= next_account + 1'b1;
      end
    end
  end

  // A kill sets its bits after the started group is taken out, so it is never lost. A session
  // cancel still waiting in the session group in service is not added a second time.
  logic [SessionCount-1:0] session_set;
  logic [SessionCount-1:0] session_taken;
  logic [AccountCount-1:0] account_set;
  logic [AccountCount-1:0] account_taken;

  always_comb begin
    session_set = pending_event.session;
    if (pending_event.all) begin
      session_set |= csr_kill_session_enable_i;
    end
    if ((inject_fire && start_sessions) || (service_busy && !service_account_valid_q)) begin
      session_set &= ~service_session_d;
    end
    session_taken = (inject_fire && start_sessions) ? pending_session_q : '0;
    account_set   = '0;
    if (pending_event.account_valid) begin
      account_set[pending_event.account] = 1'b1;
    end
    account_taken = '0;
    if (drop_accounts) begin
      account_taken = '1;
    end else if (inject_fire && start_account) begin
      account_taken[next_account] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_session_q <= '0;
      pending_account_q <= '0;
    end else begin
      pending_session_q <= (pending_session_q & ~session_taken) | session_set;
      pending_account_q <= (pending_account_q & ~account_taken) | account_set;
    end
  end

  // Register view
  always_comb begin
    kill_csr_state_o = '0;
    kill_csr_state_o[StateAll] = all_now;
    kill_csr_state_o[StatePin] = pin_q;
    kill_csr_state_o[StateWatchdog] = all_watchdog_q;
    kill_csr_state_o[StateSessionLsb+:SessionCount] = session_q;
  end

  assign kill_csr_active_o = all_now || (|session_q) || (|account_q);
  assign kill_csr_query_result_o = (32'(csr_kill_query_account_i) < AccountCount)
      && account_q[csr_kill_query_account_i[AccountWidth-1:0]];

  // Only the header of first beats is read here
  logic unused_beat;

  assign unused_beat = ^{csr_kill_command_i[7:3], pending_event.kill,beat_s1.last, beat_s1.discard, beat_s1.frame_error, beat_s1.msg_reason,
                         beat_s1.index, beat_s1.msg.tag, beat_s1.msg.sof_time,
                         beat_s1.msg.header.msg_type, beat_s1.msg.header.count,
                         beat_s1.msg.header.seq_num, beat_s1.msg.header.flags,
                         beat_s1.msg.header.client_id, beat_s1.entry_valid, beat_s1.entry_index,
                         beat_s1.keep, beat_s1.data};

endmodule

// Account records and select stage unit testbench

// The checks keep the model with blocking assignments in order within an edge, counters start
// from a declared value, the checks sample the reset, and helpers take whole records but read
// only some fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_acct_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned InitLimit = AccountCount + 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned HotCount = 4;
  localparam int unsigned CopyCount = 2;
  localparam int unsigned PendingDepth = 2 * UpdateQueueDepth;
  localparam int unsigned VerdictDelay = StageSelect;
  localparam int unsigned LongMessage = 8 * UpdateQueueDepth;
  localparam int unsigned RecoverLimit = 4 * PendingDepth;

  typedef enum int unsigned {
    PhaseIdle,
    PhaseRandom,
    PhasePaced,
    PhaseFullRate,
    PhaseRecover,
    PhaseSweep,
    PhaseCount
  } phase_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test. The testbench delays the beat to the sum stage and supplies the lane
  // results there.
  beat_t                        beat_s1;
  update_t                      update_s1;
  beat_t                        beat_s2;
  beat_t                        beat_s3;
  beat_t                        beat_s4;
  lane_result_t [LaneCount-1:0] lane_result_s1;
  lane_result_t [LaneCount-1:0] lane_result_s2;
  lane_result_t [LaneCount-1:0] lane_result_s3;
  lane_result_t [LaneCount-1:0] lane_result_s4;
  verdict_t                     verdict_s6;
  logic         [LaneCount-1:0] loop_squash_s5;

  // Verdicts of the kill unit, the throttle and the open-order table, drawn with the beat and
  // delayed to the cycle in which each one is due
  typedef struct packed {
    logic killed;
    logic throttled;
    reason_e ord_reason;
    logic [LaneCount-1:0] capacity;
    ord_replace_t [LaneCount-1:0] replace;
  } side_t;

  side_t side_s1;
  side_t side_s2;
  side_t side_s3;
  side_t side_s4;
  side_t side_s5;
  beat_t beat_s5;
  logic                         update_ready;
  logic                         init_done;

  ptr_acct u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .ing_acct_beat_s1_i     (beat_s1),
      .ing_acct_update_s1_i   (update_s1),
      .top_acct_beat_s4_i     (beat_s4),
      .lane_acct_result_s4_i  (lane_result_s4),
      .ord_acct_reason_s5_i   (beat_s5.valid ? side_s5.ord_reason : RsnNone),
      .ord_acct_capacity_s5_i (beat_s5.valid ? side_s5.capacity : '0),
      .ord_acct_replace_s3_i  (side_s3.replace),
      .loop_acct_reject_s5_i  ('0),
      .kill_acct_hit_s4_i     (side_s4.killed),
      .thr_acct_reject_s4_i   (side_s4.throttled),
      .acct_thr_configured_s3_o(),
      .acct_loop_squash_s5_o  (loop_squash_s5),
      .acct_dec_verdict_s6_o  (verdict_s6),
      .acct_ing_update_ready_o(update_ready),
      .acct_init_done_o       (init_done)
  );

  // Run control
  int unsigned random_cycles = 30000;
  int unsigned paced_cycles = 20000;
  int unsigned full_rate_cycles = 20000;
  int unsigned error_count = 0;
  int unsigned cycle = 0;
  phase_e      phase = PhaseIdle;
  int unsigned sweep_account = 0;
  int unsigned beats_left = 0;
  int unsigned queued_commits = 0;

  int unsigned seen_update = 0;
  int unsigned seen_update_outside = 0;
  int unsigned seen_update_ignored = 0;
  int unsigned seen_back_to_back = 0;
  int unsigned seen_same_cycle_hit = 0;
  int unsigned seen_pending_hit = 0;
  int unsigned seen_stacked_hit = 0;
  int unsigned seen_header = 0;
  int unsigned seen_configured          [         2];
  int unsigned seen_mode                [         2];
  int unsigned seen_outside_account = 0;
  int unsigned seen_replace_bad_side = 0;
  int unsigned seen_inject = 0;
  int unsigned seen_framer_reason = 0;
  int unsigned seen_account_reason = 0;
  int unsigned seen_entry_reject = 0;
  int unsigned seen_entry_unjudged = 0;
  int unsigned seen_later_beat = 0;
  int unsigned seen_side_reason       [RsnUnknownId+1];
  int unsigned seen_capacity = 0;
  int unsigned seen_replace_kept = 0;
  int unsigned seen_squash = 0;
  int unsigned seen_ready_low           [PhaseCount];
  int unsigned seen_updates_in          [PhaseCount];
  int unsigned seen_verdicts = 0;
  int unsigned peak_level = 0;
  int unsigned peak_level_paced = 0;
  int unsigned update_run = 0;
  int unsigned seen_longest_run = 0;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Reference table from the update table of the specification, word 4 holds the mode in bit 0
  // and the configured flag in bit 16
  typedef struct {
    bit configured;
    bit reject_message;
  } account_t;

  account_t    table_model[AccountCount];
  logic [15:0] hot_account[HotCount];

  function automatic logic [15:0] random_account();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) return hot_account[$urandom_range(HotCount-1)];
    if (pick < 92) return 16'($urandom_range(AccountCount - 1));
    if (pick < 96) return 16'hffff;
    return 16'($urandom_range(16'hfffe, AccountCount));
  endfunction

  function automatic update_t random_update();
    update_t     item;
    int unsigned pick;
    item.kind = UpdAccount;
    pick = $urandom_range(99);
    if (phase == PhaseRandom && pick >= 80) begin
      item.kind = (pick < 90) ? UpdInstrument : UpdThrottle;
    end
    pick = $urandom_range(99);
    if (pick < 60) item.index = hot_account[$urandom_range(HotCount-1)];
    else if (pick < 95 || phase != PhaseRandom) item.index = 16'($urandom_range(AccountCount - 1));
    else item.index = 16'($urandom_range(16'hffff, AccountCount));
    for (int unsigned i = 0; i < 8; i++) begin
      item.data[i] = $urandom;
    end
    // Mostly configured, so that the mode shows
    item.data[4][16] = $urandom_range(99) < 80;
    return item;
  endfunction

  function automatic reason_e random_lane_reason();
    if ($urandom_range(99) < 60) return RsnNone;
    return reason_e'($urandom_range(32'(RsnGross), 32'(RsnInstrument)));
  endfunction

  // Stimulus, driven on the falling edge. The framer gives a message one of its own reasons, TYPE
  // to SEQUENCE, on every beat.
  bit      send_update;
  bit      sent_last;
  reason_e message_reason;
  bit      message_inject;
  reason_e message_ord_reason;

  // Kill and throttle are due with the header only, so later beats get noise. The open-order
  // reason holds for every beat of the message. A replace comes on an entry lane and names the
  // entry's instrument and side, or now and then another one.
  function automatic side_t random_side(beat_t beat);
    side_t item;
    item = '0;
    if (beat.first) begin
      message_ord_reason = RsnNone;
      if (!beat.inject && $urandom_range(99) < 8) begin
        message_ord_reason = $urandom_range(1) ? RsnDuplicate : RsnUnknownId;
      end
      item.killed = $urandom_range(99) < 6;
      item.throttled = $urandom_range(99) < 6;
    end else begin
      item.killed = 1'($urandom);
      item.throttled = 1'($urandom);
    end
    item.ord_reason = message_ord_reason;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      order_entry_t entry;
      entry = order_entry_t'(beat.data[lane*LaneWidth+:LaneWidth]);
      item.capacity[lane] = $urandom_range(99) < 4;
      if (beat.entry_valid[lane] && $urandom_range(99) < 15) begin
        item.replace[lane].valid = 1'b1;
        item.replace[lane].instrument = InstrumentWidth'(entry.instrument);
        item.replace[lane].sell = entry.side[0];
        item.replace[lane].quantity = QtyWidth'($urandom);
        item.replace[lane].notional = {$urandom, $urandom};
        // Instrument ids of the entry run past the table, so keep its low bits apart
        if ($urandom_range(99) < 30) begin
          item.replace[lane].sell = !item.replace[lane].sell;
        end else if ($urandom_range(99) < 30 || 32'(entry.instrument) >= InstrumentCount) begin
          item.replace[lane].instrument = item.replace[lane].instrument + 1'b1;
        end
      end
    end
    return item;
  endfunction

  initial begin
    beat_s1 = '0;
    beat_s2 = '0;
    beat_s3 = '0;
    beat_s4 = '0;
    update_s1 = '0;
    lane_result_s1 = '0;
    lane_result_s2 = '0;
    lane_result_s3 = '0;
    lane_result_s4 = '0;
    side_s1 = '0;
    side_s2 = '0;
    side_s3 = '0;
    side_s4 = '0;
    side_s5 = '0;
    beat_s5 = '0;
    for (int unsigned i = 0; i <= RsnUnknownId; i++) begin
      seen_side_reason[i] = 0;
    end
    send_update = 1'b0;
    sent_last = 1'b0;
    message_reason = RsnNone;
    message_inject = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      seen_configured[i] = 0;
      seen_mode[i] = 0;
    end
    for (int unsigned i = 0; i < PhaseCount; i++) begin
      seen_ready_low[i]  = 0;
      seen_updates_in[i] = 0;
    end
    for (int unsigned i = 0; i < AccountCount; i++) begin
      table_model[i] = '{default: 0};
    end
    for (int unsigned i = 0; i < HotCount; i++) begin
      hot_account[i] = 16'($urandom_range(AccountCount - 1));
    end
    void'($value$plusargs("cycles=%d", random_cycles));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    beat_t next;
    lane_result_t [LaneCount-1:0] next_result;
    next = '0;
    next_result = '0;

    case (phase)
      PhaseRandom: begin
        if ($urandom_range(99) < 75) begin
          next.valid = 1'b1;
          next.first = beats_left == 0;
          if (next.first) begin
            beats_left = $urandom_range(4, 1);
            message_inject = $urandom_range(99) < 5;
            message_reason = RsnNone;
            if (!message_inject && $urandom_range(99) < 10) begin
              message_reason = reason_e'($urandom_range(32'(RsnSequence), 32'(RsnType)));
            end
            next.msg.header.account = message_inject ? 16'hffff : random_account();
          end else begin
            next.msg.header.account = 16'($urandom);
          end
          beats_left--;
          next.last = beats_left == 0;
        end
      end
      // Mostly one-beat messages, and now and then a long one that holds the updates back
      PhasePaced, PhaseFullRate: begin
        next.valid = 1'b1;
        next.first = beats_left == 0;
        if (next.first) begin
          beats_left = (phase == PhasePaced && $urandom_range(99) < 3) ?
              $urandom_range(LongMessage, LongMessage / 4) : 1;
          message_inject = 1'b0;
          message_reason = RsnNone;
          next.msg.header.account = ($urandom_range(99) < 60) ?
              hot_account[$urandom_range(HotCount-1)] : 16'($urandom_range(AccountCount - 1));
        end
        beats_left--;
        next.last = beats_left == 0;
      end
      PhaseSweep: begin
        if (sweep_account < AccountCount) begin
          next.valid = 1'b1;
          next.first = 1'b1;
          next.last = 1'b1;
          next.msg.header.account = 16'(sweep_account);
          sweep_account++;
        end
        message_inject = 1'b0;
        message_reason = RsnNone;
      end
      default: ;
    endcase

    if (next.valid) begin
      next.inject = message_inject;
      next.msg_reason = message_reason;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        next.entry_valid[lane] = $urandom_range(99) < 70;
        next_result[lane].reason = random_lane_reason();
        next_result[lane].bid_present = 1'($urandom);
        next_result[lane].ask_present = 1'($urandom);
        next_result[lane].bid_notional = {$urandom, $urandom};
        next_result[lane].ask_notional = {$urandom, $urandom};
      end
      for (int unsigned word = 0; word < DataWidth / 32; word++) begin
        next.data[word*32+:32] = $urandom;
      end
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if ($urandom_range(1)) begin
          next.data[lane*LaneWidth+:32] = $urandom_range(InstrumentCount - 1);
        end
      end
    end

    side_s5 <= side_s4;
    side_s4 <= side_s3;
    side_s3 <= side_s2;
    side_s2 <= side_s1;
    side_s1 <= next.valid ? random_side(next) : '0;
    beat_s5 <= beat_s4;
    beat_s4 <= beat_s3;
    beat_s3 <= beat_s2;
    beat_s2 <= beat_s1;
    beat_s1 <= next;
    lane_result_s4 <= lane_result_s3;
    lane_result_s3 <= lane_result_s2;
    lane_result_s2 <= lane_result_s1;
    lane_result_s1 <= next_result;

    update_s1 <= '0;
    if (send_update) begin
      update_s1 <= random_update();
    end
  end

  // Pending store model. Each update is written to both copies in order, and each copy takes one
  // write in a cycle in which no header reads it. The header reads the copy given by the cycle
  // parity, which starts at zero when the reset ends. An update that finds a copy free with
  // nothing older waiting goes straight in. Ready is low exactly when the waiting updates and the
  // one arriving leave no room for one more.
  typedef struct {
    int unsigned account;
    bit [CopyCount-1:0] need;
  } waiting_t;

  waiting_t waiting       [$];
  bit       parity = 1'b0;

  function automatic void store_cycle(bit take, int unsigned index);
    bit header;
    bit [CopyCount-1:0] direct;
    bit expect_ready;

    expect_ready = init_done && (waiting.size() + int'(take) < PendingDepth);
    if (update_ready !== expect_ready) begin
      fail($sformatf(
           "update ready %b, expected %b with %0d updates waiting",
           update_ready,
           expect_ready,
           waiting.size()
           ));
    end

    header = beat_s1.valid && beat_s1.first;
    direct = '0;
    for (int unsigned copy = 0; copy < CopyCount; copy++) begin
      bit written;
      written = 1'b0;
      if (init_done && !(header && int'(parity) == copy)) begin
        foreach (waiting[entry]) begin
          if (!written && waiting[entry].need[copy]) begin
            waiting[entry].need[copy] = 1'b0;
            written = 1'b1;
          end
        end
        if (!written && take) direct[copy] = 1'b1;
      end
    end
    while (waiting.size() != 0 && waiting[0].need == '0) begin
      void'(waiting.pop_front());
    end
    if (take && direct != '1) begin
      waiting_t item;
      item.account = index;
      item.need = ~direct;
      waiting.push_back(item);
    end
    parity = !parity;
  endfunction

  // Checks at each rising edge. The verdict of a beat in cycle 1 is due in cycle 6.
  verdict_t expect_queue               [$];
  logic [LaneCount-1:0] squash_queue   [$];
  bit       message_configured = 1'b0;
  bit       message_reject_mode = 1'b0;
  bit       message_killed = 1'b0;
  bit       message_throttled = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      verdict_t expected;
      bit       take;

      cycle++;
      if (!init_done && update_ready) fail("update ready before init done");

      // Loop squash of the beat in select, just ahead of this edge
      if (squash_queue.size() == VerdictDelay - 1) begin
        logic [LaneCount-1:0] due_squash;
        due_squash = squash_queue.pop_front();
        if (due_squash != '0) seen_squash++;
        if (loop_squash_s5 !== due_squash) begin
          fail($sformatf("loop squash %b, expected %b", loop_squash_s5, due_squash));
        end
      end

      // Verdict of the beat five cycles back
      if (expect_queue.size() == VerdictDelay) begin
        verdict_t due;
        due = expect_queue.pop_front();
        if (due.valid) begin
          seen_verdicts++;
          if (verdict_s6 !== due) begin
            fail($sformatf("verdict %p, expected %p", verdict_s6, due));
          end
        end else if (verdict_s6.valid !== 1'b0) begin
          fail("verdict without a beat");
        end
      end

      // Pending store and ready
      take = update_s1.kind == UpdAccount && 32'(update_s1.index) < AccountCount;
      if (init_done && !update_ready) seen_ready_low[phase]++;
      if (beat_s1.valid && beat_s1.first) begin
        int unsigned match_count;
        match_count = 0;
        foreach (waiting[entry]) begin
          if (waiting[entry].account == 32'(beat_s1.msg.header.account)) match_count++;
        end
        if (match_count != 0) seen_pending_hit++;
        if (match_count > 1) seen_stacked_hit++;
      end
      store_cycle(take, 32'(update_s1.index));
      if (waiting.size() > peak_level) peak_level = waiting.size();
      if (phase == PhasePaced && waiting.size() > peak_level_paced) begin
        peak_level_paced = waiting.size();
      end

      // The update of this cycle is seen by the header of this cycle
      update_run = (update_s1.kind == UpdAccount) ? update_run + 1 : 0;
      if (phase == PhasePaced && update_run > seen_longest_run) seen_longest_run = update_run;
      if (update_s1.kind == UpdAccount) begin
        seen_updates_in[phase]++;
        if (sent_last) seen_back_to_back++;
        if (take) begin
          int unsigned index;
          index = 32'(update_s1.index);
          table_model[index].configured = update_s1.data[4][16];
          table_model[index].reject_message = update_s1.data[4][0];
          seen_update++;
          if (beat_s1.valid && beat_s1.first && beat_s1.msg.header.account == update_s1.index) begin
            seen_same_cycle_hit++;
          end
        end else begin
          seen_update_outside++;
        end
      end else if (update_s1.kind != UpdNone) begin
        seen_update_ignored++;
      end
      sent_last = update_s1.kind == UpdAccount;

      // Expected verdict. The header's account, kill and throttle hold for the whole message.
      // The lowest code wins: the framer's reasons, ACCOUNT, KILL, THROTTLE, then the open-order
      // reasons, and a replace that names another instrument or side than its order is
      // UNKNOWN_ID. An injected message has none of these checks but the open-order ones, and
      // lanes are judged only when the message has no reason. An account without a record is
      // taken as neutralize.
      expected  = '0;
      if (beat_s1.valid) begin
        reason_e reason;
        bit moved;
        if (beat_s1.first) begin
          int unsigned account;
          message_killed = side_s1.killed;
          message_throttled = side_s1.throttled;
          account = 32'(beat_s1.msg.header.account);
          seen_header++;
          if (account < AccountCount) begin
            message_configured  = table_model[account].configured;
            message_reject_mode = table_model[account].reject_message;
          end else begin
            message_configured  = 1'b0;
            message_reject_mode = 1'b0;
            if (!beat_s1.inject) seen_outside_account++;
          end
          seen_configured[message_configured]++;
          if (message_configured) seen_mode[message_reject_mode]++;
        end else begin
          seen_later_beat++;
        end

        moved = 1'b0;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          order_entry_t entry;
          entry = order_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
          if (beat_s1.entry_valid[lane] && side_s1.replace[lane].valid) begin
            if (32'(side_s1.replace[lane].instrument) == entry.instrument && entry.side > 8'd1
                && side_s1.replace[lane].sell == entry.side[0]) begin
              seen_replace_bad_side++;
            end
            if (32'(side_s1.replace[lane].instrument) != entry.instrument
                || entry.side != 8'(side_s1.replace[lane].sell)) begin
              moved = 1'b1;
            end else begin
              seen_replace_kept++;
            end
          end
        end
        reason = beat_s1.msg_reason;
        if (!message_configured && !beat_s1.inject && (reason == RsnNone || reason > RsnAccount))
        begin
          reason = RsnAccount;
        end
        if (reason == RsnNone && !beat_s1.inject) begin
          if (message_killed) reason = RsnKill;
          else if (message_throttled) reason = RsnThrottle;
        end
        if (reason == RsnNone) begin
          if (side_s1.ord_reason != RsnNone) reason = side_s1.ord_reason;
          else if (moved) reason = RsnUnknownId;
        end
        if (reason >= RsnKill && reason <= RsnUnknownId) seen_side_reason[reason]++;
        if (beat_s1.inject) seen_inject++;
        if (reason == RsnAccount) seen_account_reason++;
        else if (reason != RsnNone) seen_framer_reason++;

        expected.valid = 1'b1;
        expected.mode = (message_configured && message_reject_mode) ? ModeRejectMessage :
            ModeNeutralize;
        expected.msg_reason = reason;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (beat_s1.entry_valid[lane]) begin
            if (reason == RsnNone) begin
              expected.entry_reason[lane] = lane_result_s1[lane].reason;
              if (lane_result_s1[lane].reason == RsnNone && side_s1.capacity[lane]) begin
                expected.entry_reason[lane] = RsnCapacity;
                seen_capacity++;
              end
              expected.entry_reject[lane] = expected.entry_reason[lane] != RsnNone;
              if (expected.entry_reject[lane]) seen_entry_reject++;
            end else begin
              seen_entry_unjudged++;
            end
          end
        end
      end
      expect_queue.push_back(expected);
      squash_queue.push_back(expected.valid ?
          ({LaneCount{expected.msg_reason != RsnNone}} | side_s1.capacity) : '0);

      // Pop at this edge only with ready high, the update follows in the next cycle. The paced
      // phase gets what the register file can deliver at most, a commit at every second edge into
      // a queue of UpdateQueueDepth that is popped between messages, so it sends a full queue
      // after every long message. The full-rate phase pops at every edge it may.
      if (phase == PhasePaced && cycle % 2 == 0 && queued_commits < UpdateQueueDepth) begin
        queued_commits++;
      end
      case (phase)
        PhaseRandom: send_update = update_ready && $urandom_range(99) < 30;
        PhasePaced: begin
          send_update = update_ready && beats_left == 0 && queued_commits != 0;
          if (send_update) queued_commits--;
        end
        PhaseFullRate: send_update = update_ready;
        default: send_update = 1'b0;
      endcase
    end
  end

  // Sequence of the test
  initial begin
    int unsigned recover_cycles;
    wait (rst_n);
    while (!init_done) begin
      @(posedge clk);
      if (cycle > InitLimit) begin
        $fatal(1, "init not done after %0d cycles", cycle);
      end
    end
    $display("init done after %0d cycles", cycle);

    @(negedge clk);
    phase = PhaseRandom;
    repeat (random_cycles) @(posedge clk);

    // One-beat messages in every cycle, updates at the register file's rate
    @(negedge clk);
    wait (beats_left == 0);
    phase = PhasePaced;
    repeat (paced_cycles) @(posedge clk);

    // One-beat messages in every cycle, an update at every edge
    @(negedge clk);
    phase = PhaseFullRate;
    repeat (full_rate_cycles) @(posedge clk);

    // Without headers the pending writes drain
    @(negedge clk);
    phase = PhaseRecover;
    recover_cycles = 0;
    while (!update_ready || waiting.size() != 0) begin
      @(posedge clk);
      recover_cycles++;
      if (recover_cycles > RecoverLimit) begin
        fail("pending updates not drained without headers");
        break;
      end
    end

    // Read back every account
    @(negedge clk);
    phase = PhaseSweep;
    wait (sweep_account >= AccountCount);
    @(negedge clk);
    phase = PhaseIdle;
    repeat (VerdictDelay + 4) @(posedge clk);

    $display("updates: written %0d outside %0d other kinds %0d back to back %0d", seen_update,
             seen_update_outside, seen_update_ignored, seen_back_to_back);
    $display("bypass: same cycle %0d pending %0d stacked %0d, pending peak %0d",
             seen_same_cycle_hit, seen_pending_hit, seen_stacked_hit, peak_level);
    $display("headers %0d: configured %0d not %0d, reject mode %0d neutralize %0d, outside %0d",
             seen_header, seen_configured[1], seen_configured[0], seen_mode[1], seen_mode[0],
             seen_outside_account);
    $display("reasons: framer %0d account %0d, injected beats %0d, later beats %0d",
             seen_framer_reason, seen_account_reason, seen_inject, seen_later_beat);
    $display("entries: rejected %0d unjudged %0d, verdicts %0d", seen_entry_reject,
             seen_entry_unjudged, seen_verdicts);
    $display("kill %0d throttle %0d duplicate %0d unknown id %0d, capacity %0d, replaces kept %0d",
             seen_side_reason[RsnKill], seen_side_reason[RsnThrottle],
             seen_side_reason[RsnDuplicate], seen_side_reason[RsnUnknownId], seen_capacity,
             seen_replace_kept);
    $display("replaces with a bad side byte %0d", seen_replace_bad_side);
    $display("squashed beats %0d", seen_squash);
    $display("paced: %0d updates, longest run %0d, ready low %0d cycles, pending peak %0d",
             seen_updates_in[PhasePaced], seen_longest_run, seen_ready_low[PhasePaced],
             peak_level_paced);
    $display("full rate: %0d updates, ready low %0d cycles", seen_updates_in[PhaseFullRate],
             seen_ready_low[PhaseFullRate]);
    $display("recovered after %0d cycles", recover_cycles);

    if (seen_update == 0 || seen_update_outside == 0 || seen_update_ignored == 0) begin
      fail("an update case was never produced");
    end
    if (seen_same_cycle_hit == 0 || seen_pending_hit == 0 || seen_stacked_hit == 0) begin
      fail("a bypass case was never produced");
    end
    if (seen_configured[0] == 0 || seen_configured[1] == 0 || seen_mode[0] == 0
        || seen_mode[1] == 0 || seen_outside_account == 0) begin
      fail("an account case was never produced");
    end
    if (seen_side_reason[RsnKill] == 0 || seen_side_reason[RsnThrottle] == 0
        || seen_side_reason[RsnDuplicate] == 0 || seen_side_reason[RsnUnknownId] == 0
        || seen_capacity == 0 || seen_replace_kept == 0 || seen_squash == 0
        || seen_replace_bad_side == 0) begin
      fail("a message-level or squash case was never produced");
    end
    if (seen_framer_reason == 0 || seen_account_reason == 0 || seen_inject == 0
        || seen_entry_reject == 0 || seen_entry_unjudged == 0 || seen_later_beat == 0) begin
      fail("a verdict case was never produced");
    end

    // At the register file's rate the pending store never fills
    if (seen_ready_low[PhasePaced] != 0) fail("update ready dropped at the register file's rate");
    if (seen_longest_run < UpdateQueueDepth) fail("paced phase sent no full queue back to back");
    if (seen_updates_in[PhasePaced] < paced_cycles / 4) begin
      fail($sformatf(
           "paced phase took %0d updates in %0d cycles", seen_updates_in[PhasePaced], paced_cycles
           ));
    end
    if (seen_updates_in[PhaseFullRate] < full_rate_cycles / 2) begin
      fail($sformatf(
           "full rate phase took %0d updates in %0d cycles",
           seen_updates_in[PhaseFullRate],
           full_rate_cycles
           ));
    end
    if (expect_queue.size() != VerdictDelay) fail("verdict queue out of step");
    if (squash_queue.size() != VerdictDelay - 1) fail("squash queue out of step");

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Undo log and restore walk against a model of the rules in Restore timing
module ptr_slot_undo_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned EntryWidth = 16;
  localparam int unsigned ReplayDepth = 16;
  localparam int unsigned MessageRows = (MaxEntries + 1 + LaneCount - 1) / LaneCount;
  localparam int unsigned RingRows = 2 ** $clog2(4 * MessageRows);
  localparam int unsigned CycleCount = 30000;

  typedef struct packed {
    logic [LaneCount-1:0]                 valid;
    logic [LaneCount-1:0][EntryWidth-1:0] entry;
  } row_t;

  typedef struct {
    logic                      live;
    int unsigned               first;
    int unsigned               next;
    int                        countdown;
    int unsigned               stamp;
    slot_message_t             message;
  } replay_t;

  logic clk;
  logic rst_ni;

  logic                                  valid;
  logic                                  first;
  logic                                  ends;
  logic                                  track;
  logic                                  doom;
  logic [CountWidth-1:0]                 count;
  slot_message_t                         message;
  logic [ LaneCount-1:0]                 append;
  logic [ LaneCount-1:0][EntryWidth-1:0] entry;
  logic                                  go;
  logic [2:0]                            ends_in_flight;

  logic          [2*LaneCount-1:0]                 restore;
  logic          [2*LaneCount-1:0][EntryWidth-1:0] restore_entry;
  slot_message_t [  ReplayDepth:0]                 undecided;
  logic                                            hold;

  ptr_slot_undo #(
      .EntryWidth (EntryWidth),
      .ReplayDepth(ReplayDepth)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .slot_undo_valid_s6_i  (valid),
      .slot_undo_first_s6_i  (first),
      .slot_undo_ends_s6_i   (ends),
      .slot_undo_track_s6_i  (track),
      .slot_undo_doom_s6_i   (doom),
      .slot_undo_count_s6_i  (count),
      .slot_undo_message_s6_i(message),
      .slot_undo_append_s6_i (append),
      .slot_undo_entry_s6_i  (entry),
      .slot_undo_go_i        (go),
      .slot_undo_ends_in_flight_i(ends_in_flight),
      .undo_slot_restore_o   (restore),
      .undo_slot_entry_o     (restore_entry),
      .undo_slot_undecided_o (undecided),
      .undo_slot_hold_o      (hold)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Model state after the last edge
  row_t          ring[RingRows];
  int unsigned   head;
  int unsigned   message_first;
  logic          message_rows;
  slot_message_t open;
  replay_t       list[ReplayDepth];
  int unsigned   stamp;

  // Reads of the cycle before, written in this cycle
  logic          read_valid;
  row_t          read_newer;
  row_t          read_older;
  logic          read_two;

  // Stimulus state
  int unsigned   beats_left;
  logic          stall_phase;
  int unsigned   error_count;
  int unsigned   restore_rows;
  int unsigned   pushes;
  int unsigned   preemptions;
  int unsigned   hold_cycles;
  int            last_pick;
  int unsigned   second_rows;
  int            max_live;

  function automatic int unsigned wrap(int value);
    return (value + RingRows) % RingRows;
  endfunction

  // The take-back whose fence ends first, the earlier one on a tie
  function automatic int pick_replay(int skip);
    int best;
    best = -1;
    for (int index = 0; index < ReplayDepth; index++) begin
      if (!list[index].live || index == skip) continue;
      if (best < 0 || list[index].countdown < list[best].countdown
          || (list[index].countdown == list[best].countdown
              && list[index].stamp < list[best].stamp)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // Beats from acceptance to the write stage, s1 first. The stimulus obeys
  // the hold as the framer does: a beat reaches s1 only when the hold was low
  // two cycles before.
  typedef struct packed {
    logic                                  valid;
    logic                                  first;
    logic                                  ends;
    logic                                  track;
    logic                                  doom;
    logic [CountWidth-1:0]                 count;
    slot_message_t                         message;
    logic [ LaneCount-1:0]                 append;
    logic [ LaneCount-1:0][EntryWidth-1:0] entry;
  } beat_t;

  beat_t       stage[6];
  logic        hold_before[2];
  logic        track_next;
  logic        burst_phase;
  int unsigned message_beats;
  slot_message_t message_next;
  logic [CountWidth-1:0] count_next;

  function automatic beat_t new_beat();
    beat_t beat;
    beat = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) beat.entry[lane] = EntryWidth'($urandom);
    if (($urandom % 8) == 0 && !burst_phase) return beat;
    beat.valid = 1'b1;
    if (beats_left == 0) begin
      beat.first = 1'b1;
      if (burst_phase) begin
        beats_left = 1;
      end else begin
        beats_left = (($urandom % 12) == 0) ? 1 + $urandom % MessageRows : 1 + $urandom % 12;
      end
      message_beats = beats_left;
      track_next = ($urandom % 4) != 0;
      message_next = '{valid: 1'b0, account: AccountWidth'($urandom % 4),
                       session: SessionWidth'($urandom % 2),
                       sequence_bits: VersionSequenceWidth'($urandom % 8)};
      count_next = CountWidth'(message_beats * LaneCount - $urandom % LaneCount);
    end
    beat.track = track_next;
    beat.message = message_next;
    beat.count = count_next;
    beats_left--;
    beat.ends = beats_left == 0;
    beat.doom = beat.ends && (burst_phase || ($urandom % 3) == 0);
    if (burst_phase || ($urandom % 4) != 0) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        beat.append[lane] = burst_phase || ($urandom % 2) == 0;
      end
    end
    return beat;
  endfunction

  task automatic drive();
    int unsigned ends_count;
    for (int index = 5; index > 0; index--) stage[index] = stage[index-1];
    stage[0] = hold_before[1] ? beat_t'('0) : new_beat();
    valid = stage[5].valid;
    first = stage[5].first;
    ends = stage[5].ends;
    track = stage[5].track;
    doom = stage[5].doom;
    count = stage[5].count;
    message = stage[5].message;
    append = stage[5].valid ? stage[5].append : '0;
    entry = stage[5].entry;
    ends_count = 0;
    for (int index = 0; index < 6; index++) ends_count += stage[index].valid && stage[index].ends;
    ends_in_flight = 3'(ends_count);
    go = stall_phase ? 1'b0 : (($urandom % 10) != 0);
  endtask

  task automatic check_outputs(int unsigned cycle);
    logic [2*LaneCount-1:0] want_restore;
    logic want_hold;
    int live_count;
    want_restore = '0;
    want_hold = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      want_restore[lane] = read_valid && read_newer.valid[lane];
      want_restore[LaneCount+lane] = read_valid && read_two && read_older.valid[lane];
      if (want_restore[lane] && restore_entry[lane] !== read_newer.entry[lane]) begin
        error_count++;
        if (error_count < 10) $display("cycle %0d: newer row lane %0d differs", cycle, lane);
      end
      if (want_restore[LaneCount+lane]
          && restore_entry[LaneCount+lane] !== read_older.entry[lane]) begin
        error_count++;
        if (error_count < 10) $display("cycle %0d: older row lane %0d differs", cycle, lane);
      end
    end
    if (restore !== want_restore) begin
      error_count++;
      if (error_count < 10) begin
        $display("cycle %0d: restores %b, expected %b", cycle, restore, want_restore);
      end
    end
    live_count = 0;
    for (int index = 0; index < ReplayDepth; index++) begin
      if (list[index].live && list[index].countdown <= 0) want_hold = 1'b1;
      if (list[index].live) live_count++;
    end
    if (live_count + int'(ends_in_flight) >= ReplayDepth - 2) want_hold = 1'b1;
    if (live_count > max_live) max_live = live_count;
    if (hold !== want_hold) begin
      error_count++;
      if (error_count < 10) $display("cycle %0d: hold %b, expected %b", cycle, hold, want_hold);
    end
    hold_cycles += want_hold;

    // Undecided mass quotes: the open one and every take-back in the list
    if (undecided[ReplayDepth] !== open) begin
      error_count++;
      if (error_count < 10) $display("cycle %0d: open mass quote differs", cycle);
    end
    for (int unsigned want = 0; want < ReplayDepth; want++) begin
      logic seen;
      if (!list[want].live) continue;
      seen = 1'b0;
      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        if (undecided[index].valid && undecided[index].account == list[want].message.account
            && undecided[index].sequence_bits == list[want].message.sequence_bits) begin
          seen = 1'b1;
        end
      end
      if (!seen) begin
        error_count++;
        if (error_count < 10) $display("cycle %0d: a take-back is missing", cycle);
      end
    end
  endtask

  // Reads of this cycle and the state after its edge
  task automatic model_edge();
    int walk;
    logic push;
    int free_index;

    int second;
    logic [ReplayDepth-1:0] live_before;
    for (int index = 0; index < ReplayDepth; index++) live_before[index] = list[index].live;
    walk = pick_replay(-1);
    second = (walk >= 0) ? pick_replay(walk) : -1;
    read_valid = 1'b0;
    if (walk >= 0 && go) begin
      logic walk_two;
      if (last_pick >= 0 && last_pick != walk && list[last_pick].live) preemptions++;
      last_pick = walk;
      read_valid = 1'b1;
      read_newer = ring[list[walk].next];
      walk_two = list[walk].next != list[walk].first;
      read_two = walk_two;
      read_older = ring[wrap(int'(list[walk].next) - 1)];
      // One row left: the second row is the next take-back's newest, when it
      // lies in the other RAM
      if (!walk_two && second >= 0 && (list[second].next % 2) != (list[walk].next % 2)) begin
        read_two = 1'b1;
        read_older = ring[list[second].next];
        if (list[second].next == list[second].first) list[second].live = 1'b0;
        list[second].next = wrap(int'(list[second].next) - 1);
        second_rows++;
      end
      restore_rows += read_two ? 2 : 1;
      if (!walk_two || wrap(int'(list[walk].next) - 1) == list[walk].first) begin
        list[walk].live = 1'b0;
      end
      list[walk].next = wrap(int'(list[walk].next) - 2);
    end
    for (int index = 0; index < ReplayDepth; index++) begin
      if (live_before[index]) list[index].countdown--;
    end

    if (valid) begin
      logic any_append;
      int unsigned first_row;
      logic rows;
      any_append = |append;
      first_row = first ? head : message_first;
      rows = (!first && message_rows) || any_append;
      push = doom && rows;
      if (push) begin
        free_index = -1;
        for (int index = ReplayDepth - 1; index >= 0; index--) begin
          // A take-back that leaves at this edge still holds its place
          if (!live_before[index]) free_index = index;
        end
        if (free_index < 0) begin
          error_count++;
          $display("the model's list overflowed");
        end else begin
          list[free_index].live = 1'b1;
          list[free_index].first = first_row;
          list[free_index].next = wrap(int'(head) + (any_append ? 1 : 0) - 1);
          list[free_index].countdown = 16 + (int'(count) + LaneCount - 1) / LaneCount - 5;
          list[free_index].stamp = stamp++;
          list[free_index].message = message;
          pushes++;
        end
      end
      if (any_append) begin
        ring[head] = '{valid: append, entry: entry};
        head = wrap(int'(head) + 1);
      end
      message_first = first_row;
      message_rows = rows;
      if (first) begin
        open = message;
        open.valid = track && !ends;
      end else if (ends) begin
        open.valid = 1'b0;
      end
    end
  endtask

  initial begin
    error_count = 0;
    restore_rows = 0;
    pushes = 0;
    preemptions = 0;
    hold_cycles = 0;
    last_pick = -1;
    second_rows = 0;
    max_live = 0;
    ends_in_flight = '0;
    burst_phase = 1'b0;
    hold_before = '{default: 1'b0};
    track_next = 1'b0;
    message_next = '0;
    count_next = '0;
    message_beats = 0;
    for (int index = 0; index < 6; index++) stage[index] = '0;
    head = 0;
    message_first = 0;
    message_rows = 1'b0;
    open = '0;
    stamp = 0;
    read_valid = 1'b0;
    read_two = 1'b0;
    read_newer = '0;
    read_older = '0;
    beats_left = 0;
    stall_phase = 1'b0;
    track = 1'b0;
    message = '0;
    count = '0;
    for (int index = 0; index < ReplayDepth; index++) list[index] = '{default: 0};
    for (int unsigned row = 0; row < RingRows; row++) ring[row] = '0;
    valid = 1'b0;
    first = 1'b0;
    ends = 1'b0;
    doom = 1'b0;
    append = '0;
    entry = '0;
    go = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int unsigned cycle = 1; cycle < CycleCount; cycle++) begin
      // A stretch without room in the pool, which runs the countdowns out
      // and raises the hold
      // and raises the hold, and a burst of one-beat drops with no room,
      // which fills the list
      stall_phase = ((cycle % 5000) >= 2500 && (cycle % 5000) < 2540)
          || ((cycle % 5000) >= 4000 && (cycle % 5000) < 4100);
      burst_phase = (cycle % 5000) >= 3990 && (cycle % 5000) < 4100;
      drive();
      #1;
      check_outputs(cycle);
      hold_before[1] = hold_before[0];
      hold_before[0] = hold;
      model_edge();
      @(negedge clk);
    end

    $display("slot_undo: %0d take-backs, %0d rows restored, %0d preemptions, %0d hold cycles,",
             pushes, restore_rows, preemptions, hold_cycles);
    $display("  %0d second rows of another take-back, at most %0d waiting, %0d errors",
             second_rows, max_live, error_count);
    if (error_count != 0 || pushes == 0 || restore_rows == 0 || preemptions == 0
        || hold_cycles == 0 || second_rows == 0) begin
      $fatal(1, "slot_undo failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Instrument table unit testbench

// The checks keep the model with blocking assignments in order within an edge, counters start
// from a declared value, the checks sample the reset, and helpers take whole records but read
// only some fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_ref_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned InitLimit = InstrumentCount + 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned HotCount = 6;
  localparam int unsigned RecentCount = 4;
  localparam int unsigned TableBanks = 4;
  localparam int unsigned RecoverLimit = 2 * UpdateQueueDepth + 8;
  localparam int unsigned StoreDepth = 8;
  localparam int unsigned StoreHoldLevel = StoreDepth - 1;
  localparam int unsigned HeaderPeriod = 17;
  localparam int unsigned ReadPorts = LaneCount / InstrumentCopyCount;
  localparam int unsigned HotPeriod = 64;

  typedef enum int unsigned {
    PhaseIdle,
    PhaseRandom,
    PhasePaced,
    PhaseFullRate,
    PhaseHotBank,
    PhaseHotInstrument,
    PhaseAlternate,
    PhaseRecover,
    PhaseSweep,
    PhaseCount
  } phase_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  beat_t                      beat;
  update_t                    update;
  instr_rec_t [LaneCount-1:0] lane_instr;
  logic                       update_ready;
  logic                       hold;
  logic                       init_done;

  ptr_ref u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ing_ref_beat_s1_i     (beat),
      .ing_ref_update_s1_i   (update),
      .ref_lane_instr_s2_o   (lane_instr),
      .ref_ing_update_ready_o(update_ready),
      .ref_ing_hold_o        (hold),
      .ref_init_done_o       (init_done)
  );

  // Run control
  int unsigned random_cycles = 30000;
  int unsigned paced_cycles = 20000;
  int unsigned full_rate_cycles = 20000;
  int unsigned hot_cycles = 6000;
  int unsigned hot_instrument_cycles = 6000;
  int unsigned alternate_cycles = 4000;
  int unsigned seen_hold[PhaseCount];
  logic [31:0] hot_instrument;
  int unsigned error_count = 0;
  int unsigned cycle = 0;
  phase_e      phase = PhaseIdle;
  int unsigned sweep_row = 0;

  int unsigned seen_update = 0;
  int unsigned seen_update_ignored = 0;
  int unsigned seen_update_outside = 0;
  int unsigned seen_same_cycle_hit = 0;
  int unsigned seen_pending_hit = 0;
  int unsigned seen_stacked_hit = 0;
  int unsigned seen_outside_read = 0;
  int unsigned seen_valid_read = 0;
  int unsigned seen_back_to_back = 0;

  int unsigned seen_updates_in          [PhaseCount];
  int unsigned seen_hot_update = 0;
  int unsigned seen_cold_update = 0;
  int unsigned peak_level = 0;
  int unsigned peak_level_paced = 0;
  int unsigned queued_commits = 0;
  int unsigned hold_cycles = 0;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Reference table, cleared as the init engine leaves it
  instr_rec_t table_model[InstrumentCount];
  logic [31:0] hot_id[HotCount];
  logic [31:0] recent_id[RecentCount];

  // Record layout from the update table of the specification
  function automatic instr_rec_t staged_record(update_t item);
    instr_rec_t rec;
    rec.ref_px = item.data[0];
    rec.band = item.data[1];
    rec.multiplier = item.data[2][15:0];
    rec.max_qty = item.data[2][31:16];
    rec.max_notional = {item.data[4], item.data[3]};
    rec.tick_class = item.data[5][1:0];
    rec.restricted = item.data[5][8];
    rec.valid = item.data[5][16];
    rec.md_collar = item.data[5][24];
    return rec;
  endfunction

  function automatic logic [31:0] random_id();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return hot_id[$urandom_range(HotCount-1)];
    if (pick < 92) return 32'($urandom_range(InstrumentCount - 1));
    if (pick < 96) return 32'hffff_ffff;
    return 32'($urandom_range(32'hffff_fffe, InstrumentCount));
  endfunction

  // A row of the first bank, which the hot phase reads in every cycle
  function automatic logic [31:0] hot_bank_id();
    if ($urandom_range(99) < 50) return hot_id[$urandom_range(HotCount-1)];
    return 32'($urandom_range(InstrumentCount / TableBanks - 1) * TableBanks);
  endfunction

  function automatic logic [31:0] cold_bank_id();
    return 32'($urandom_range(InstrumentCount / TableBanks - 1) * TableBanks +
               $urandom_range(TableBanks - 1, 1));
  endfunction

  function automatic update_t random_update(phase_e now);
    update_t     item;
    int unsigned pick;
    item.kind = UpdInstrument;
    item.index = '0;
    pick = $urandom_range(99);
    case (now)
      PhaseRandom: begin
        if (pick >= 85) item.kind = update_kind_e'($urandom_range(3, 2));
        pick = $urandom_range(99);
        if (pick < 60) item.index = 16'(hot_id[$urandom_range(HotCount-1)]);
        else if (pick < 92) item.index = 16'($urandom_range(InstrumentCount - 1));
        else item.index = 16'($urandom_range(16'hffff, InstrumentCount));
      end
      PhasePaced: item.index = 16'($urandom_range(InstrumentCount - 1));
      PhaseFullRate: begin
        if (pick < 20) item.index = 16'(recent_id[$urandom_range(RecentCount-1)]);
        else item.index = 16'($urandom_range(InstrumentCount - 1));
      end
      PhaseHotInstrument: begin
        if (pick < 10) item.index = 16'(hot_instrument);
        else item.index = 16'(hot_instrument % TableBanks
            + TableBanks * $urandom_range(InstrumentCount / TableBanks - 1));
      end
      PhaseAlternate: item.index = 16'(TableBanks * $urandom_range(InstrumentCount / TableBanks - 1));
      default: begin
        if (pick < 50) item.index = 16'(hot_bank_id());
        else item.index = 16'(cold_bank_id());
      end
    endcase
    for (int unsigned i = 0; i < 8; i++) begin
      item.data[i] = $urandom;
    end
    return item;
  endfunction

  // Store model from the Updates section. Each lane has a copy of every bank. An update joins its
  // bank's list at the end of the cycle it arrives in. In each cycle a lane writes the oldest
  // update of a bank it has not written yet, unless it reads a new row of that bank, which is any
  // row but the one it read in the cycle before. An update leaves the list once every lane has
  // written it, and the hold is high while some list holds StoreHoldLevel or more.
  int unsigned store_rows[TableBanks][$];
  int unsigned written[LaneCount][TableBanks];
  bit          last_read[LaneCount];
  logic [31:0] last_id[LaneCount];
  int unsigned init_rows = 0;
  int unsigned peak_store = 0;

  function automatic void store_cycle();
    bit reads[LaneCount];
    bit fresh[LaneCount];
    int unsigned bank_of[LaneCount];
    bit take;
    bit expect_hold;

    if (update_ready !== init_done) fail("update ready is not init done");
    take = init_done && update.kind == UpdInstrument && 32'(update.index) < InstrumentCount;

    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic [31:0] id;
      id = beat.data[lane*LaneWidth+:32];
      reads[lane] = beat.valid && beat.entry_valid[lane] && id < InstrumentCount;
      fresh[lane] = reads[lane] && !(last_read[lane] && last_id[lane] == id);
      bank_of[lane] = id % TableBanks;
      last_read[lane] = reads[lane];
      last_id[lane] = id;
    end

    for (int unsigned bank = 0; bank < TableBanks; bank++) begin
      bit all_written;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (written[lane][bank] < store_rows[bank].size()
            && !(fresh[lane] && bank_of[lane] == bank)) begin
          written[lane][bank]++;
        end
      end
      all_written = store_rows[bank].size() != 0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (written[lane][bank] == 0) all_written = 0;
      end
      if (all_written) begin
        void'(store_rows[bank].pop_front());
        for (int unsigned lane = 0; lane < LaneCount; lane++) written[lane][bank]--;
      end
    end
    if (take) store_rows[32'(update.index)%TableBanks].push_back(32'(update.index));

    expect_hold = 0;
    for (int unsigned bank = 0; bank < TableBanks; bank++) begin
      if (store_rows[bank].size() >= StoreHoldLevel) expect_hold = 1;
      if (store_rows[bank].size() > peak_store) peak_store = store_rows[bank].size();
    end
    if (init_done && hold !== expect_hold) begin
      fail($sformatf("hold %b, expected %b", hold, expect_hold));
    end
  endfunction

  function automatic int unsigned stored_updates();
    int unsigned total;
    total = 0;
    for (int unsigned bank = 0; bank < TableBanks; bank++) total += store_rows[bank].size();
    return total;
  endfunction

  // The framer's ready follows the hold one cycle later, and a beat or update accepted with it
  // reaches the table in the cycle after that
  bit allow_q1 = 1'b1;
  bit allow_q2 = 1'b1;

  // Stimulus, driven on the falling edge
  bit send_update;
  bit sent_last;

  initial begin
    beat = '0;
    update = '0;
    send_update = 1'b0;
    sent_last = 1'b0;
    for (int unsigned i = 0; i < PhaseCount; i++) begin
      seen_hold[i] = 0;
      seen_updates_in[i] = 0;
    end
    for (int unsigned i = 0; i < InstrumentCount; i++) begin
      table_model[i] = '0;
    end
    // The hot ids share their low address bits, so they fall in one bank and reads there keep
    // writes pending
    for (int unsigned i = 0; i < HotCount; i++) begin
      hot_id[i] = 32'((i * 8 + InstrumentCount - 64) % InstrumentCount);
    end
    hot_id[0] = 32'd0;
    for (int unsigned i = 0; i < RecentCount; i++) begin
      recent_id[i] = 32'($urandom_range(InstrumentCount - 1));
    end
    void'($value$plusargs("cycles=%d", random_cycles));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    beat_t next;
    beat <= '0;
    update <= '0;
    update.kind <= UpdNone;
    next = '0;
    case (phase)
      PhaseRandom: begin
        for (int unsigned i = 0; i < DataWidth / 32; i++) begin
          next.data[i*32+:32] = $urandom;
        end
        next.valid = $urandom_range(99) < 85;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = $urandom_range(99) < 80;
          next.data[lane*LaneWidth+:32] = random_id();
        end
      end
      PhasePaced: begin
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = 1'b1;
          next.data[lane*LaneWidth+:32] = 32'($urandom_range(InstrumentCount - 1));
        end
      end
      PhaseFullRate: begin
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = 1'b1;
          next.data[lane*LaneWidth+:32] = ($urandom_range(99) < 30) ?
              recent_id[$urandom_range(RecentCount-1)] : 32'($urandom_range(InstrumentCount - 1));
        end
      end
      // Lane 0 reads the first bank for most of each period and the other lanes for half of
      // that, then every lane reads anywhere for a while
      PhaseHotBank: begin
        int unsigned step;
        step = cycle % HotPeriod;
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = 1'b1;
          if (step < 3 * HotPeriod / 4 && (lane == 0 || step < 3 * HotPeriod / 8)) begin
            next.data[lane*LaneWidth+:32] = hot_bank_id();
          end else begin
            next.data[lane*LaneWidth+:32] = 32'($urandom_range(InstrumentCount - 1));
          end
        end
      end
      // Every lane quotes one instrument back to back, with a header now and then
      PhaseHotInstrument: begin
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = !(lane == 0 && cycle % HeaderPeriod == 0);
          next.data[lane*LaneWidth+:32] = hot_instrument;
        end
      end
      // Lane 0 alternates between two rows of one bank in every cycle, which only a hold frees
      PhaseAlternate: begin
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          next.entry_valid[lane] = 1'b1;
          next.data[lane*LaneWidth+:32] = (lane == 0) ? 32'((cycle % 2) * TableBanks)
              : 32'($urandom_range(InstrumentCount - 1));
        end
      end
      PhaseSweep: begin
        next.valid = 1'b1;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (sweep_row + lane < InstrumentCount) begin
            next.entry_valid[lane] = 1'b1;
            next.data[lane*LaneWidth+:32] = 32'(sweep_row + lane);
          end
        end
        sweep_row <= sweep_row + LaneCount;
      end
      default: ;
    endcase
    if (!allow_q2) next = '0;
    beat <= next;
    if (send_update && allow_q2) begin
      update <= random_update(phase);
    end
  end

  // Checks and the reference table at each rising edge
  instr_rec_t [LaneCount-1:0] expect_instr;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_instr = '0;
    end else begin
      cycle++;
      if (!init_done) begin
        if (update_ready) fail("update ready before init done");
      end else begin
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (lane_instr[lane] !== expect_instr[lane]) begin
            fail($sformatf(
                 "lane %0d record %h, expected %h", lane, lane_instr[lane], expect_instr[lane]));
          end
        end
        if (hold) seen_hold[phase]++;
      end
      // Bypass cases, from the writes the model still holds
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        int unsigned live_matches;
        live_matches = 0;
        if (beat.valid && beat.entry_valid[lane]) begin
          logic [31:0] id;
          id = beat.data[lane*LaneWidth+:32];
          if (id < InstrumentCount) begin
            for (int entry = 0; entry < store_rows[id%TableBanks].size(); entry++) begin
              if (32'(store_rows[id%TableBanks][entry]) == id) live_matches++;
            end
          end
        end
        if (live_matches != 0) seen_pending_hit++;
        if (live_matches > 1) seen_stacked_hit++;
      end

      store_cycle();
      if (stored_updates() > peak_level) peak_level = stored_updates();
      if (phase == PhasePaced && stored_updates() > peak_level_paced) begin
        peak_level_paced = stored_updates();
      end
      allow_q2 = allow_q1;
      allow_q1 = !hold;

      // The update of this cycle is seen by the reads of this cycle
      if (update.kind == UpdInstrument) begin
        seen_updates_in[phase]++;
        if (sent_last) seen_back_to_back++;
        if (32'(update.index) < InstrumentCount) begin
          int unsigned row;
          row = 32'(update.index);
          for (int unsigned lane = 0; lane < LaneCount; lane++) begin
            if (beat.valid && beat.entry_valid[lane]
                && beat.data[lane*LaneWidth+:32] == 32'(update.index)) begin
              seen_same_cycle_hit++;
            end
          end
          table_model[row] = staged_record(update);
          seen_update++;
          recent_id[$urandom_range(RecentCount-1)] = 32'(update.index);
          if (phase == PhaseHotBank) begin
            if (row % TableBanks == 0) seen_hot_update++;
            else seen_cold_update++;
          end
        end else begin
          seen_update_outside++;
        end
      end else if (update.kind != UpdNone) begin
        seen_update_ignored++;
      end
      sent_last = update.kind == UpdInstrument;

      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic [31:0] id;
        id = beat.data[lane*LaneWidth+:32];
        expect_instr[lane] = '0;
        if (beat.valid && beat.entry_valid[lane]) begin
          if (id < InstrumentCount) begin
            expect_instr[lane] = table_model[id];
            seen_valid_read++;
          end else begin
            seen_outside_read++;
          end
        end
      end

      // Pop at this edge only with ready high, the update follows in the next cycle. The paced
      // phase gets what the register file can deliver at most, a commit at every second edge into
      // a queue of UpdateQueueDepth, and holds the queue now and then as a long message would, so
      // that a full queue follows. The full-rate and hot phases pop at every edge they may.
      if ((phase == PhasePaced || phase == PhaseHotInstrument) && cycle % 2 == 0
          && queued_commits < UpdateQueueDepth) begin
        queued_commits++;
      end
      if (hold_cycles != 0) hold_cycles--;
      else if ((phase == PhasePaced || phase == PhaseHotInstrument) && $urandom_range(99) < 3) begin
        hold_cycles = $urandom_range(64, 16);
      end
      case (phase)
        PhaseRandom: send_update = $urandom_range(99) < 40;
        PhasePaced, PhaseHotInstrument: begin
          send_update = allow_q2 && hold_cycles == 0 && queued_commits != 0;
          if (send_update) queued_commits--;
        end
        PhaseFullRate, PhaseHotBank, PhaseAlternate: send_update = 1'b1;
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

    // Reads on every lane in every cycle, updates at the register file's rate
    @(negedge clk);
    phase = PhasePaced;
    repeat (paced_cycles) @(posedge clk);

    // Reads on every lane in every cycle, an update at every edge
    @(negedge clk);
    phase = PhaseFullRate;
    repeat (full_rate_cycles) @(posedge clk);

    // The first bank is read in every cycle for stretches while updates to it and to the other
    // banks keep coming, so writes to that bank wait and ready drops
    @(negedge clk);
    phase = PhaseHotBank;
    repeat (hot_cycles) @(posedge clk);

    // One instrument quoted on every lane with updates for its bank as fast as the register
    // file commits them, in bursts of a full queue, which must never hold the ingress
    @(negedge clk);
    phase = PhaseRecover;
    while (hold || stored_updates() != 0) @(posedge clk);
    @(negedge clk);
    queued_commits = 0;
    hot_instrument = 32'($urandom_range(InstrumentCount - 1));
    phase = PhaseHotInstrument;
    repeat (hot_instrument_cycles) @(posedge clk);

    // Two rows of one bank in turn on a lane, with updates for that bank at every edge
    @(negedge clk);
    phase = PhaseAlternate;
    repeat (alternate_cycles) @(posedge clk);

    // Without reads the pending writes drain and ready comes back
    @(negedge clk);
    phase = PhaseRecover;
    recover_cycles = 0;
    while (hold || stored_updates() != 0) begin
      @(posedge clk);
      recover_cycles++;
      if (recover_cycles > RecoverLimit) begin
        fail("pending updates not drained without reads");
        break;
      end
    end

    // Read back every row
    @(negedge clk);
    phase = PhaseSweep;
    wait (sweep_row >= InstrumentCount);
    @(negedge clk);
    phase = PhaseIdle;
    repeat (4) @(posedge clk);

    $display("updates: written %0d outside %0d other kinds %0d back to back %0d", seen_update,
             seen_update_outside, seen_update_ignored, seen_back_to_back);
    $display("bypass: same cycle %0d pending %0d stacked %0d, pending peak %0d",
             seen_same_cycle_hit, seen_pending_hit, seen_stacked_hit, peak_level);
    $display("reads: in range %0d outside %0d", seen_valid_read, seen_outside_read);
    $display("paced: %0d updates, hold %0d cycles, stored peak %0d",
             seen_updates_in[PhasePaced], seen_hold[PhasePaced], peak_level_paced);
    $display("full rate: %0d updates, hold %0d cycles", seen_updates_in[PhaseFullRate],
             seen_hold[PhaseFullRate]);
    $display("hot bank: %0d updates (%0d to the read bank, %0d elsewhere), hold %0d cycles",
             seen_updates_in[PhaseHotBank], seen_hot_update, seen_cold_update,
             seen_hold[PhaseHotBank]);
    $display("hot instrument: %0d updates, hold %0d cycles", seen_updates_in[PhaseHotInstrument],
             seen_hold[PhaseHotInstrument]);
    $display("alternate: %0d updates, hold %0d cycles", seen_updates_in[PhaseAlternate],
             seen_hold[PhaseAlternate]);
    $display("recovered after %0d cycles, bank store peak %0d", recover_cycles, peak_store);

    if (seen_update == 0 || seen_update_outside == 0 || seen_update_ignored == 0) begin
      fail("an update case was never produced");
    end
    if (seen_same_cycle_hit == 0 || seen_pending_hit == 0 || seen_stacked_hit == 0) begin
      fail("a bypass case was never produced");
    end
    if (seen_outside_read == 0) fail("no read outside the table");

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
    if (seen_hot_update == 0 || seen_cold_update == 0) fail("hot phase missed a bank kind");
    if (seen_hold[PhaseHotInstrument] != 0) fail("ingress held with one instrument quoted");
    if (seen_hold[PhaseAlternate] == 0) fail("alternating rows never filled a bank store");
    if (seen_updates_in[PhaseHotInstrument] < hot_instrument_cycles / 4) begin
      fail("hot instrument phase took too few updates");
    end

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

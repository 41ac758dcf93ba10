// Quote-slot table copies and write pool against a behavioral model
//
// The table model is an associative array of whole records written part by
// part in port order, and every read is checked against it with the writes of
// its own cycle laid over. A second model replays the write pool by the rules
// of Quote-slot storage (reservations, merges, openings at the lowest free
// index, one drain per bank and cycle from a rotating pointer) and predicts
// store_hold_o and store_low_o in every cycle. The stimulus plays the ingress
// and the restore path by their rules: a lane reads two cycles after a cycle
// whose hold was low, writes only the set it read WriteDelay cycles before,
// and a restore row follows a cycle whose low was high. Reports read and
// write at most once in two cycles.
module ptr_slot_store_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned WriteDelay = 5;
  localparam int unsigned Copies = LaneCount + 1;
  localparam int unsigned ReportCopy = LaneCount;
  localparam int unsigned Ports = 3 * LaneCount + 1;
  localparam int unsigned HoldMark = 9 * LaneCount + 8;
  localparam int unsigned PoolDepth = 16 * LaneCount + 16;
  localparam int unsigned BankWidth = $clog2(SlotBankCount);
  localparam int unsigned RowCount = SlotCount / SlotWayCount / SlotBankCount;
  localparam int unsigned KeyWidth = SlotSetWidth + SlotWayWidth;

  typedef enum int {
    PhaseRandom,
    PhaseOneSlot,
    PhaseHotBank,
    PhaseFullQueue,
    PhaseRestore,
    PhaseParts,
    PhaseIdle
  } phase_e;

  logic clk;
  // The bound checkers read the reset in disable iff, next to the
  // asynchronous reset of the flops, and build no logic from it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_ni;
  /* verilator lint_on SYNCASYNCNET */

  logic            [LaneCount-1:0]                   read_valid;
  logic            [LaneCount-1:0][SlotSetWidth-1:0] read_set;
  slot_lane_view_t [LaneCount-1:0][SlotWayCount-1:0] read_data;
  logic                                              report_read_valid;
  logic            [SlotSetWidth-1:0]                report_read_set;
  slot_record_t    [SlotWayCount-1:0]                report_read_data;
  slot_write_t     [LaneCount-1:0]                   write;
  slot_write_t                                       report_write;
  slot_write_t     [2*LaneCount-1:0]                 restore;
  logic                                              hold;
  logic                                              low;
  logic                                              init_done;

  ptr_slot_store dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .read_valid_s1_i    (read_valid),
      .read_set_s1_i      (read_set),
      .read_data_s2_o     (read_data),
      .report_read_valid_i(report_read_valid),
      .report_read_set_i  (report_read_set),
      .report_read_data_o (report_read_data),
      .write_i            (write),
      .report_write_i     (report_write),
      .restore_i          (restore),
      .store_hold_o       (hold),
      .store_low_o        (low),
      .store_init_done_o  (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Table model, a slot never written reads as zero
  slot_record_t table_model[logic [KeyWidth-1:0]];

  function automatic slot_record_t table_read(logic [SlotSetWidth-1:0] set,
                                              logic [SlotWayWidth-1:0] way);
    if (table_model.exists({set, way})) return table_model[{set, way}];
    return '0;
  endfunction

  function automatic void table_write(slot_write_t data);
    slot_record_t record;
    record = table_read(data.set, data.way);
    if (data.parts.quote) begin
      record.valid = data.record.valid;
      record.account = data.record.account;
      record.instrument = data.record.instrument;
      record.quote = data.record.quote;
    end
    if (data.parts.holding) begin
      record.holding = data.record.holding;
    end
    table_model[{data.set, data.way}] = record;
  endfunction

  // Pool model
  logic [Copies-1:0] pool_pending[PoolDepth];
  logic [SlotSetWidth-1:0] pool_set[PoolDepth];
  logic [SlotWayWidth-1:0] pool_way[PoolDepth];
  int unsigned pool_pointer[SlotBankCount];
  logic [LaneCount-1:0] reserve_line[WriteDelay];
  int unsigned occupancy;
  int unsigned max_occupancy;
  int unsigned merge_count;
  int unsigned open_count;
  int unsigned drain_count;

  function automatic int unsigned set_bank(logic [SlotSetWidth-1:0] set);
    return int'(set) % SlotBankCount;
  endfunction

  function automatic void pool_reset();
    for (int unsigned index = 0; index < PoolDepth; index++) begin
      pool_pending[index] = '0;
      pool_set[index] = '0;
      pool_way[index] = '0;
    end
    for (int unsigned bank = 0; bank < SlotBankCount; bank++) pool_pointer[bank] = 0;
    for (int unsigned stage = 0; stage < WriteDelay; stage++) reserve_line[stage] = '0;
    occupancy = 0;
  endfunction

  // One edge of the pool and the table, from the inputs of the cycle before it
  function automatic void model_edge(logic busy);
    logic [Copies-1:0] read_ram;
    logic [Copies-1:0][SlotSetWidth-1:0] copy_set;
    logic [SlotBankCount-1:0][Copies-1:0] free;
    logic [Copies-1:0] drained[PoolDepth];
    logic live[PoolDepth];
    logic opened[PoolDepth];
    logic written[PoolDepth];
    slot_write_t port_write[Ports];

    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_ram[lane] = read_valid[lane] && !busy;
      copy_set[lane] = read_set[lane];
      port_write[lane] = write[lane];
    end
    for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
      port_write[LaneCount+1+port] = restore[port];
    end
    read_ram[ReportCopy] = report_read_valid && !busy;
    copy_set[ReportCopy] = report_read_set;
    port_write[LaneCount] = report_write;
    for (int unsigned bank = 0; bank < SlotBankCount; bank++) begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        free[bank][copy] = !(read_ram[copy] && set_bank(copy_set[copy]) == bank);
      end
    end
    for (int unsigned index = 0; index < PoolDepth; index++) begin
      live[index] = pool_pending[index] != '0;
      opened[index] = 1'b0;
      written[index] = 1'b0;
      drained[index] = '0;
    end

    // Drains, one per bank from its pointer
    if (!busy) begin
      for (int unsigned bank = 0; bank < SlotBankCount; bank++) begin
        for (int unsigned step = 0; step < PoolDepth; step++) begin
          int unsigned index;
          index = (pool_pointer[bank] + step) % PoolDepth;
          if (live[index] && set_bank(pool_set[index]) == bank
              && (pool_pending[index] & free[bank]) != '0) begin
            drained[index] = pool_pending[index] & free[bank];
            pool_pointer[bank] = (index + 1) % PoolDepth;
            drain_count++;
            break;
          end
        end
      end
    end

    // Writes in port order
    for (int unsigned port = 0; port < Ports; port++) begin
      int target;
      if (!port_write[port].valid || busy
          || !(port_write[port].parts.quote || port_write[port].parts.holding)) begin
        continue;
      end
      target = -1;
      for (int unsigned index = 0; index < PoolDepth; index++) begin
        if ((live[index] || opened[index]) && pool_set[index] == port_write[port].set
            && pool_way[index] == port_write[port].way) begin
          target = index;
        end
      end
      if (target >= 0) begin
        merge_count++;
      end else begin
        for (int unsigned index = 0; index < PoolDepth; index++) begin
          if (!live[index] && !opened[index]) begin
            target = index;
            break;
          end
        end
        if (target < 0) begin
          $error("pool model overflows");
          continue;
        end
        opened[target] = 1'b1;
        pool_set[target] = port_write[port].set;
        pool_way[target] = port_write[port].way;
        open_count++;
      end
      written[target] = 1'b1;
      table_write(port_write[port]);
    end

    occupancy = 0;
    for (int unsigned index = 0; index < PoolDepth; index++) begin
      if (written[index]) begin
        pool_pending[index] = '1;
      end else begin
        pool_pending[index] = pool_pending[index] & ~drained[index];
      end
      if (pool_pending[index] != '0) occupancy++;
    end
    for (int unsigned stage = WriteDelay - 1; stage > 0; stage--) begin
      reserve_line[stage] = reserve_line[stage-1];
    end
    reserve_line[0] = read_ram[LaneCount-1:0];
    for (int unsigned stage = 0; stage < WriteDelay; stage++) begin
      occupancy += $countones(reserve_line[stage]);
    end
    if (occupancy > max_occupancy) max_occupancy = occupancy;
  endfunction

  // Stimulus state
  phase_e phase;
  logic [SlotSetWidth-1:0] hot_set[8];
  logic [SlotSetWidth-1:0] one_set;
  logic [LaneCount-1:0] lane_read_hist[WriteDelay+1];
  logic [LaneCount-1:0][SlotSetWidth-1:0] lane_set_hist[WriteDelay+1];
  logic hold_hist[3];
  logic low_prev;
  int unsigned last_report_read;
  int unsigned last_report_write;
  int unsigned cycle;
  logic busy_now;
  logic busy_before;
  logic first_after_init;
  int unsigned first_reads;

  // Checks
  logic [LaneCount-1:0] expect_lane;
  logic [LaneCount-1:0] expect_zero;
  slot_lane_view_t [LaneCount-1:0][SlotWayCount-1:0] expect_view;
  logic expect_report;
  logic expect_report_zero;
  slot_record_t [SlotWayCount-1:0] expect_record;
  logic expect_hold;
  int unsigned error_count;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned restore_count;
  int unsigned report_count;
  int unsigned hold_cycles;
  int unsigned phase_hold_cycles;
  int unsigned init_reads;

  function automatic logic [SlotSetWidth-1:0] bank_set(int unsigned bank, int unsigned row);
    return SlotSetWidth'((row << BankWidth) | bank);
  endfunction

  function automatic slot_record_t random_record();
    logic [$bits(slot_record_t)-1:0] bits;
    bits = '0;
    for (int unsigned word = 0; word < ($bits(slot_record_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(slot_record_t)'($urandom);
    end
    return slot_record_t'(bits);
  endfunction

  function automatic slot_parts_t random_parts(phase_e current);
    int unsigned pick;
    pick = $urandom % 8;
    if (current != PhaseParts && current != PhaseRandom) return '{quote: 1'b1, holding: 1'b1};
    if (pick < 3) return '{quote: 1'b1, holding: 1'b0};
    if (pick < 6) return '{quote: 1'b0, holding: 1'b1};
    return '{quote: 1'b1, holding: 1'b1};
  endfunction

  function automatic logic [SlotSetWidth-1:0] phase_read_set(phase_e current, int unsigned lane);
    case (current)
      PhaseOneSlot: return one_set;
      PhaseHotBank: return bank_set(0, lane + 1);
      PhaseFullQueue: return bank_set(0, $urandom % RowCount);
      PhaseParts: return hot_set[$urandom%2];
      default: begin
        if (($urandom % 8) == 0) return SlotSetWidth'($urandom);
        return hot_set[$urandom%8];
      end
    endcase
  endfunction

  task automatic drive_idle();
    read_valid = '0;
    read_set = '0;
    report_read_valid = 1'b0;
    report_read_set = '0;
    write = '0;
    report_write = '0;
    restore = '0;
  endtask

  // New inputs for this cycle, by the rules of the ingress and restore path
  task automatic drive_cycle();
    logic reads_allowed;
    int unsigned read_percent;
    drive_idle();
    reads_allowed = !hold_hist[2];
    case (phase)
      PhaseOneSlot, PhaseHotBank, PhaseFullQueue: read_percent = 100;
      PhaseIdle: read_percent = 0;
      default: read_percent = 70;
    endcase

    // Lane reads
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (reads_allowed && ($urandom % 100) < read_percent) begin
        read_valid[lane] = 1'b1;
        read_set[lane] = phase_read_set(phase, lane);
      end
    end
    // Every copy reads in the first cycle after init
    if (first_after_init) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        read_valid[lane] = 1'b1;
        read_set[lane] = hot_set[lane%8];
      end
    end
    // A read now and then during init, which must return zero
    if (busy_now && ($urandom % 16) == 0) begin
      read_valid[0] = 1'b1;
      read_set[0] = SlotSetWidth'($urandom);
    end

    // Lane writes, each to the set its lane read WriteDelay cycles before
    if (!busy_now) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic want;
        logic [SlotWayWidth-1:0] way;
        if (!lane_read_hist[WriteDelay-1][lane]) continue;
        case (phase)
          PhaseOneSlot: begin
            want = lane == LaneCount - 1;
            way = 1;
          end
          PhaseHotBank: begin
            want = 1'b1;
            way = SlotWayWidth'(lane);
          end
          PhaseFullQueue: begin
            want = ($urandom % 4) != 0;
            way = SlotWayWidth'($urandom);
          end
          default: begin
            want = ($urandom % 2) == 0;
            way = SlotWayWidth'($urandom);
          end
        endcase
        if (!want) continue;
        for (int unsigned other = 0; other < lane; other++) begin
          if (write[other].valid && write[other].set == lane_set_hist[WriteDelay-1][lane]
              && write[other].way == way) begin
            want = 1'b0;
          end
        end
        if (!want) continue;
        write[lane] = '{
            valid: 1'b1,
            parts: random_parts(phase),
            set: lane_set_hist[WriteDelay-1][lane],
            way: way,
            record: random_record()
        };
        write_count++;
      end
    end

    // Report reads and writes, at most once in two cycles each
    if (!busy_now && cycle >= last_report_read + 2 && (($urandom % 3) == 0 || first_after_init))
        begin
      report_read_valid = 1'b1;
      report_read_set = (phase == PhaseOneSlot) ? one_set : phase_read_set(PhaseRandom, 0);
      last_report_read = cycle;
    end
    if (!busy_now && phase != PhaseIdle && cycle >= last_report_write + 2
        && ($urandom % 4) == 0) begin
      int unsigned lane;
      lane = $urandom % LaneCount;
      report_write = '{
          valid: 1'b1,
          parts: (($urandom % 2) == 0) ? '{quote: 1'b0, holding: 1'b1} : random_parts(phase),
          set: hot_set[$urandom%8],
          way: SlotWayWidth'($urandom),
          record: random_record()
      };
      // Where the lanes keep their banks busy, reports hit the lanes' slots
      if (phase == PhaseOneSlot) begin
        report_write.set = one_set;
        report_write.way = 1;
      end else if (phase == PhaseHotBank) begin
        report_write.set = bank_set(0, lane + 1);
        report_write.way = SlotWayWidth'(lane);
      end
      last_report_write = cycle;
      report_count++;
    end

    // Restore rows while the pool had room in the cycle before
    if (!busy_now && low_prev) begin
      int unsigned restore_percent;
      case (phase)
        PhaseRestore: restore_percent = 90;
        PhaseParts, PhaseRandom, PhaseFullQueue: restore_percent = 15;
        default: restore_percent = 0;
      endcase
      if (($urandom % 100) < restore_percent) begin
        for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
          if (($urandom % 3) == 0) continue;
          restore[port] = '{
              valid: 1'b1,
              parts: '{quote: 1'b1, holding: 1'b0},
              set: (phase == PhaseFullQueue) ? bank_set(0, $urandom % RowCount)
                  : hot_set[$urandom%8],
              way: SlotWayWidth'($urandom),
              record: (($urandom % 3) == 0) ? '0 : random_record()
          };
          restore_count++;
        end
      end
    end
  endtask

  // Checks of this cycle's outputs, at the falling edge
  task automatic check_cycle();
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (expect_lane[lane]) begin
        read_count++;
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          slot_lane_view_t want;
          want = expect_zero[lane] ? '0 : expect_view[lane][way];
          if (read_data[lane][way] !== want) begin
            error_count++;
            if (error_count < 10) begin
              $error("cycle %0d lane %0d way %0d read %h, expected %h", cycle, lane, way,
                     read_data[lane][way], want);
            end
          end
        end
      end
    end
    if (expect_report) begin
      read_count++;
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        slot_record_t want;
        want = expect_report_zero ? '0 : expect_record[way];
        if (report_read_data[way] !== want) begin
          error_count++;
          if (error_count < 10) begin
            $error("cycle %0d report way %0d read %h, expected %h", cycle, way,
                   report_read_data[way], want);
          end
        end
      end
    end
    if (hold !== expect_hold || low !== !expect_hold) begin
      error_count++;
      if (error_count < 10) begin
        $error("cycle %0d hold %b low %b, the model expects hold %b at occupancy %0d", cycle,
               hold, low, expect_hold, occupancy);
      end
    end
    if (hold) begin
      hold_cycles++;
      phase_hold_cycles++;
    end
  endtask

  // Model edge and the expected reads of this cycle
  task automatic model_cycle();
    model_edge(busy_now);
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      expect_lane[lane] = read_valid[lane];
      expect_zero[lane] = busy_now;
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        expect_view[lane][way] = slot_lane_view(table_read(read_set[lane], SlotWayWidth'(way)));
      end
      if (busy_now && read_valid[lane]) init_reads++;
    end
    expect_report = report_read_valid;
    expect_report_zero = busy_now;
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      expect_record[way] = table_read(report_read_set, SlotWayWidth'(way));
    end
    expect_hold = occupancy > HoldMark;
    // Histories for the next cycle
    for (int unsigned stage = WriteDelay; stage > 0; stage--) begin
      lane_read_hist[stage] = lane_read_hist[stage-1];
      lane_set_hist[stage] = lane_set_hist[stage-1];
    end
    lane_read_hist[0] = busy_now ? '0 : read_valid;
    lane_set_hist[0] = read_set;
  endtask

  task automatic history_reset();
    for (int unsigned stage = 0; stage <= WriteDelay; stage++) begin
      lane_read_hist[stage] = '0;
      lane_set_hist[stage] = '0;
    end
    hold_hist[0] = 1'b0;
    hold_hist[1] = 1'b0;
    hold_hist[2] = 1'b0;
    low_prev = 1'b1;
    expect_lane = '0;
    expect_report = 1'b0;
    expect_hold = 1'b0;
  endtask

  // One cycle: check the outputs, note the hold, drive, and step the model
  task automatic run_cycle();
    @(negedge clk);
    cycle++;
    busy_before = busy_now;
    busy_now = !init_done;
    first_after_init = busy_before && !busy_now;
    if (first_after_init) first_reads++;
    check_cycle();
    hold_hist[2] = hold_hist[1];
    hold_hist[1] = hold_hist[0];
    hold_hist[0] = hold;
    drive_cycle();
    model_cycle();
    low_prev = low;
  endtask

  // Reset: the table reads as cleared and the pool is empty. Init must end
  // exactly one row count of cycles after the reset is released.
  task automatic apply_reset(int unsigned release_cycles);
    int unsigned init_cycles;
    @(negedge clk);
    rst_ni = 1'b0;
    drive_idle();
    table_model.delete();
    pool_reset();
    history_reset();
    repeat (release_cycles) @(negedge clk);
    #2 rst_ni = 1'b1;
    // A read in the first cycle after the reset ends
    init_cycles = 0;
    @(negedge clk);
    cycle++;
    busy_now = !init_done;
    if (!busy_now) begin
      error_count++;
      $error("init done in the first cycle after reset");
    end
    read_valid = '0;
    read_valid[0] = 1'b1;
    read_set[0] = hot_set[0];
    model_cycle();
    init_cycles = 1;
    while (1) begin
      run_cycle();
      init_cycles++;
      if (init_done) break;
    end
    if (init_cycles != RowCount) begin
      error_count++;
      $error("init took %0d cycles, expected %0d", init_cycles, RowCount);
    end
  endtask

  task automatic run_phase(phase_e next, int unsigned cycles, string name,
                           logic expect_no_hold, logic expect_some_hold);
    phase = next;
    phase_hold_cycles = 0;
    repeat (cycles) run_cycle();
    $display("phase %s: %0d hold cycles, max occupancy %0d", name, phase_hold_cycles,
             max_occupancy);
    if (expect_no_hold && phase_hold_cycles != 0) begin
      error_count++;
      $error("phase %s held the ingress for %0d cycles", name, phase_hold_cycles);
    end
    if (expect_some_hold && phase_hold_cycles == 0) begin
      error_count++;
      $error("phase %s never held the ingress", name);
    end
  endtask

  initial begin
    error_count = 0;
    read_count = 0;
    write_count = 0;
    restore_count = 0;
    report_count = 0;
    hold_cycles = 0;
    init_reads = 0;
    first_reads = 0;
    busy_now = 1'b1;
    merge_count = 0;
    open_count = 0;
    drain_count = 0;
    max_occupancy = 0;
    cycle = 0;
    last_report_read = 0;
    last_report_write = 0;
    phase = PhaseRandom;
    for (int unsigned index = 0; index < 8; index++) begin
      hot_set[index] = bank_set(index % 2, 1 + index / 2);
    end
    one_set = bank_set(SlotBankCount - 1, 3);
    drive_idle();
    rst_ni = 1'b0;
    apply_reset(3);

    run_phase(PhaseRandom, 3000, "random", 1'b0, 1'b0);
    run_phase(PhaseIdle, 30, "idle", 1'b0, 1'b0);
    run_phase(PhaseOneSlot, 2000, "every entry on one slot", 1'b1, 1'b0);
    run_phase(PhaseIdle, 30, "idle", 1'b0, 1'b0);
    run_phase(PhaseHotBank, 2000, "hot bank, merging writes", 1'b1, 1'b0);
    run_phase(PhaseFullQueue, 2000, "writes meeting in one bank", 1'b0, 1'b1);
    run_phase(PhaseRestore, 2000, "restores while lanes stream", 1'b0, 1'b0);
    run_phase(PhaseParts, 3000, "parts merging", 1'b0, 1'b0);
    run_phase(PhaseFullQueue, 500, "writes meeting in one bank", 1'b0, 1'b1);

    // Reset in mid-operation, with the pool full of writes
    apply_reset(2);
    run_phase(PhaseRandom, 2000, "random after reset", 1'b0, 1'b0);
    run_phase(PhaseFullQueue, 300, "writes meeting in one bank", 1'b0, 1'b1);
    apply_reset(1);
    run_phase(PhaseParts, 2000, "parts merging after reset", 1'b0, 1'b0);

    @(negedge clk);
    $display("slot_store: %0d reads, %0d writes, %0d restores, %0d report writes",
             read_count, write_count, restore_count, report_count);
    $display("slot_store: %0d opens, %0d merges, %0d drains, %0d hold cycles, %0d init reads",
             open_count, merge_count, drain_count, hold_cycles, init_reads);
    $display("slot_store: max occupancy %0d, pool of %0d, %0d errors", max_occupancy,
             PoolDepth, error_count);
    if (error_count != 0 || read_count == 0 || write_count == 0 || restore_count == 0
        || hold_cycles == 0 || init_reads == 0 || merge_count == 0 || first_reads != 3) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Slot table lane copies against an array model
module ptr_slot_store_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned RecordWidth = 64;
  localparam int unsigned WayCount = 4;
  localparam int unsigned WayWidth = 2;
  localparam int unsigned SetCount = SlotCount / WayCount;
  localparam int unsigned SetWidth = $clog2(SetCount);
  localparam int unsigned HotSets = 8;
  localparam int unsigned CycleCount = 20000;

  logic                                                   clk;
  // The bound queue checkers read the reset in disable iff, next to the
  // asynchronous reset of the flops, and build no logic from it
  /* verilator lint_off SYNCASYNCNET */
  logic                                                   rst_ni;
  /* verilator lint_on SYNCASYNCNET */
  logic [LaneCount-1:0]                                   read_valid;
  logic [LaneCount-1:0][   SetWidth-1:0]                  read_set;
  logic [LaneCount-1:0][   WayCount-1:0][RecordWidth-1:0] read_data;
  logic [LaneCount-1:0]                                   write_valid;
  logic [LaneCount-1:0][   SetWidth-1:0]                  write_set;
  logic [LaneCount-1:0][   WayWidth-1:0]                  write_way;
  logic [LaneCount-1:0][RecordWidth-1:0]                  write_record;
  logic [LaneCount-1:0]                                   restore_valid;
  logic [LaneCount-1:0][   SetWidth-1:0]                  restore_set;
  logic [LaneCount-1:0][   WayWidth-1:0]                  restore_way;
  logic [LaneCount-1:0][RecordWidth-1:0]                  restore_record;
  logic                                                   hold;
  logic                                                   low;
  logic                                                   init_done;

  ptr_slot_store #(
      .RecordWidth(RecordWidth)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .read_valid_s1_i  (read_valid),
      .read_set_s1_i    (read_set),
      .read_data_s2_o   (read_data),
      .write_valid_i    (write_valid),
      .write_set_i      (write_set),
      .write_way_i      (write_way),
      .write_record_i   (write_record),
      .restore_valid_i  (restore_valid),
      .restore_set_i    (restore_set),
      .restore_way_i    (restore_way),
      .restore_record_i (restore_record),
      .store_hold_o     (hold),
      .store_low_o      (low),
      .store_init_done_o(init_done)
  );

  // Model of the hot sets, every other set stays cleared
  logic [RecordWidth-1:0] model[HotSets][WayCount];
  logic [SetWidth-1:0] hot_set[HotSets];
  logic [LaneCount-1:0] expect_valid;
  logic [LaneCount-1:0][WayCount-1:0][RecordWidth-1:0] expect_data;
  int unsigned error_count;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned restore_count;
  int unsigned hold_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sets that share banks, so queues merge, forward and fill
  function automatic logic [SetWidth-1:0] pick_set();
    return hot_set[$urandom%HotSets];
  endfunction

  function automatic int find_hot(logic [SetWidth-1:0] set);
    for (int unsigned index = 0; index < HotSets; index++) begin
      if (hot_set[index] == set) return index;
    end
    return -1;
  endfunction

  task automatic drive_idle();
    read_valid = '0;
    read_set = '0;
    write_valid = '0;
    write_set = '0;
    write_way = '0;
    write_record = '0;
    restore_valid = '0;
    restore_set = '0;
    restore_way = '0;
    restore_record = '0;
  endtask

  initial begin
    int unsigned stop_writes;
    error_count = 0;
    read_count = 0;
    write_count = 0;
    restore_count = 0;
    hold_cycles = 0;
    stop_writes = 0;
    for (int unsigned index = 0; index < HotSets; index++) begin
      hot_set[index] = SetWidth'((index % 2) + SlotBankCount * (index / 2));
      for (int unsigned way = 0; way < WayCount; way++) begin
        model[index][way] = '0;
      end
    end
    expect_valid = '0;
    drive_idle();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    while (!init_done) @(negedge clk);

    for (int unsigned cycle = 0; cycle < CycleCount; cycle++) begin
      logic [LaneCount*2-1:0][SetWidth+WayWidth-1:0] used;
      int unsigned used_count;
      @(negedge clk);

      // Reads of the previous cycle
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (expect_valid[lane]) begin
          read_count++;
          if (read_data[lane] !== expect_data[lane]) begin
            error_count++;
            if (error_count < 10) begin
              $error("cycle %0d lane %0d read %h, expected %h", cycle, lane, read_data[lane],
                     expect_data[lane]);
            end
          end
        end
      end

      // New stimulus. Writes stop while the hold is up, as the ingress would.
      drive_idle();
      if (hold) begin
        hold_cycles++;
        stop_writes = 3;
      end else if (stop_writes != 0) begin
        stop_writes--;
      end
      used_count = 0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic duplicate;
        // Every few thousand cycles the lanes read bank 0 in every cycle, so
        // its queues cannot drain and the hold must come up
        if ((cycle % 3000) < 400) begin
          read_valid[lane] = 1'b1;
          read_set[lane]   = hot_set[2*($urandom%(HotSets/2))];
        end else if (($urandom % 4) != 0) begin
          read_valid[lane] = 1'b1;
          read_set[lane]   = (($urandom % 8) == 0) ? SetWidth'($urandom) : pick_set();
        end
        if (stop_writes == 0 && ($urandom % 3) == 0) begin
          write_set[lane] = pick_set();
          write_way[lane] = WayWidth'($urandom);
          duplicate = 1'b0;
          for (int unsigned other = 0; other < used_count; other++) begin
            if (used[other] == {write_set[lane], write_way[lane]}) duplicate = 1'b1;
          end
          if (!duplicate) begin
            write_valid[lane]  = 1'b1;
            write_record[lane] = {$urandom, $urandom};
            used[used_count]   = {write_set[lane], write_way[lane]};
            used_count++;
          end
        end
      end
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic duplicate;
        if (low && ($urandom % 6) == 0) begin
          restore_set[lane] = pick_set();
          restore_way[lane] = WayWidth'($urandom);
          duplicate = 1'b0;
          for (int unsigned other = 0; other < used_count; other++) begin
            if (used[other] == {restore_set[lane], restore_way[lane]}) duplicate = 1'b1;
          end
          if (!duplicate) begin
            restore_valid[lane] = 1'b1;
            restore_record[lane] = (($urandom % 3) == 0) ? '0 : {$urandom, $urandom};
            used[used_count] = {restore_set[lane], restore_way[lane]};
            used_count++;
          end
        end
      end

      // Model, writes visible to reads of the same cycle
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (write_valid[lane]) begin
          model[find_hot(write_set[lane])][write_way[lane]] = write_record[lane];
          write_count++;
        end
        if (restore_valid[lane]) begin
          model[find_hot(restore_set[lane])][restore_way[lane]] = restore_record[lane];
          restore_count++;
        end
      end
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        int hot;
        expect_valid[lane] = read_valid[lane];
        hot = find_hot(read_set[lane]);
        for (int unsigned way = 0; way < WayCount; way++) begin
          expect_data[lane][way] = (hot >= 0) ? model[hot][way] : '0;
        end
      end
    end

    @(negedge clk);
    $display("slot_store: %0d reads, %0d writes, %0d restores, %0d hold cycles, %0d errors",
             read_count, write_count, restore_count, hold_cycles, error_count);
    if (error_count != 0 || read_count == 0 || write_count == 0 || restore_count == 0
        || hold_cycles == 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

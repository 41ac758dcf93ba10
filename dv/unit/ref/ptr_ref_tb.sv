// Instrument table unit testbench
module ptr_ref_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned InitLimit = InstrumentCount + 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned HotCount = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  beat_t                      beat;
  update_t                    update;
  instr_rec_t [LaneCount-1:0] lane_instr;
  logic                       update_ready;
  logic                       init_done;

  ptr_ref u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ing_ref_beat_s1_i     (beat),
      .ing_ref_update_s1_i   (update),
      .ref_lane_instr_s2_o   (lane_instr),
      .ref_ing_update_ready_o(update_ready),
      .ref_init_done_o       (init_done)
  );

  // Run control
  int unsigned random_cycles = 30000;
  int unsigned error_count = 0;
  int unsigned cycle = 0;
  bit          sweep = 1'b0;
  int unsigned sweep_row = 0;
  bit          driving = 1'b0;

  int unsigned seen_update = 0;
  int unsigned seen_update_ignored = 0;
  int unsigned seen_update_outside = 0;
  int unsigned seen_same_cycle_hit = 0;
  int unsigned seen_pending = 0;
  int unsigned seen_pending_hit = 0;
  int unsigned seen_outside_read = 0;
  int unsigned seen_valid_read = 0;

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

  // Stimulus, driven on the falling edge
  bit send_update;

  initial begin
    beat = '0;
    update = '0;
    send_update = 1'b0;
    for (int unsigned i = 0; i < InstrumentCount; i++) begin
      table_model[i] = '0;
    end
    // The hot ids share their low address bits, so they fall in one bank and reads there keep
    // writes pending
    for (int unsigned i = 0; i < HotCount; i++) begin
      hot_id[i] = 32'((i * 8 + InstrumentCount - 64) % InstrumentCount);
    end
    hot_id[0] = 32'd0;
    void'($value$plusargs("cycles=%d", random_cycles));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    beat <= '0;
    update <= '0;
    update.kind <= UpdNone;
    if (driving && !sweep) begin
      beat_t next;
      for (int unsigned i = 0; i < DataWidth / 32; i++) begin
        next.data[i*32+:32] = $urandom;
      end
      next.valid = $urandom_range(99) < 85;
      next.first = 1'b0;
      next.last = 1'b0;
      next.entry_valid = '0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        next.entry_valid[lane] = $urandom_range(99) < 80;
        next.data[lane*LaneWidth+:32] = random_id();
      end
      beat <= next;
    end else if (sweep) begin
      beat_t next;
      next = '0;
      next.valid = 1'b1;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (sweep_row + lane < InstrumentCount) begin
          next.entry_valid[lane] = 1'b1;
          next.data[lane*LaneWidth+:32] = 32'(sweep_row + lane);
        end
      end
      beat <= next;
      sweep_row <= sweep_row + LaneCount;
    end
    if (send_update) begin
      update_t item;
      int unsigned pick;
      pick = $urandom_range(99);
      item.kind = (pick < 85) ? UpdInstrument : update_kind_e'($urandom_range(3, 2));
      pick = $urandom_range(99);
      if (pick < 60) item.index = 16'(hot_id[$urandom_range(HotCount-1)]);
      else if (pick < 92) item.index = 16'($urandom_range(InstrumentCount - 1));
      else item.index = 16'($urandom_range(16'hffff, InstrumentCount));
      for (int unsigned i = 0; i < 8; i++) begin
        item.data[i] = $urandom;
      end
      update <= item;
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
      end

      // The update of this cycle is seen by the reads of this cycle
      if (update.kind == UpdInstrument) begin
        if (update.index < InstrumentCount) begin
          for (int unsigned lane = 0; lane < LaneCount; lane++) begin
            if (beat.valid && beat.entry_valid[lane]
                && beat.data[lane*LaneWidth+:32] == 32'(update.index)) begin
              seen_same_cycle_hit++;
            end
          end
          table_model[update.index] = staged_record(update);
          seen_update++;
        end else begin
          seen_update_outside++;
        end
      end else if (update.kind != UpdNone) begin
        seen_update_ignored++;
      end

      if (u_dut.pend_q != '0) begin
        seen_pending++;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (beat.valid && beat.entry_valid[lane]
              && beat.data[lane*LaneWidth+:32] == 32'(u_dut.update_addr_q)) begin
            seen_pending_hit++;
          end
        end
      end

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

      // Pop at this edge only with ready high, the update follows in the next cycle
      send_update = driving && !sweep && update_ready && $urandom_range(99) < 40;
    end
  end

  // Sequence of the test
  initial begin
    wait (rst_n);
    while (!init_done) begin
      @(posedge clk);
      if (cycle > InitLimit) begin
        $fatal(1, "init not done after %0d cycles", cycle);
      end
    end
    $display("init done after %0d cycles", cycle);
    @(negedge clk);
    driving = 1'b1;
    repeat (random_cycles) @(posedge clk);

    // Read back every row
    @(negedge clk);
    sweep = 1'b1;
    wait (sweep_row >= InstrumentCount);
    @(negedge clk);
    sweep   = 1'b0;
    driving = 1'b0;
    repeat (4) @(posedge clk);

    $display("updates: written %0d outside %0d other kinds %0d", seen_update, seen_update_outside,
             seen_update_ignored);
    $display("bypass: same cycle %0d pending cycles %0d reads while pending %0d",
             seen_same_cycle_hit, seen_pending, seen_pending_hit);
    $display("reads: in range %0d outside %0d", seen_valid_read, seen_outside_read);
    if (seen_update == 0 || seen_update_outside == 0 || seen_update_ignored == 0) begin
      fail("an update case was never produced");
    end
    if (seen_same_cycle_hit == 0 || seen_pending == 0 || seen_pending_hit == 0) begin
      fail("a bypass case was never produced");
    end
    if (seen_outside_read == 0) fail("no read outside the table");

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

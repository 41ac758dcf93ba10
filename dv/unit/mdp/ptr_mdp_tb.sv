// Market-data reference-price unit testbench
//
// The reference is written from the specification (Market-data reference prices, and the
// ports' timing contract): edges are counted from the start, a record accepted at edge m is
// stamped C(m), a beat accepted at edge t sees the records accepted up to t - 1 less those that
// a clear applied up to t erased, a clear at e erases the records accepted up to e + 1, lowers
// ready in the cycles that end at e + 2 to e + 129 and restarts C at e + 1, and reset acts as a
// clear at r - 1. The checks sample the design's outputs at each rising edge, which shows the
// cycle that ends there, and the stimulus changes at the falling edges. The age counter is
// short (a unit of 8 cycles, saturation at 40) so that it saturates within the test.

// The checks keep the model with blocking assignments in order within an edge, counters start
// from a declared value, the checks sample the reset, and helpers take whole records but read
// only some fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_mdp_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned UnitLog2 = 3;
  localparam int unsigned Limit = 40;
  localparam int unsigned SweepCycles = 128;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned HotCount = 5;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned Offsets = 9;
  localparam int unsigned OffsetSpan = 4;
  localparam int NoEdge = -1000000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                              md_tvalid;
  logic                              md_tready;
  logic            [MdDataWidth-1:0] md_tdata;
  beat_t                             beat;
  update_t                           update;
  md_word_t        [  LaneCount-1:0] lane_word;
  logic            [ MdAgeWidth-1:0] lane_now;
  logic                              lane_saturated;
  logic            [ MdAgeWidth-1:0] lane_max_age;
  logic                              peek_valid;
  logic            [           31:0] peek_instrument;
  logic                              peek_done;
  md_peek_result_t                   peek_result;
  logic                              aud_record;
  logic                              aud_drop;
  logic                              aud_clear;
  logic                              init_done;

  ptr_mdp #(
      .AgeUnitLog2(UnitLog2),
      .AgeLimit   (MdAgeWidth'(Limit))
  ) u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .md_tvalid_i              (md_tvalid),
      .md_tready_o              (md_tready),
      .md_tdata_i               (md_tdata),
      .ing_mdp_beat_s1_i        (beat),
      .ing_mdp_update_s1_i      (update),
      .mdp_lane_word_s2_o       (lane_word),
      .mdp_lane_now_s2_o        (lane_now),
      .mdp_lane_saturated_s2_o  (lane_saturated),
      .mdp_lane_max_age_s2_o    (lane_max_age),
      .csr_mdp_peek_valid_i     (peek_valid),
      .csr_mdp_peek_instrument_i(peek_instrument),
      .mdp_csr_peek_done_o      (peek_done),
      .mdp_csr_peek_o           (peek_result),
      .mdp_aud_record_o         (aud_record),
      .mdp_aud_drop_o           (aud_drop),
      .mdp_aud_clear_o          (aud_clear),
      .mdp_init_done_o          (init_done)
  );

  // Run control and coverage
  int          error_count = 0;
  int          edge_n = 0;
  int unsigned checked_words = 0;
  int unsigned checked_valid_words = 0;
  int unsigned seen_offset                   [LaneCount][Offsets];
  int unsigned seen_records = 0;
  int unsigned seen_drops = 0;
  int unsigned seen_clear_records = 0;
  int unsigned seen_host_clears = 0;
  int unsigned seen_resets = 0;
  int unsigned seen_reset_in_traffic = 0;
  int unsigned seen_sweep_reads = 0;
  int unsigned seen_erased_late = 0;
  int unsigned seen_saturated_valid = 0;
  int unsigned seen_max_age_change = 0;
  int unsigned seen_full_lanes_record = 0;
  int unsigned seen_hot_every_cycle = 0;
  int unsigned seen_peeks = 0;
  int unsigned seen_peek_waited = 0;
  int unsigned seen_peek_forwarded = 0;
  int unsigned seen_peek_sweep = 0;
  int unsigned seen_peek_after_reset = 0;
  int unsigned seen_peek_unknown = 0;
  int unsigned seen_peek_valid = 0;
  int unsigned seen_peek_saturated = 0;
  int unsigned seen_clear_old_message = 0;
  int unsigned seen_clear_forward = 0;
  int unsigned seen_peek_saturation_edge = 0;
  int unsigned seen_update_other = 0;
  int unsigned seen_ready_low = 0;

  function automatic void fail(string what);
    error_count++;
    $error("edge %0d: %s", edge_n, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Reference state from the specification
  typedef struct {
    int          m;
    bit          valid;
    int unsigned stamp;
    logic [31:0] price;
  } rec_t;

  typedef struct {
    int          e;
    int unsigned value;
  } max_age_t;

  typedef struct {
    bit          valid;
    int unsigned stamp;
    logic [31:0] price;
    int          m;
  } seen_t;

  rec_t     history            [int][$];
  int       clears             [$];
  max_age_t max_ages           [$];
  bit       in_reset = 1'b1;
  int       reset_end = NoEdge;

  // The latest clear applied at or before edge t
  function automatic int last_clear(int t);
    for (int i = clears.size() - 1; i >= 0; i--) begin
      if (clears[i] <= t) return clears[i];
    end
    return NoEdge;
  endfunction

  // C(t): 0 at e + 1 after a clear at e, one more at every e + 1 + 2^UnitLog2 * k, up to Limit
  function automatic int unsigned age_at(int t);
    int e;
    int unsigned unit_count;
    e = last_clear(t - 1);
    if (e == NoEdge) return 0;
    unit_count = (t - e - 1) >> UnitLog2;
    return (unit_count > Limit) ? Limit : unit_count;
  endfunction

  // The word an entry of a beat accepted at t sees for an instrument
  function automatic seen_t word_seen(int t, logic [31:0] instrument);
    seen_t word;
    int    e;
    word = '{valid: 1'b0, stamp: 0, price: '0, m: NoEdge};
    if (instrument >= InstrumentCount || !history.exists(int'(instrument))) return word;
    for (int i = history[int'(instrument)].size() - 1; i >= 0; i--) begin
      rec_t rec;
      rec = history[int'(instrument)][i];
      if (rec.m <= t - 1) begin
        word.m = rec.m;
        e = last_clear(t);
        if (e != NoEdge && e >= rec.m - 1) return word;
        word.valid = rec.valid;
        word.stamp = rec.stamp;
        word.price = rec.price;
        return word;
      end
    end
    return word;
  endfunction

  function automatic int unsigned max_age_at(int t);
    for (int i = max_ages.size() - 1; i >= 0; i--) begin
      if (max_ages[i].e <= t) return max_ages[i].value;
    end
    return 0;
  endfunction

  // Ready in the cycle that ends at edge k
  function automatic bit ready_at(int k);
    for (int i = clears.size() - 1; i >= 0; i--) begin
      if (k >= clears[i] + 2 && k <= clears[i] + 1 + SweepCycles) return 1'b0;
      if (clears[i] + 1 + SweepCycles < k - 2 * SweepCycles) break;
    end
    return 1'b1;
  endfunction

  function automatic bit in_sweep_read(int t);
    int e;
    e = last_clear(t);
    return e != NoEdge && t <= e + SweepCycles;
  endfunction

  function automatic bit lane_reads(beat_t item, int unsigned lane);
    logic [31:0] id;
    id = item.data[lane*LaneWidth+:32];
    return item.valid && item.entry_valid[lane] && id < InstrumentCount;
  endfunction

  function automatic logic [31:0] lane_id(beat_t item, int unsigned lane);
    return item.data[lane*LaneWidth+:32];
  endfunction

  // Expectations of the beat in its lookup cycle, set at the edge after its ingest cycle
  bit                    pend_valid = 1'b0;
  int                    pend_t;
  bit    [LaneCount-1:0] pend_read;
  seen_t                 pend_word          [LaneCount];

  // Peek: start seen at w, read edge x, done expected at x + 2
  bit                    peek_wait = 1'b0;
  bit                    peek_read = 1'b0;
  int                    peek_w;
  int                    peek_x;
  logic  [         31:0] peek_id;
  seen_t                 peek_expect;
  int                    peek_free_edge = 0;
  bit                    peek_busy = 1'b0;

  // Instruments that the lanes read in the last beats, for the offsets of later records
  localparam int RecentBeats = 8;
  localparam longint NoId = -1;
  longint recent_read[RecentBeats][LaneCount];

  function automatic int mod_recent(int t);
    return ((t % RecentBeats) + RecentBeats) % RecentBeats;
  endfunction

  // Handshake of the last edge, for the stimulus' stream rules, and the count steps it makes
  bit md_hs = 1'b0;
  bit prev_record = 1'b0;
  bit prev_drop = 1'b0;

  // Checks and the reference at each rising edge
  always @(posedge clk) begin
    bit         hs;
    md_record_t rec;
    bit         expect_record;
    bit         expect_drop;
    edge_n++;
    hs = md_tvalid && md_tready;
    md_hs = hs;
    if (!rst_n) begin
      if (!in_reset || edge_n == 1) begin
        seen_resets++;
      end
      in_reset = 1'b1;
      reset_end = edge_n;
      pend_valid = 1'b0;
      peek_wait = 1'b0;
      peek_read = 1'b0;
      peek_busy = 1'b0;
      prev_record = 1'b0;
      prev_drop = 1'b0;
      // The flops take the reset level at the first edge of the bench at the latest
      if (edge_n > 1) begin
        if (md_tready !== 1'b0) fail("ready high in reset");
        if (init_done !== 1'b0) fail("init done in reset");
        if (peek_done !== 1'b0) fail("peek done in reset");
        if (aud_record !== 1'b0 || aud_drop !== 1'b0) fail("record count step in reset");
      end
      for (int i = 0; i < RecentBeats; i++) recent_read[i] = '{default: NoId};
    end else begin
      if (in_reset) begin
        // First edge after the internal reset ended at reset_end: a clear at reset_end - 1
        in_reset = 1'b0;
        clears.push_back(reset_end - 1);
        max_ages.push_back('{e: reset_end - 1, value: 0});
      end

      // Outputs of the cycle that ends here
      if (md_tready !== ready_at(edge_n)) begin
        fail($sformatf("ready %b, expected %b", md_tready, ready_at(edge_n)));
      end
      if (md_tready === 1'b0) seen_ready_low++;
      if (init_done !== (edge_n >= reset_end + 1 + SweepCycles)) begin
        fail($sformatf("init done %b", init_done));
      end

      // Updates applied at edge_n - 1, counted in this cycle
      if (aud_clear !== (update.kind == UpdMdClear)) fail("clear step wrong");
      if (update.kind == UpdMdClear) begin
        clears.push_back(edge_n - 1);
        seen_host_clears++;
      end else if (update.kind == UpdMdMaxAge) begin
        if (update.data[0][30:0] != max_age_at(edge_n - 1)) seen_max_age_change++;
        max_ages.push_back('{e: edge_n - 1, value: update.data[0][30:0]});
      end else if (update.kind != UpdNone) begin
        seen_update_other++;
      end

      // Lane words of the beat accepted at pend_t
      if (pend_valid) begin
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (pend_read[lane]) begin
            checked_words++;
            // A beat of the message before a clear still sees the records
            if (last_clear(pend_t + 1) == pend_t + 1 && pend_word[lane].valid) begin
              seen_clear_old_message++;
            end
            // A beat at a clear that reads the record whose write meets its read
            if (last_clear(pend_t) == pend_t && pend_word[lane].m == pend_t - 1) begin
              seen_clear_forward++;
            end
            if (lane_word[lane].valid !== pend_word[lane].valid) begin
              fail($sformatf(
                   "lane %0d beat %0d word valid %b, expected %b (record %0d)",
                   lane,
                   pend_t,
                   lane_word[lane].valid,
                   pend_word[lane].valid,
                   pend_word[lane].m
                   ));
            end else if (pend_word[lane].valid) begin
              checked_valid_words++;
              if (lane_word[lane].stamp !== MdAgeWidth'(pend_word[lane].stamp)
                  || lane_word[lane].price !== pend_word[lane].price) begin
                fail($sformatf(
                     "lane %0d beat %0d word %h, expected stamp %0d price %h",
                     lane,
                     pend_t,
                     lane_word[lane],
                     pend_word[lane].stamp,
                     pend_word[lane].price
                     ));
              end
              if (age_at(pend_t) == Limit) seen_saturated_valid++;
            end
          end
        end
        if (lane_now !== MdAgeWidth'(age_at(pend_t))) begin
          fail($sformatf("beat %0d now %0d, expected %0d", pend_t, lane_now, age_at(pend_t)));
        end
        if (lane_saturated !== (age_at(pend_t) == Limit)) fail("saturated flag wrong");
        if (lane_max_age !== MdAgeWidth'(max_age_at(pend_t))) begin
          fail($sformatf(
               "beat %0d max age %0d, expected %0d", pend_t, lane_max_age, max_age_at(pend_t)));
        end
      end
      pend_valid = 1'b0;

      // Record counts of the record accepted at edge_n - 1
      rec = md_record_t'(md_tdata);
      expect_record = 1'b0;
      expect_drop = 1'b0;
      if (aud_record !== prev_record || aud_drop !== prev_drop) begin
        fail($sformatf(
             "record steps %b %b, expected %b %b", aud_record, aud_drop, prev_record, prev_drop));
      end
      if (hs) begin
        if (32'(rec.instrument) < InstrumentCount) begin
          rec_t entry;
          expect_record = 1'b1;
          entry.m = edge_n;
          entry.valid = !rec.flags[0];
          entry.stamp = age_at(edge_n);
          entry.price = entry.valid ? rec.price : '0;
          history[int'(rec.instrument)].push_back(entry);
          if (history[int'(rec.instrument)].size() > HistoryDepth) begin
            void'(history[int'(rec.instrument)].pop_front());
          end
          seen_records++;
          if (rec.flags[0]) seen_clear_records++;
          // Reads of the two to four beats before the one that was in its ingest cycle
          for (int t = edge_n - int'(OffsetSpan); t <= edge_n - 2; t++) begin
            for (int unsigned lane = 0; lane < LaneCount; lane++) begin
              if (recent_read[mod_recent(t)][lane] == longint'(rec.instrument)) begin
                seen_offset[lane][edge_n-t+int'(OffsetSpan)]++;
              end
            end
          end
          if (last_clear(edge_n) >= edge_n - 1) seen_erased_late++;
        end else begin
          expect_drop = 1'b1;
          seen_drops++;
        end
      end
      prev_record = expect_record;
      prev_drop   = expect_drop;

      // Peek done and result, read at x with C(x - 1)
      if (peek_done !== (peek_read && edge_n == peek_x + 2)) begin
        fail($sformatf("peek done %b (read edge %0d)", peek_done, peek_read ? peek_x : -1));
      end else if (peek_done) begin
        md_peek_result_t want;
        want.valid = peek_expect.valid;
        want.saturated = age_at(peek_x - 1) == Limit;
        want.price = peek_expect.valid ? peek_expect.price : '0;
        want.age = peek_expect.valid ? MdAgeWidth'(age_at(peek_x - 1) - peek_expect.stamp) : '0;
        if (peek_result !== want) begin
          fail($sformatf("peek of %0d at %0d: %h, expected %h", peek_id, peek_x, peek_result, want
               ));
        end
        if (want.valid) seen_peek_valid++;
        if (age_at(peek_x - 1) == Limit - 1 && age_at(peek_x) == Limit) begin
          seen_peek_saturation_edge++;
        end
        if (want.saturated) seen_peek_saturated++;
        peek_read = 1'b0;
        peek_busy = 1'b0;
        peek_free_edge = edge_n + 1;
      end

      // Peek start held from w to w + 1, and its read edge x
      if (peek_valid) begin
        peek_wait = 1'b1;
        peek_w = edge_n - 1;
        peek_id = peek_instrument;
        seen_peeks++;
        if (peek_w == reset_end + 1) seen_peek_after_reset++;
        if (peek_id >= InstrumentCount) seen_peek_unknown++;
      end else if (peek_wait && edge_n >= peek_w + 2 && !lane_reads(beat, 0)) begin
        peek_wait = 1'b0;
        peek_read = 1'b1;
        peek_x = edge_n;
        peek_expect = word_seen(peek_x - 1, peek_id);
        if (peek_x > peek_w + 2) seen_peek_waited++;
        if (peek_expect.m == peek_x - 2) seen_peek_forwarded++;
        if (in_sweep_read(peek_x - 1)) seen_peek_sweep++;
      end
      if (peek_wait && peek_instrument !== peek_id) fail("peek instrument changed while busy");

      // Expectations of the beat accepted at edge_n - 1
      pend_valid = 1'b1;
      pend_t = edge_n - 1;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        pend_read[lane] = lane_reads(beat, lane);
        pend_word[lane] = word_seen(pend_t, lane_id(beat, lane));
        if (pend_read[lane]) begin
          if (in_sweep_read(pend_t)) seen_sweep_reads++;
          if (history.exists(int'(lane_id(beat, lane)))) begin
            for (int i = history[int'(lane_id(beat, lane))].size() - 1; i >= 0; i--) begin
              int offset;
              offset = history[int'(lane_id(beat, lane))][i].m - pend_t;
              if (offset >= -int'(OffsetSpan) && offset <= 1) begin
                seen_offset[lane][offset+OffsetSpan]++;
              end
            end
          end
        end
      end
      if (&pend_read && hs) seen_full_lanes_record++;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        recent_read[mod_recent(pend_t)][lane] = pend_read[lane] ? longint'(lane_id(beat, lane)) :
            NoId;
      end
    end
  end

  // Stimulus
  logic [31:0] hot_id[HotCount];
  int unsigned p_beat = 90;
  int unsigned p_entry = 80;
  int unsigned p_hot = 60;
  int unsigned p_md = 60;
  int unsigned p_unknown = 8;
  int unsigned p_clear_flag = 15;
  int unsigned p_update = 5;
  int unsigned p_clear = 3;
  int unsigned p_peek = 10;
  logic [31:0] price_seq = 32'h1000;

  function automatic logic [31:0] random_id(bit hot);
    int unsigned pick;
    if (hot) return hot_id[$urandom_range(HotCount-1)];
    pick = $urandom_range(99);
    if (pick < 90) return 32'($urandom_range(InstrumentCount - 1));
    if (pick < 95) return 32'hffff_ffff;
    return 32'($urandom_range(32'hffff_fffe, InstrumentCount));
  endfunction

  function automatic beat_t random_beat(bit valid);
    beat_t item;
    item = '0;
    for (int unsigned i = 0; i < $bits(beat_t) / 32; i++) begin
      item[i*32+:32] = $urandom;
    end
    item.valid = valid;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      item.entry_valid[lane] = $urandom_range(99) < p_entry;
      item.data[lane*LaneWidth+:32] = random_id($urandom_range(99) < p_hot);
    end
    return item;
  endfunction

  function automatic md_record_t random_record();
    md_record_t  rec;
    int unsigned pick;
    price_seq = price_seq + 32'($urandom_range(1, 7));
    rec.price = $urandom_range(99) < 50 ? price_seq : $urandom;
    rec.flags = 8'($urandom);
    rec.flags[0] = $urandom_range(99) < p_clear_flag;
    pick = $urandom_range(99);
    if (pick < p_unknown) begin
      rec.instrument = 24'($urandom_range(24'hff_ffff, InstrumentCount));
    end else if (pick < 60) begin
      rec.instrument = 24'(hot_id[$urandom_range(HotCount-1)]);
    end else begin
      rec.instrument = 24'($urandom_range(InstrumentCount - 1));
    end
    return rec;
  endfunction

  function automatic md_record_t record_for(logic [31:0] id);
    md_record_t rec;
    price_seq = price_seq + 32'($urandom_range(1, 7));
    rec.price = price_seq;
    rec.flags = 8'($urandom) & 8'hfe;
    rec.instrument = 24'(id);
    return rec;
  endfunction

  // A new record may be offered unless the last one still waits for its handshake
  function automatic bit md_free();
    return !md_tvalid || md_hs;
  endfunction

  task automatic offer_record(bit valid, md_record_t rec);
    if (md_free()) begin
      md_tvalid <= valid;
      md_tdata  <= rec;
    end
  endtask

  function automatic bit peek_can_start();
    return !peek_busy && edge_n >= peek_free_edge && rst_n && !in_reset;
  endfunction

  task automatic start_peek(logic [31:0] id);
    peek_valid <= 1'b1;
    peek_instrument <= id;
    peek_busy = 1'b1;
  endtask

  function automatic update_t random_update();
    update_t item;
    int unsigned pick;
    for (int unsigned i = 0; i < StageWordCount; i++) item.data[i] = $urandom;
    item.index = 16'($urandom);
    pick = $urandom_range(99);
    if (pick < p_clear) item.kind = UpdMdClear;
    else if (pick < 60) item.kind = UpdMdMaxAge;
    else item.kind = update_kind_e'($urandom_range(3, 1));
    if (item.kind == UpdMdMaxAge && $urandom_range(99) < 70) begin
      item.data[0] = {1'($urandom), 31'($urandom_range(Limit + 2))};
    end
    return item;
  endfunction

  // One cycle of random traffic, driven at the falling edge
  task automatic random_cycle();
    @(negedge clk);
    beat <= random_beat($urandom_range(99) < p_beat);
    update <= '0;
    peek_valid <= 1'b0;
    if (init_done && $urandom_range(99) < p_update) update <= random_update();
    offer_record($urandom_range(99) < p_md, random_record());
    if (peek_can_start() && $urandom_range(99) < p_peek) begin
      start_peek($urandom_range(99) < 80 ? random_id($urandom_range(99) < 70) : $urandom);
    end
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    beat <= '0;
    update <= '0;
    peek_valid <= 1'b0;
    offer_record(1'b0, '0);
  endtask

  // A lane reads one instrument in every cycle of a window while a record for it is accepted
  // in the middle of the window, so the lane reads it at every offset from -4 to +4 edges
  task automatic offset_window(int unsigned lane, logic [31:0] id);
    for (int i = 0; i < 9; i++) begin
      beat_t item;
      @(negedge clk);
      item = random_beat(1'b1);
      item.entry_valid[lane] = 1'b1;
      item.data[lane*LaneWidth+:32] = id;
      beat <= item;
      update <= '0;
      peek_valid <= 1'b0;
      offer_record(i == 3 || i == 4, record_for(id));
    end
  endtask

  // Every lane reads one instrument in every cycle while records for it come at every edge
  task automatic hot_cycles(int unsigned cycles, logic [31:0] id);
    for (int unsigned i = 0; i < cycles; i++) begin
      beat_t item;
      md_record_t rec;
      @(negedge clk);
      item = random_beat(1'b1);
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        item.entry_valid[lane] = 1'b1;
        item.data[lane*LaneWidth+:32] = id;
      end
      beat <= item;
      update <= '0;
      peek_valid <= 1'b0;
      rec = record_for(id);
      rec.flags[0] = $urandom_range(99) < 10;
      offer_record(1'b1, rec);
      if (peek_can_start() && $urandom_range(99) < 30) begin
        start_peek(id);
      end
      seen_hot_every_cycle++;
    end
  endtask

  // A clear at edge e with records for three instruments accepted at e - 1, e and e + 1, which
  // every lane reads around it. Lane 0 reads the record of e - 1 in the beat accepted at e,
  // whose read meets that record's write.
  task automatic clear_window();
    logic [31:0] ids[3];
    for (int unsigned i = 0; i < 3; i++) ids[i] = 32'($urandom_range(InstrumentCount - 1));
    for (int i = 0; i < 8 + int'(SweepCycles); i++) begin
      beat_t item;
      @(negedge clk);
      item = random_beat(1'b1);
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        item.entry_valid[lane] = 1'b1;
        item.data[lane*LaneWidth+:32] = ids[(i+lane+2)%3];
      end
      beat <= item;
      update <= '0;
      peek_valid <= 1'b0;
      // The negedge of cycle c..c+1 offers the record accepted at c + 1 and holds the update
      // applied at c, so the clear goes at i = 4 and the records at i = 2, 3 and 4
      if (i == 4) update.kind <= UpdMdClear;
      offer_record(i >= 2 && i <= 4, record_for(ids[(i+1)%3]));
      if (i == 5 && peek_can_start()) start_peek(ids[1]);
    end
  endtask

  // Reset asserted at a random time within a cycle, held for a few cycles
  task automatic reset_pulse(int unsigned cycles);
    int unsigned keep;
    // Traffic continues into the reset, with no peek start in its last cycle
    keep   = p_peek;
    p_peek = 0;
    random_cycle();
    p_peek = keep;
    #($urandom_range(4, 1));
    if ($urandom_range(1)) #5;
    rst_n = 1'b0;
    if (edge_n > 10) seen_reset_in_traffic++;
    md_tvalid <= 1'b0;
    beat <= '0;
    update <= '0;
    peek_valid <= 1'b0;
    @(posedge clk);
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset sweep, with beats and records offered throughout and a peek in the first cycle after
  // the internal reset ends
  task automatic reset_sweep(bit peek_first);
    if (peek_first) begin
      @(negedge clk);
      beat   <= random_beat(1'b1);
      update <= '0;
      offer_record(1'b1, random_record());
      start_peek(hot_id[0]);
    end
    while (!init_done) random_cycle();
  endtask

  // A peek read at the edge at which the counter saturates, which must show C(x - 1), one less
  task automatic saturation_peek();
    int target;
    int unsigned keep;
    keep   = p_peek;
    p_peek = 0;
    wait_peek();
    target = last_clear(edge_n) + 1 + int'(Limit << UnitLog2);
    if (target - 3 <= edge_n) begin
      fail("no room for the saturation peek");
    end
    while (edge_n < target - 3) random_cycle();
    random_cycle();
    start_peek(hot_id[0]);
    random_cycle();
    beat.entry_valid[0] <= 1'b0;
    p_peek = keep;
  endtask

  task automatic wait_peek();
    int unsigned guard;
    int unsigned keep;
    keep   = p_peek;
    p_peek = 0;
    guard  = 0;
    while (peek_busy || edge_n < peek_free_edge) begin
      random_cycle();
      guard++;
      if (guard > 400) begin
        fail("peek never finished");
        break;
      end
    end
    p_peek = keep;
  endtask

  // Sequence of the test
  initial begin
    md_tvalid = 1'b0;
    md_tdata = '0;
    beat = '0;
    update = '0;
    peek_valid = 1'b0;
    peek_instrument = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned i = 0; i < Offsets; i++) seen_offset[lane][i] = 0;
    end
    for (int unsigned i = 0; i < HotCount; i++) begin
      hot_id[i] = 32'((i * 131 + 7) % InstrumentCount);
    end
    hot_id[HotCount-1] = 32'(InstrumentCount - 1);

    // Reset and its sweep, with traffic offered and a peek in the first cycle after it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_sweep(1'b1);
    wait_peek();

    // Visibility at every offset in every lane
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned round = 0; round < 3; round++) begin
        offset_window(lane, 32'($urandom_range(InstrumentCount - 1)));
        repeat (3) idle_cycle();
      end
    end

    // Random traffic
    repeat (8000) random_cycle();

    // One instrument on every lane with a record at every edge, then full rate everywhere
    hot_cycles(300, hot_id[2]);
    p_md = 100;
    p_beat = 100;
    p_entry = 100;
    repeat (4000) random_cycle();

    // Clear sweeps with records around the clear
    for (int unsigned round = 0; round < 3; round++) begin
      clear_window();
      repeat (20) random_cycle();
    end

    // Peeks while lane 0 reads, and during a sweep
    p_peek   = 100;
    p_clear  = 6;
    p_update = 10;
    repeat (1500) random_cycle();
    p_clear = 3;
    p_update = 5;

    // Saturation: no clear for longer than the counter's range, then reads and peeks
    p_update = 0;
    p_md = 20;
    p_peek = 10;
    clear_window();
    saturation_peek();
    repeat (Limit * (1 << UnitLog2) + 200) random_cycle();
    p_update = 5;
    p_md = 60;
    p_entry = 80;
    p_beat = 90;
    p_peek = 10;

    // Reset in mid-traffic, then the reset sweep with traffic and a peek in its first cycle
    for (int unsigned round = 0; round < 2; round++) begin
      repeat (200) random_cycle();
      reset_pulse($urandom_range(4, 1));
      reset_sweep(1'b1);
      wait_peek();
    end

    // Back to back records, every lane reading, updates and clears at the marker rate
    p_md = 100;
    p_beat = 100;
    p_entry = 100;
    p_update = 30;
    repeat (6000) random_cycle();

    repeat (4) idle_cycle();
    wait_peek();

    $display(
        "words checked %0d (%0d valid, %0d saturated), records %0d (%0d clear flags, %0d erased late), drops %0d",
        checked_words, checked_valid_words, seen_saturated_valid, seen_records, seen_clear_records,
        seen_erased_late, seen_drops);
    $display("clears %0d, resets %0d (%0d in traffic), reads in sweeps %0d, ready low %0d cycles",
             seen_host_clears, seen_resets, seen_reset_in_traffic, seen_sweep_reads,
             seen_ready_low);
    $display(
        "peeks %0d: waited %0d, forwarded %0d, in sweeps %0d, after reset %0d, unknown %0d, valid %0d, saturated %0d",
        seen_peeks, seen_peek_waited, seen_peek_forwarded, seen_peek_sweep, seen_peek_after_reset,
        seen_peek_unknown, seen_peek_valid, seen_peek_saturated);
    $display("max age changes %0d, other updates %0d, full-lane records %0d, hot cycles %0d",
             seen_max_age_change, seen_update_other, seen_full_lanes_record, seen_hot_every_cycle);
    $display("clears: old-message reads %0d, reads meeting a write %0d, saturation-edge peeks %0d",
             seen_clear_old_message, seen_clear_forward, seen_peek_saturation_edge);
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      string line;
      line = $sformatf("lane %0d record offsets", lane);
      for (int unsigned i = 0; i < Offsets; i++) begin
        line = {line, $sformatf(" %0d:%0d", int'(i) - int'(OffsetSpan), seen_offset[lane][i])};
        if (seen_offset[lane][i] == 0)
          fail($sformatf("lane %0d never read at offset %0d", lane, int'(i) - int'(OffsetSpan)));
      end
      $display("%s", line);
    end
    if (seen_drops == 0) fail("no record dropped");
    if (seen_clear_records == 0) fail("no record with the clear flag");
    if (seen_host_clears < 3) fail("too few clears");
    if (seen_erased_late == 0) fail("no record erased in flight");
    if (seen_reset_in_traffic < 2) fail("no reset in traffic");
    if (seen_sweep_reads == 0) fail("no read during a sweep");
    if (seen_saturated_valid == 0) fail("no valid word read while saturated");
    if (seen_max_age_change == 0) fail("max age never changed");
    if (seen_full_lanes_record == 0) fail("no record with every lane reading");
    if (seen_peek_waited == 0) fail("no peek waited for lane 0");
    if (seen_peek_forwarded == 0) fail("no peek took a forwarded write");
    if (seen_peek_sweep == 0) fail("no peek during a sweep");
    if (seen_peek_after_reset < 2) fail("no peek in the first cycle after reset");
    if (seen_peek_unknown == 0) fail("no peek of an unknown instrument");
    if (seen_peek_valid == 0) fail("no valid peek");
    if (seen_peek_saturated == 0) fail("no peek while saturated");
    if (seen_clear_old_message == 0) fail("no beat of the earlier message at a clear");
    if (seen_clear_forward == 0) fail("no read at a clear that met a record's write");
    if (seen_peek_saturation_edge == 0) fail("no peek at the saturation edge");

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d edges", edge_n);
    $display("TEST PASSED");
    $finish;
  end

endmodule

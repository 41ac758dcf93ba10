// Unit testbench for the lane checks

// The scoreboard keeps its model with blocking assignments in order within an edge,
// stimulus signals start from a declared value, the scoreboard samples the reset,
// and helper functions take whole records but read only some fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_lane_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned EntryCount = 40000;
  localparam int unsigned PhaseLength = 2000;
  localparam int unsigned DrainCycles = 4;

  // Corner counters, every one must be hit
  typedef enum int unsigned {
    CornerCollarEdgePass,
    CornerCollarEdgeFail,
    CornerTickBelowThreshold,
    CornerTickAtThreshold,
    CornerLockedRejected,
    CornerLockedAllowed,
    CornerCrossed,
    CornerQtyAtMax,
    CornerQtyAboveMax,
    CornerNotionalAtMax,
    CornerNotionalAboveMax,
    CornerPriceMinimum,
    CornerPriceMaximum,
    CornerNotionalLargest,
    CornerInstrumentRange,
    CornerOrderSell,
    CornerOrderBuy,
    CornerSideInvalid,
    CornerReplaceSideInvalid,
    CornerMdFresh,
    CornerMdAgeAtMax,
    CornerMdAgeOverMax,
    CornerMdAgeLargest,
    CornerMdSaturated,
    CornerMdInvalid,
    CornerMdCollarEdgePass,
    CornerMdCollarEdgeFail,
    CornerMdStaleInBand,
    CornerMdStaleOutOfBand,
    CornerMdStaleQuantity,
    CornerMdStalePull,
    CornerMdStaleOrderNoSide,
    CornerHostStaleWord,
    CornerHostCollarEdgeStaleWord,
    CornerHostFarFromWord,
    CornerCount
  } corner_e;

  typedef struct packed {
    logic valid;
    logic is_order;
    logic new_order;
    logic [127:0] entry;
    instr_rec_t instr;
    logic reject_locked;
    tick_class_t [TickClassCount-1:0] tick;
    md_word_t md;
    logic [MdAgeWidth-1:0] now;
    logic saturated;
    logic [MdAgeWidth-1:0] max_age;
  } stim_t;

  typedef struct packed {
    logic valid;
    reason_e reason;
    logic bid_present;
    logic ask_present;
    logic [63:0] bid_notional;
    logic [63:0] ask_notional;
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  // Assert the reset with an edge, so a random start state is cleared too
  initial #0.5 rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  stim_t        stim_s1 = '0;
  stim_t        stim_s2 = '0;
  expect_t      expect_s3 = '0;
  expect_t      expect_s4 = '0;
  lane_result_t result_s4;

  ptr_lane u_dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ing_lane_valid_s1_i     (stim_s1.valid),
      .ing_lane_is_order_s1_i  (stim_s1.is_order),
      .ing_lane_new_order_s1_i (stim_s1.new_order),
      .ing_lane_entry_s1_i     (stim_s1.entry),
      .ref_lane_instr_s2_i     (stim_s2.instr),
      .mdp_lane_word_s2_i      (stim_s2.md),
      .mdp_lane_now_s2_i       (stim_s2.now),
      .mdp_lane_saturated_s2_i (stim_s2.saturated),
      .mdp_lane_max_age_s2_i   (stim_s2.max_age),
      .csr_lane_reject_locked_i(stim_s1.reject_locked),
      .csr_lane_tick_i         (stim_s1.tick),
      .lane_acct_result_s4_o   (result_s4)
  );

  // Reference check, written from the entry checks of the specification
  int unsigned corner_hits[CornerCount];
  int unsigned reason_hits[256];

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic expect_t reference(input stim_t stim);
    expect_t result;
    longint price[2];
    longint qty[2];
    bit present[2];
    logic [127:0] notional[2];
    longint unsigned instrument;
    tick_class_t tick;
    bit instrument_error;
    bit crossed;
    bit locked;
    bit qty_error;
    bit collar_error;
    bit tick_error;
    bit notional_error;
    bit side_error;
    bit fresh;
    bit reference_error;
    longint reference_price;
    longint host_distance;
    longint unsigned age;

    side_error = 0;
    instrument = longint'(stim.entry[31:0]);
    if (stim.is_order) begin
      bit buy;
      bit sell;
      buy = stim.entry[87:80] == 8'd0;
      sell = stim.entry[87:80] == 8'd1;
      if (!buy && !sell) begin
        if (stim.new_order) corner_hits[CornerSideInvalid]++;
        else corner_hits[CornerReplaceSideInvalid]++;
        side_error = stim.new_order;
      end
      price[0] = longint'(signed'(stim.entry[63:32]));
      price[1] = price[0];
      qty[0] = buy ? longint'(stim.entry[79:64]) : 0;
      qty[1] = sell ? longint'(stim.entry[79:64]) : 0;
      if (qty[0] != 0) corner_hits[CornerOrderBuy]++;
      if (qty[1] != 0) corner_hits[CornerOrderSell]++;
    end else begin
      price[0] = longint'(signed'(stim.entry[63:32]));
      price[1] = longint'(signed'(stim.entry[95:64]));
      qty[0]   = longint'(stim.entry[111:96]);
      qty[1]   = longint'(stim.entry[127:112]);
    end

    instrument_error = (instrument >= 64'(InstrumentCount)) || !stim.instr.valid;
    if (instrument >= 64'(InstrumentCount)) corner_hits[CornerInstrumentRange]++;
    crossed = 0;
    locked = 0;
    qty_error = 0;
    collar_error = 0;
    tick_error = 0;
    notional_error = 0;
    tick = stim.tick[stim.instr.tick_class];

    // Market-data word, fresh when valid, the counter below saturation and the age at most the
    // maximum. Only an instrument with the collar-source bit measures its collar from it.
    age = longint'(stim.now) - longint'(stim.md.stamp);
    fresh = stim.md.valid && !stim.saturated && stim.md.stamp <= stim.now
        && age <= longint'(stim.max_age);
    reference_price = stim.instr.md_collar ? longint'(signed'(stim.md.price)) :
        longint'(signed'(stim.instr.ref_px));
    reference_error = 0;

    for (int side = 0; side < 2; side++) begin
      longint distance;
      longint size;
      int shift;
      present[side] = qty[side] != 0;
      notional[side] = 128'(magnitude(price[side])) * 128'(qty[side]) * 128'(stim.instr.multiplier);
      if (!present[side]) continue;
      if (price[side] == -longint'(2.0 ** 31)) corner_hits[CornerPriceMinimum]++;
      if (price[side] == longint'(32'h7fff_ffff)) corner_hits[CornerPriceMaximum]++;
      // 2^31 x 65535 x 65535, the largest notional there is
      if (notional[side] == 128'(64'h7fff_0000_8000_0000)) corner_hits[CornerNotionalLargest]++;

      if (qty[side] > longint'(stim.instr.max_qty)) qty_error = 1;
      if (qty[side] == longint'(stim.instr.max_qty)) corner_hits[CornerQtyAtMax]++;
      if (qty[side] == longint'(stim.instr.max_qty) + 1) corner_hits[CornerQtyAboveMax]++;

      distance = magnitude(price[side] - reference_price);
      if (distance > longint'(stim.instr.band)) collar_error = 1;
      if (distance == longint'(stim.instr.band)) corner_hits[CornerCollarEdgePass]++;
      if (distance == longint'(stim.instr.band) + 1) corner_hits[CornerCollarEdgeFail]++;
      if (stim.instr.md_collar) begin
        if (!fresh) reference_error = 1;
        if (fresh && distance == longint'(stim.instr.band)) corner_hits[CornerMdCollarEdgePass]++;
        if (fresh && distance == longint'(stim.instr.band) + 1) begin
          corner_hits[CornerMdCollarEdgeFail]++;
        end
        if (!fresh && distance <= longint'(stim.instr.band)) corner_hits[CornerMdStaleInBand]++;
        if (!fresh && distance > longint'(stim.instr.band)) corner_hits[CornerMdStaleOutOfBand]++;
      end else begin
        host_distance = magnitude(price[side] - longint'(signed'(stim.md.price)));
        if (!fresh) corner_hits[CornerHostStaleWord]++;
        if (!fresh && distance == longint'(stim.instr.band)) begin
          corner_hits[CornerHostCollarEdgeStaleWord]++;
        end
        if (distance <= longint'(stim.instr.band) && host_distance > longint'(stim.instr.band)) begin
          corner_hits[CornerHostFarFromWord]++;
        end
      end

      size  = magnitude(price[side]);
      shift = (size >= longint'(tick.threshold)) ? int'(tick.high_shift) : int'(tick.low_shift);
      if (size % (longint'(1) << shift) != 0) tick_error = 1;
      if (tick.high_shift != tick.low_shift) begin
        if (size == longint'(tick.threshold)) corner_hits[CornerTickAtThreshold]++;
        if (size + 1 == longint'(tick.threshold)) corner_hits[CornerTickBelowThreshold]++;
      end

      if (notional[side] > 128'(stim.instr.max_notional)) notional_error = 1;
      if (notional[side] == 128'(stim.instr.max_notional)) corner_hits[CornerNotionalAtMax]++;
      if (notional[side] == 128'(stim.instr.max_notional) + 1) begin
        corner_hits[CornerNotionalAboveMax]++;
      end
    end

    if (stim.instr.md_collar && stim.instr.valid && instrument < 64'(InstrumentCount)) begin
      bit any_present;
      any_present = present[0] || present[1];
      if (fresh) corner_hits[CornerMdFresh]++;
      if (any_present && stim.md.valid && !stim.saturated && stim.md.stamp <= stim.now) begin
        if (age == longint'(stim.max_age)) corner_hits[CornerMdAgeAtMax]++;
        if (age == longint'(stim.max_age) + 1) corner_hits[CornerMdAgeOverMax]++;
        if (fresh && age == longint'(MdAgeLimit) - 1) corner_hits[CornerMdAgeLargest]++;
      end
      if (any_present && stim.md.valid && stim.saturated && stim.md.stamp <= stim.now
          && age <= longint'(stim.max_age)) begin
        corner_hits[CornerMdSaturated]++;
      end
      if (any_present && !stim.md.valid) corner_hits[CornerMdInvalid]++;
      if (!fresh && qty_error) corner_hits[CornerMdStaleQuantity]++;
      if (!fresh && !any_present && !stim.is_order) corner_hits[CornerMdStalePull]++;
      if (!fresh && !any_present && stim.is_order) corner_hits[CornerMdStaleOrderNoSide]++;
    end

    if (present[0] && present[1]) begin
      crossed = price[0] > price[1];
      locked  = (price[0] == price[1]) && stim.reject_locked;
      if (price[0] > price[1]) corner_hits[CornerCrossed]++;
      if (price[0] == price[1] && stim.reject_locked) corner_hits[CornerLockedRejected]++;
      if (price[0] == price[1] && !stim.reject_locked) corner_hits[CornerLockedAllowed]++;
    end

    result.valid = 1'b1;
    if (instrument_error) result.reason = RsnInstrument;
    else if (stim.instr.restricted) result.reason = RsnRestricted;
    else if (side_error) result.reason = RsnSide;
    else if (crossed) result.reason = RsnCrossed;
    else if (locked) result.reason = RsnLocked;
    else if (qty_error) result.reason = RsnQuantity;
    else if (reference_error) result.reason = RsnReference;
    else if (collar_error) result.reason = RsnCollar;
    else if (tick_error) result.reason = RsnTick;
    else if (notional_error) result.reason = RsnNotional;
    else result.reason = RsnNone;
    result.bid_present  = present[0];
    result.ask_present  = present[1];
    result.bid_notional = notional[0][63:0];
    result.ask_notional = notional[1][63:0];
    return result;
  endfunction

  // Stimulus
  function automatic logic [31:0] random_word(input int unsigned style);
    case (style % 6)
      0: return $urandom_range(0, 15);
      1: return $urandom_range(0, 4000);
      2: return 32'h7fff_ffff - $urandom_range(0, 3);
      3: return 32'h8000_0000 + $urandom_range(0, 3);
      4: return 32'hffff_ffff - $urandom_range(0, 3);
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [31:0] clamp_price(input longint value);
    if (value > longint'(32'h7fff_ffff)) return 32'h7fff_ffff;
    if (value < -longint'(2.0 ** 31)) return 32'h8000_0000;
    return value[31:0];
  endfunction

  function automatic logic [31:0] pick_price(input instr_rec_t instr, input md_word_t md,
                                             input tick_class_t tick);
    longint reference_price;
    longint band;
    longint price;
    int unsigned choice;
    // Aim at the reference the instrument uses, now and then at the other one
    if (instr.md_collar != ($urandom_range(0, 7) == 0)) begin
      reference_price = longint'(signed'(md.price));
    end else begin
      reference_price = longint'(signed'(instr.ref_px));
    end
    band = longint'(instr.band);
    choice = $urandom_range(0, 12);
    case (choice)
      0:  price = reference_price + band;
      1:  price = reference_price - band;
      2:  price = reference_price + band + 1;
      3:  price = reference_price - band - 1;
      4:  price = longint'(tick.threshold);
      5:  price = longint'(tick.threshold) - 1;
      6:  price = -longint'(tick.threshold);
      7:  price = -longint'(2.0 ** 31);
      8:  price = longint'(signed'($urandom));
      12: price = longint'(32'h7fff_ffff);
      default: begin
        price = reference_price + longint'($urandom_range(0, 64)) - 32;
        if ($urandom_range(0, 1) == 1) begin
          price = (price >>> tick.low_shift) <<< tick.low_shift;
        end
      end
    endcase
    return clamp_price(price);
  endfunction

  function automatic logic [15:0] pick_qty(input instr_rec_t instr);
    case ($urandom_range(
        0, 7
    ))
      0: return 16'd0;
      1: return instr.max_qty;
      2: return instr.max_qty + 16'd1;
      3: return 16'hffff;
      4: return 16'd1;
      default: return 16'($urandom_range(1, 300));
    endcase
  endfunction

  function automatic tick_class_t [TickClassCount-1:0] pick_ticks();
    tick_class_t [TickClassCount-1:0] ticks;
    for (int index = 0; index < TickClassCount; index++) begin
      ticks[index].threshold = ($urandom_range(0, 3) == 0) ? random_word($urandom) :
          32'($urandom_range(0, 2000));
      ticks[index].low_shift = ($urandom_range(0, 7) == 0) ? 5'($urandom) :
          5'($urandom_range(0, 2));
      ticks[index].high_shift = ($urandom_range(0, 7) == 0) ? 5'($urandom) :
          5'($urandom_range(0, 3));
    end
    return ticks;
  endfunction

  // Age of a word around the maximum, on a counter that saturates at the given limit. The word
  // itself may be invalid, and then its stamp need not be behind the counter.
  function automatic void pick_md(inout stim_t stim, input logic [MdAgeWidth-1:0] limit);
    longint unsigned age;
    longint unsigned now;
    longint unsigned top;

    top = longint'(limit);
    case ($urandom_range(0, 7))
      0: stim.max_age = '0;
      1: stim.max_age = MdAgeLimit;
      2: stim.max_age = MdAgeLimit - 1;
      3: stim.max_age = MdAgeWidth'($urandom);
      default: stim.max_age = MdAgeWidth'($urandom_range(0, 20));
    endcase

    case ($urandom_range(0, 9))
      0, 1: age = longint'(stim.max_age);
      2, 3: age = longint'(stim.max_age) + 1;
      4: age = (stim.max_age == '0) ? 0 : longint'(stim.max_age) - 1;
      5: age = 0;
      6: age = top - 1;
      7: age = top;
      default: age = longint'($urandom_range(0, 40));
    endcase
    if (age > top) age = longint'($urandom_range(0, 40)) % (top + 1);

    case ($urandom_range(0, 7))
      0, 1: now = age;
      2: now = top;
      3: now = top - 1;
      default: now = age + (longint'($urandom) % (top - age + 1));
    endcase
    if (now < age) now = age;

    stim.now = MdAgeWidth'(now);
    stim.saturated = now == top;
    stim.md.valid = $urandom_range(0, 9) != 0;
    stim.md.stamp = stim.md.valid ? MdAgeWidth'(now - age) : MdAgeWidth'($urandom);
    if ($urandom_range(0, 3) == 0) stim.md.price = random_word($urandom);
    else stim.md.price = signed'(stim.instr.ref_px) + 32'($urandom_range(0, 200)) - 32'd100;
  endfunction

  function automatic stim_t pick_stim(input logic reject_locked,
                                      input tick_class_t [TickClassCount-1:0] ticks,
                                      input logic [MdAgeWidth-1:0] md_limit);
    stim_t stim;
    logic [31:0] instrument;
    logic [31:0] bid_price;
    logic [31:0] ask_price;
    logic [15:0] bid_qty;
    logic [15:0] ask_qty;
    logic [127:0] side_notional;

    stim = '0;
    stim.valid = 1'b1;
    stim.reject_locked = reject_locked;
    stim.tick = ticks;

    stim.instr.valid = $urandom_range(0, 19) != 0;
    stim.instr.restricted = $urandom_range(0, 19) == 0;
    stim.instr.tick_class = 2'($urandom);
    stim.instr.ref_px = ($urandom_range(0, 3) == 0) ? random_word($urandom) :
        32'($urandom_range(0, 5000)) - 32'd1000;
    stim.instr.band = ($urandom_range(0, 7) == 0) ? random_word($urandom) :
        32'($urandom_range(0, 400));
    stim.instr.max_qty = ($urandom_range(0, 7) == 0) ? 16'hffff : 16'($urandom_range(0, 500));
    stim.instr.multiplier = ($urandom_range(0, 7) == 0) ? 16'hffff : 16'($urandom_range(0, 100));
    stim.instr.max_notional = {$urandom, $urandom};
    stim.instr.md_collar = $urandom_range(0, 2) == 0;
    pick_md(stim, md_limit);

    case ($urandom_range(
        0, 9
    ))
      0: instrument = InstrumentCount + $urandom_range(0, 3);
      1: instrument = $urandom;
      2: instrument = InstrumentCount - 1;
      default: instrument = $urandom_range(0, InstrumentCount - 1);
    endcase

    bid_price = pick_price(stim.instr, stim.md, ticks[stim.instr.tick_class]);
    ask_price = pick_price(stim.instr, stim.md, ticks[stim.instr.tick_class]);
    case ($urandom_range(
        0, 5
    ))
      0: ask_price = bid_price;
      1: ask_price = bid_price - 1;
      default: ;
    endcase
    bid_qty = pick_qty(stim.instr);
    ask_qty = pick_qty(stim.instr);
    // A pull, both quantities 0
    if ($urandom_range(0, 29) == 0) begin
      bid_qty = '0;
      ask_qty = '0;
    end

    // Aim the notional limit at the product of one side
    side_notional = 128'(magnitude(longint'(signed'(bid_price)))) * 128'(bid_qty) *
        128'(stim.instr.multiplier);
    case ($urandom_range(
        0, 5
    ))
      0: stim.instr.max_notional = side_notional[63:0];
      1: stim.instr.max_notional = side_notional[63:0] - 1;
      2: stim.instr.max_notional = 64'hffff_ffff_ffff_ffff;
      3: stim.instr.max_notional = 64'($urandom_range(0, 100000));
      default: ;
    endcase

    stim.is_order = $urandom_range(0, 3) == 0;
    if (stim.is_order) begin
      stim.new_order     = $urandom_range(0, 3) != 0;
      stim.entry[31:0]   = instrument;
      stim.entry[63:32]  = bid_price;
      stim.entry[79:64]  = bid_qty;
      case ($urandom_range(0, 5))
        0, 1: stim.entry[87:80] = 8'd0;
        2, 3: stim.entry[87:80] = 8'd1;
        4: stim.entry[87:80] = 8'($urandom_range(2, 255));
        default: stim.entry[87:80] = 8'h80 | 8'($urandom_range(0, 1));
      endcase
      stim.entry[95:88]  = 8'($urandom);
      stim.entry[127:96] = $urandom;
    end else begin
      stim.entry[31:0] = instrument;
      stim.entry[63:32] = bid_price;
      stim.entry[95:64] = ask_price;
      stim.entry[111:96] = bid_qty;
      stim.entry[127:112] = ask_qty;
    end
    return stim;
  endfunction

  stim_t stim_queue[$];

  // Pipeline of the testbench, aligned with the unit
  int unsigned checked;
  int unsigned errors;

  always @(posedge clk_i) begin
    if (expect_s4.valid) begin
      checked++;
      if (result_s4.reason !== expect_s4.reason ||
          result_s4.bid_present !== expect_s4.bid_present ||
          result_s4.ask_present !== expect_s4.ask_present ||
          result_s4.bid_notional !== expect_s4.bid_notional ||
          result_s4.ask_notional !== expect_s4.ask_notional) begin
        errors++;
        if (errors <= 20) begin
          $error(
              "lane mismatch: reason %h expected %h, bid %b/%h expected %b/%h, ask %b/%h expected %b/%h",
              result_s4.reason, expect_s4.reason, result_s4.bid_present, result_s4.bid_notional,
              expect_s4.bid_present, expect_s4.bid_notional, result_s4.ask_present,
              result_s4.ask_notional, expect_s4.ask_present, expect_s4.ask_notional);
        end
      end
    end
    expect_s4 <= expect_s3;
    if (stim_s2.valid) begin
      expect_t expected;
      expected = reference(stim_s2);
      reason_hits[expected.reason]++;
      expect_s3 <= expected;
    end else begin
      expect_s3 <= '0;
    end
    stim_s2 <= stim_s1;
    if (rst_ni && stim_queue.size() != 0) begin
      stim_s1 <= stim_queue.pop_front();
    end else begin
      stim_s1.valid <= 1'b0;
    end
  end

  initial begin
    logic reject_locked;
    tick_class_t [TickClassCount-1:0] ticks;
    logic [MdAgeWidth-1:0] md_limit;
    stim_t idle;


    reject_locked = 1'b0;
    ticks = pick_ticks();
    md_limit = MdAgeLimit;
    for (int unsigned index = 0; index < EntryCount; index++) begin
      // Settings change only once the entries before have left the unit
      if (index % PhaseLength == 0) begin
        idle = '0;
        idle.reject_locked = reject_locked;
        idle.tick = ticks;
        for (int unsigned gap = 0; gap < DrainCycles; gap++) stim_queue.push_back(idle);
        reject_locked = $urandom_range(0, 1) == 1;
        ticks = pick_ticks();
        // The full counter, or the short one of the saturation test build
        md_limit = ($urandom_range(0, 1) == 1) ? MdAgeLimit : MdAgeWidth'(63);
      end
      if ($urandom_range(0, 4) == 0) begin
        idle = '0;
        idle.reject_locked = reject_locked;
        idle.tick = ticks;
        stim_queue.push_back(idle);
      end
      stim_queue.push_back(pick_stim(reject_locked, ticks, md_limit));
    end

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    wait (stim_queue.size() == 0);
    repeat (8) @(posedge clk_i);

    for (int corner = 0; corner < CornerCount; corner++) begin
      if (corner_hits[corner] == 0) begin
        $error("corner %s never hit", corner_e'(corner));
      end
    end
    for (int code = int'(RsnInstrument); code <= int'(RsnNotional); code++) begin
      if (reason_hits[code] == 0) $error("reason %h never expected", code);
      else $display("reason %h expected %0d times", code, reason_hits[code]);
    end
    if (reason_hits[RsnSide] == 0) $error("reason %h never expected", RsnSide);
    if (reason_hits[RsnReference] == 0) $error("reason %h never expected", RsnReference);
    else $display("reason %h expected %0d times", RsnReference, reason_hits[RsnReference]);
    if (reason_hits[RsnNone] == 0) $error("no entry passed");
    if (checked != EntryCount) $error("checked %0d entries, expected %0d", checked, EntryCount);
    if (errors != 0) $error("%0d mismatches", errors);
    else begin
      $display("lane %s: %0d entries checked", BuildName, checked);
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #1_000_000;
    $fatal(1, "time-out");
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

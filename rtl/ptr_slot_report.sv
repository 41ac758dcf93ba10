// Read-modify-write of execution reports on the quote-slot table
//
// A report whose last beat was accepted at edge r arrives in the cycle that
// ends at edge r + 5, and a signal named with _rN belongs to it in the cycle
// that ends at edge r + N. It reads the report copy at r + 9, lays every later
// slot write over the row, and writes the slot at r + 12 behind the lane writes
// of that cycle, so the beats accepted from r + 9 on see it. The removed
// notional is multiplied out in two stages from the quote as the copy returns
// it, so a restore of its quote from r + 10 on leaves the report only the
// position, and so does a quote entry of the beats at r + 4 to r + 8 on the
// slot, or a live quote whose mass quote may still be taken back, for a quote
// report. Single-order reports free their slot under such an entry.
// The credit leaves a register at r + 13, the sum cycle of the beat at r + 9.
// A fill that would take the position past a signed 32-bit bound leaves it at
// the bound, and the saturation is counted from a register at r + 13 too.
module ptr_slot_report
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter  int unsigned ReplayDepth   = 16,
    localparam int unsigned InflightBeats = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_report_t xrp_report_report_i,

    output logic                            report_store_read_r9_o,
    output logic         [SlotSetWidth-1:0] report_store_set_r9_o,
    input  slot_record_t [SlotWayCount-1:0] store_report_row_r10_i,

    input slot_write_t        [    LaneCount-1:0]                slot_report_lane_write_i,
    input slot_lane_holding_t [    LaneCount-1:0]                slot_report_lane_holding_i,
    input slot_open_parts_t   [    LaneCount-1:0]                slot_report_change_s5_i,
    input slot_write_t        [  2*LaneCount-1:0]                slot_report_restore_write_i,
    input logic               [InflightBeats-1:0][LaneCount-1:0] slot_report_touch_i,
    input slot_id_t           [InflightBeats-1:0][LaneCount-1:0] slot_report_touch_id_i,
    input slot_message_t      [    ReplayDepth:0]                slot_report_undecided_i,

    output slot_write_t  report_slot_pending_o,
    output slot_write_t  report_slot_write_o,
    output loop_credit_t report_loop_credit_o,
    output logic         report_stat_unknown_o,
    output logic         report_csr_saturated_o
);

  localparam int unsigned ReadDelay = 4;

  typedef struct packed {
    slot_report_t report;
    logic [SlotSetWidth-1:0] set;
  } report_entry_t;

  // Only the key is taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_key_t report_key(input slot_report_t report);
    return '{account: report.account, instrument: report.instrument};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane writes and restores of the current cycle, in store order
  function automatic slot_record_t [SlotWayCount-1:0] lay_row(
      input slot_record_t [SlotWayCount-1:0] row, input logic [SlotSetWidth-1:0] set,
      input slot_write_t [LaneCount-1:0] lanes, input slot_write_t [2*LaneCount-1:0] restores);
    slot_record_t [SlotWayCount-1:0] result;
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      slot_id_t id;
      id = '{set: set, way: SlotWayWidth'(way)};
      result[way] = row[way];
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        result[way] = slot_write_over(result[way], id, lanes[lane]);
      end
      for (int unsigned restore = 0; restore < 2 * LaneCount; restore++) begin
        result[way] = slot_write_over(result[way], id, restores[restore]);
      end
    end
    return result;
  endfunction

  function automatic logic quote_written(input slot_id_t id,
                                         input slot_write_t [LaneCount-1:0] writes);
    logic hit;
    hit = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (writes[lane].valid && writes[lane].parts.quote && writes[lane].set == id.set
          && writes[lane].way == id.way) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic quote_restored(input slot_id_t id,
                                          input slot_write_t [2*LaneCount-1:0] writes);
    logic hit;
    hit = 1'b0;
    for (int unsigned restore = 0; restore < 2 * LaneCount; restore++) begin
      if (writes[restore].valid && writes[restore].parts.quote && writes[restore].set == id.set
          && writes[restore].way == id.way) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  typedef struct packed {
    slot_holding_t holding;
    logic saturated;
  } holding_outcome_t;

  // Order reports take their quantity and notional out of the open ones, on
  // top of a lane's order change. Only the type, side and amounts are needed.
  // The change comes in its two parts, so the replace and the report come
  // off on one carry chain.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_open_change_t report_step(input slot_open_parts_t change,
                                                    input slot_report_t item);
    slot_open_change_t taken;
    slot_open_change_t step;
    taken = '0;
    if (item.order && item.rpt_type != RptAck) begin
      taken.open_notional = item.notional;
      if (item.sell) begin
        taken.open_sell = OpenWidth'(item.quantity);
      end else begin
        taken.open_buy = OpenWidth'(item.quantity);
      end
    end
    step.open_buy = OpenWidth'(difference3(
        NotionalWidth'(change.added.open_buy),
        NotionalWidth'(change.taken.open_buy),
        NotionalWidth'(taken.open_buy)
    ));
    step.open_sell = OpenWidth'(difference3(
        NotionalWidth'(change.added.open_sell),
        NotionalWidth'(change.taken.open_sell),
        NotionalWidth'(taken.open_sell)
    ));
    step.open_notional =
        difference3(change.added.open_notional, change.taken.open_notional, taken.open_notional);
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fills move the position, saturating at the bounds, and the open part
  // takes the step. Valid, key and version are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic holding_outcome_t report_holding(
      input slot_holding_t holding, input slot_open_change_t step, input slot_report_t item);
    holding_outcome_t result;
    logic signed [PositionWidth:0] position_sum;
    result.holding = holding;
    result.saturated = 1'b0;
    position_sum = item.sell ?
        (PositionWidth + 1)'(holding.position) - (PositionWidth + 1)'(item.quantity) :
        (PositionWidth + 1)'(holding.position) + (PositionWidth + 1)'(item.quantity);
    if (item.rpt_type == RptFill) begin
      result.holding.position = PositionWidth'(position_sum);
      if (position_sum[PositionWidth] != position_sum[PositionWidth-1]) begin
        result.saturated = 1'b1;
        result.holding.position = item.sell ? {1'b1, {(PositionWidth - 1) {1'b0}}} :
            {1'b0, {(PositionWidth - 1) {1'b1}}};
      end
    end
    result.holding.open_buy = holding.open_buy + step.open_buy;
    result.holding.open_sell = holding.open_sell + step.open_sell;
    result.holding.open_notional = holding.open_notional + step.open_notional;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Arrival and the wait for the read slot
  report_entry_t entry_r5;
  report_entry_t entry_r9;

  assign entry_r5 = '{
          report: xrp_report_report_i,
          set: slot_set(report_key(xrp_report_report_i))
      };

  ptr_pipe #(
      .Width ($bits(report_entry_t)),
      .Stages(ReadDelay)
  ) u_wait (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .data_i(entry_r5),
      .data_o(entry_r9)
  );

  assign report_store_read_r9_o = entry_r9.report.valid;
  assign report_store_set_r9_o  = entry_r9.set;

  // Row of the report copy, r + 10
  logic                             valid_r10;
  report_entry_t                    entry_r10;
  slot_record_t  [SlotWayCount-1:0] row_r10;
  logic                             found_r10;
  logic          [SlotWayWidth-1:0] way_r10;
  // The multiply takes the price, multiplier and live quantity of one side
  /* verilator lint_off UNUSEDSIGNAL */
  slot_quote_t                      quote_r10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [SlotWayCount-1:0] restore_quote_r10;
  logic                             rewrite_r10;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r10 <= 1'b0;
    end else begin
      valid_r10 <= entry_r9.report.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_r9.report.valid) begin
      entry_r10 <= entry_r9;
    end
  end

  // The multipliers take the quote as the copy returns it, so no write of this
  // cycle is on their path. A quote written in this cycle leaves the report
  // only the position.
  always_comb begin
    row_r10 = lay_row(store_report_row_r10_i, entry_r10.set, slot_report_lane_write_i,
                      slot_report_restore_write_i);
    found_r10 = 1'b0;
    way_r10 = '0;
    for (int unsigned way = SlotWayCount; way > 0; way--) begin
      if (store_report_row_r10_i[way-1].valid
          && store_report_row_r10_i[way-1].account == entry_r10.report.account
          && store_report_row_r10_i[way-1].instrument == entry_r10.report.instrument) begin
        found_r10 = 1'b1;
        way_r10   = SlotWayWidth'(way - 1);
      end
    end
    quote_r10 = store_report_row_r10_i[way_r10].quote;
    rewrite_r10 = quote_written('{set: entry_r10.set, way: way_r10}, slot_report_lane_write_i) ||
        quote_restored('{set: entry_r10.set, way: way_r10}, slot_report_restore_write_i);
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      restore_quote_r10[way] = quote_restored('{set: entry_r10.set, way: SlotWayWidth'(way)},
                                              slot_report_restore_write_i);
    end
  end

  // Side notional and fill notional, |price| x multiplier x quantity. The
  // price and multiplier go in at r + 10 and the quantities a cycle later.
  logic          [NotionalWidth-1:0] fill_sum_r12;
  logic          [NotionalWidth-1:0] fill_carry_r12;
  logic          [NotionalWidth-1:0] side_sum_r12;
  logic          [NotionalWidth-1:0] side_carry_r12;
  logic signed   [   PriceWidth-1:0] price_r10;
  logic                              valid_r11;
  report_entry_t                     entry_r11;
  slot_record_t  [ SlotWayCount-1:0] row_r11;
  logic                              found_r11;
  logic          [ SlotWayWidth-1:0] way_r11;
  logic                              version_r11;
  logic          [     QtyWidth-1:0] live_r11;
  logic          [ SlotWayCount-1:0] restore_quote_r11;
  logic                              rewrite_early_r11;
  slot_write_t                       own_write_q;
  slot_write_t                       own_r11;
  slot_record_t  [ SlotWayCount-1:0] row_own_r11;

  assign price_r10 = entry_r10.report.sell ? quote_r10.ask_px : quote_r10.bid_px;

  ptr_mul #(
      .AWidth (PriceWidth),
      .BWidth (MultiplierWidth),
      .CWidth (QtyWidth),
      .ASigned(1'b1)
  ) u_fill_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     ({valid_r11, valid_r10}),
      .a_i      (price_r10),
      .b_i      (quote_r10.multiplier),
      .c_i      (entry_r11.report.quantity),
      .p_sum_o  (fill_sum_r12),
      .p_carry_o(fill_carry_r12)
  );

  ptr_mul #(
      .AWidth (PriceWidth),
      .BWidth (MultiplierWidth),
      .CWidth (QtyWidth),
      .ASigned(1'b1)
  ) u_side_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     ({valid_r11, valid_r10}),
      .a_i      (price_r10),
      .b_i      (quote_r10.multiplier),
      .c_i      (live_r11),
      .p_sum_o  (side_sum_r12),
      .p_carry_o(side_carry_r12)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r11 <= 1'b0;
    end else begin
      valid_r11 <= valid_r10;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_r10) begin
      entry_r11 <= entry_r10;
      row_r11   <= row_r10;
      found_r11 <= found_r10;
      way_r11   <= way_r10;
    end
  end

  // The version as the copy returns it, and what rewrote the quote since
  always_ff @(posedge clk_i) begin
    if (valid_r10) begin
      version_r11 <= quote_r10.version == entry_r10.report.version;
      restore_quote_r11 <= restore_quote_r10;
      rewrite_early_r11 <= rewrite_r10;
    end
  end

  // Open steps, alone and on each lane's order change. The lanes give the
  // change of the beat that writes at r + 11 in this cycle.
  slot_open_change_t                 step_r11;
  slot_open_change_t [LaneCount-1:0] step_lane_r11;

  always_ff @(posedge clk_i) begin
    if (valid_r10) begin
      step_r11 <= report_step('0, entry_r10.report);
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        step_lane_r11[lane] <= report_step(slot_report_change_s5_i[lane], entry_r10.report);
      end
    end
  end

  // The write of the report two cycles older came in the cycle the row did,
  // between that cycle's lane writes and restores. It is laid over here, a
  // cycle late, to keep it off the path into the multipliers, and a restore
  // of the same cycle keeps the quote part.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_write_q <= '0;
    end else begin
      own_write_q <= report_slot_write_o;
    end
  end

  always_comb begin
    own_r11 = own_write_q;
    if (own_write_q.set == entry_r11.set && restore_quote_r11[own_write_q.way]) begin
      own_r11.parts.quote = 1'b0;
    end
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      row_own_r11[way] =
          slot_write_over(row_r11[way], '{set: entry_r11.set, way: SlotWayWidth'(way)}, own_r11);
    end
    live_r11 = entry_r11.report.sell ? row_own_r11[way_r11].quote.live_ask :
        row_own_r11[way_r11].quote.live_bid;
  end

  // Later writes, r + 11. The report is applied to the holding part of every
  // way and of every lane write before the overlay, which then only selects.
  // A lane write's holding part comes late, after the write stage's own
  // overlay, so we take it in pieces: the step with the lane's order change
  // goes on the laid-over part in one sum, and on nothing for a slot the lane
  // takes over, and the write stage's key check picks one with the overlay.
  slot_record_t     [SlotWayCount-1:0] row_lay_r11;
  logic                                rewrite_r11;
  logic                                found_lay_r11;
  logic             [SlotWayWidth-1:0] way_lay_r11;
  holding_outcome_t [SlotWayCount-1:0] outcome_way_r11;
  holding_outcome_t [   LaneCount-1:0] outcome_kept_r11;
  holding_outcome_t [   LaneCount-1:0] outcome_new_r11;
  logic             [SlotWayCount-1:0] pick_way_r11;
  logic             [   LaneCount-1:0] pick_lane_r11;
  logic             [   LaneCount-1:0] pick_kept_r11;
  logic             [   LaneCount-1:0] pick_new_r11;
  holding_outcome_t                    outcome_r11;
  slot_holding_t                       holding_next_r11;
  logic                                saturated_r11;

  assign row_lay_r11 = lay_row(
      row_own_r11, entry_r11.set, slot_report_lane_write_i, slot_report_restore_write_i
  );
  assign rewrite_r11 = rewrite_early_r11 || quote_written(
      '{set: entry_r11.set, way: way_r11}, slot_report_lane_write_i
  ) || quote_restored(
      '{set: entry_r11.set, way: way_r11}, slot_report_restore_write_i
  );

  always_comb begin
    // Only the key is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    slot_report_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    item = entry_r11.report;
    found_lay_r11 = 1'b0;
    way_lay_r11 = '0;
    for (int unsigned way = SlotWayCount; way > 0; way--) begin
      if (row_lay_r11[way-1].valid && row_lay_r11[way-1].account == item.account
          && row_lay_r11[way-1].instrument == item.instrument) begin
        found_lay_r11 = 1'b1;
        way_lay_r11   = SlotWayWidth'(way - 1);
      end
    end
  end

  // Outcomes on every way and lane write
  always_comb begin
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      outcome_way_r11[way] = report_holding(row_own_r11[way].holding, step_r11, entry_r11.report);
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_open_change_t step;
      step = slot_report_lane_holding_i[lane].order ? step_lane_r11[lane] : step_r11;
      outcome_kept_r11[lane] =
          report_holding(slot_report_lane_holding_i[lane].laid, step, entry_r11.report);
      outcome_new_r11[lane] = report_holding('0, step, entry_r11.report);
    end
  end

  // Holding overlay in store order, as one-hot picks. Restores write the
  // quote part alone, so only a lane write can replace the holding part.
  always_comb begin
    pick_way_r11  = '0;
    pick_lane_r11 = '0;
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      logic [LaneCount-1:0] last_lane;
      last_lane = '0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (slot_report_lane_write_i[lane].valid && slot_report_lane_write_i[lane].parts.holding
            && slot_report_lane_write_i[lane].set == entry_r11.set
            && slot_report_lane_write_i[lane].way == SlotWayWidth'(way)) begin
          last_lane = '0;
          last_lane[lane] = 1'b1;
        end
      end
      if (way_lay_r11 == SlotWayWidth'(way)) begin
        pick_way_r11[way] = last_lane == '0;
        pick_lane_r11 = last_lane;
      end
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      pick_kept_r11[lane] = pick_lane_r11[lane] && slot_report_lane_holding_i[lane].kept;
      pick_new_r11[lane]  = pick_lane_r11[lane] && !slot_report_lane_holding_i[lane].kept;
    end
  end

  // The outcomes are merged under a mask rather than a multiplexer, so that
  // synthesis keeps one adder per outcome instead of sharing one behind the
  // select, which would put the overlay back in front of the arithmetic.
  always_comb begin
    outcome_r11 = '0;
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      outcome_r11 |= outcome_way_r11[way] & {$bits(holding_outcome_t) {pick_way_r11[way]}};
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      outcome_r11 |= outcome_kept_r11[lane] & {$bits(holding_outcome_t) {pick_kept_r11[lane]}};
      outcome_r11 |= outcome_new_r11[lane] & {$bits(holding_outcome_t) {pick_new_r11[lane]}};
    end
  end

  assign holding_next_r11 = outcome_r11.holding;
  assign saturated_r11 = outcome_r11.saturated;

  // The holding part as it will stand after the report, for the lane write
  // stage of the next cycle. A lane that writes the holding part of the slot
  // then carries the report's change in its own write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_slot_pending_o <= '0;
    end else begin
      report_slot_pending_o.valid <= valid_r11 && found_lay_r11;
      report_slot_pending_o.parts <= '{quote: 1'b0, holding: 1'b1};
      report_slot_pending_o.set <= entry_r11.set;
      report_slot_pending_o.way <= way_lay_r11;
      report_slot_pending_o.record.holding <= holding_next_r11;
    end
  end

  logic                             valid_r12;
  report_entry_t                    entry_r12;
  logic                             found_r12;
  logic          [SlotWayWidth-1:0] way_r12;
  slot_record_t                     record_r12;
  slot_holding_t                    holding_next_r12;
  logic                             found_r12_early;
  logic          [SlotWayWidth-1:0] way_r12_early;
  logic                             version_r12;
  logic                             rewrite_r12_early;
  logic                             saturated_r12;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r12 <= 1'b0;
    end else begin
      valid_r12 <= valid_r11;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_r11) begin
      entry_r12         <= entry_r11;
      found_r12         <= found_lay_r11;
      way_r12           <= way_lay_r11;
      record_r12        <= row_lay_r11[way_lay_r11];
      holding_next_r12  <= holding_next_r11;
      found_r12_early   <= found_r11;
      way_r12_early     <= way_r11;
      version_r12       <= version_r11;
      rewrite_r12_early <= rewrite_r11;
      saturated_r12     <= saturated_r11;
    end
  end

  // Apply, r + 12. The writes of this cycle are compared by slot and part
  // only, so no data of this cycle's lane writes reaches the report write.
  slot_id_t                         id_r12;
  logic                             lane_holding_r12;
  logic                             inflight_r12;
  logic                             undecided_r12;
  logic                             quote_held_r12;
  logic                             settled_r12;
  logic                             live_r12;
  slot_record_t                     next_r12;
  // The fill needs the live quantities and notional of the quote
  /* verilator lint_off UNUSEDSIGNAL */
  slot_quote_t                      quote_r12;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     QtyWidth-1:0] live_side_r12;
  logic                             fill_short_r12;
  logic         [NotionalWidth-1:0] fill_left_r12;
  logic         [NotionalWidth-1:0] side_left_r12;
  logic                             release_r12;
  logic                             credit_valid_r12;
  logic         [NotionalWidth-1:0] credit_r12;
  logic         [NotionalWidth-1:0] fill_notional_r12;
  logic         [NotionalWidth-1:0] side_notional_r12;
  // The version was compared at r + 10
  /* verilator lint_off UNUSEDSIGNAL */
  slot_report_t                     report_r12;
  /* verilator lint_on UNUSEDSIGNAL */

  assign report_r12 = entry_r12.report;
  assign id_r12 = '{set: entry_r12.set, way: way_r12};
  assign fill_notional_r12 = fill_sum_r12 + fill_carry_r12;
  assign side_notional_r12 = side_sum_r12 + side_carry_r12;
  assign quote_r12 = record_r12.quote;
  assign live_side_r12 = report_r12.sell ? quote_r12.live_ask : quote_r12.live_bid;
  assign fill_short_r12 = report_r12.quantity < live_side_r12;
  assign fill_left_r12 = quote_r12.notional - fill_sum_r12 - fill_carry_r12;
  assign side_left_r12 = quote_r12.notional - side_sum_r12 - side_carry_r12;

  always_comb begin
    lane_holding_r12 = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (slot_report_lane_write_i[lane].valid && slot_report_lane_write_i[lane].parts.holding
          && slot_report_lane_write_i[lane].set == id_r12.set
          && slot_report_lane_write_i[lane].way == id_r12.way) begin
        lane_holding_r12 = 1'b1;
      end
    end

    inflight_r12 = 1'b0;
    for (int unsigned beat = 0; beat < InflightBeats; beat++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (slot_report_touch_i[beat][lane] && slot_report_touch_id_i[beat][lane] == id_r12) begin
          inflight_r12 = 1'b1;
        end
      end
    end

    // A live quote of a mass quote that may still be taken back
    undecided_r12 = 1'b0;
    for (int unsigned index = 0; index <= ReplayDepth; index++) begin
      if (slot_report_undecided_i[index].valid
          && slot_report_undecided_i[index].account == record_r12.account
          && slot_report_undecided_i[index].session == record_r12.quote.session
          && slot_report_undecided_i[index].sequence_bits
             == record_r12.quote.version[VersionWidth-1:EntryIndexWidth]) begin
        undecided_r12 = 1'b1;
      end
    end

    // The quote is the one read at r + 10 only when nothing rewrote it since
    settled_r12 = found_r12 && found_r12_early && (way_r12 == way_r12_early)
        && !rewrite_r12_early && !quote_written(id_r12, slot_report_lane_write_i) &&
        !quote_restored(id_r12, slot_report_restore_write_i);

    // In-flight and undecided rules, for quote reports only
    quote_held_r12 = inflight_r12 || undecided_r12;
    live_r12 = settled_r12 && !quote_held_r12 && version_r12;
  end

  always_comb begin
    logic [QtyWidth-1:0] removed;

    next_r12 = record_r12;
    next_r12.holding = holding_next_r12;
    credit_valid_r12 = 1'b0;
    credit_r12 = '0;
    removed = fill_short_r12 ? report_r12.quantity : live_side_r12;

    if (!report_r12.order && live_r12) begin
      case (report_r12.rpt_type)
        RptFill: begin
          credit_valid_r12 = 1'b1;
          credit_r12 = fill_short_r12 ? fill_notional_r12 : side_notional_r12;
          next_r12.quote.notional = fill_short_r12 ? fill_left_r12 : side_left_r12;
          if (report_r12.sell) begin
            next_r12.quote.live_ask = live_side_r12 - removed;
          end else begin
            next_r12.quote.live_bid = live_side_r12 - removed;
          end
        end
        RptCancel, RptReject: begin
          credit_valid_r12 = 1'b1;
          credit_r12 = side_notional_r12;
          next_r12.quote.notional = side_left_r12;
          next_r12.quote.closed = 1'b1;
          if (report_r12.sell) begin
            next_r12.quote.live_ask = '0;
          end else begin
            next_r12.quote.live_bid = '0;
          end
        end
        RptAck: begin
          next_r12.quote.closed = 1'b1;
        end
        default: begin
        end
      endcase
    end else if (report_r12.order && report_r12.rpt_type != RptAck) begin
      // Quantity and notional are what leaves the order
      credit_valid_r12 = 1'b1;
      credit_r12 = report_r12.notional;
    end

    // A slot left with nothing in it is freed, unless a lane writes it now.
    // A single-order report frees it even under a quote entry in flight. The
    // entry comes first, so its write stage puts the slot back if it writes.
    release_r12 = settled_r12 && (report_r12.order || !quote_held_r12) && !lane_holding_r12
        && next_r12.quote.closed
        && next_r12.quote.live_bid == '0 && next_r12.quote.live_ask == '0
        && next_r12.holding.position == '0 && next_r12.holding.open_buy == '0
        && next_r12.holding.open_sell == '0;

    report_slot_write_o = '0;
    report_slot_write_o.set = entry_r12.set;
    report_slot_write_o.way = way_r12;
    report_slot_write_o.record = next_r12;
    if (valid_r12 && found_r12) begin
      if (release_r12) begin
        report_slot_write_o.valid = 1'b1;
        report_slot_write_o.parts = '{quote: 1'b1, holding: 1'b1};
        report_slot_write_o.record.valid = 1'b0;
        report_slot_write_o.record.quote = '0;
        report_slot_write_o.record.holding = '0;
      end else begin
        report_slot_write_o.valid = live_r12 || !lane_holding_r12;
        report_slot_write_o.parts = '{quote: live_r12, holding: !lane_holding_r12};
      end
    end
  end

  // Credit, the unknown count and the saturation count, r + 13
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_loop_credit_o   <= '0;
      report_stat_unknown_o  <= 1'b0;
      report_csr_saturated_o <= 1'b0;
    end else begin
      report_loop_credit_o.valid <= valid_r12 && found_r12 && credit_valid_r12;
      report_stat_unknown_o <= valid_r12 && !found_r12;
      report_csr_saturated_o <= valid_r12 && found_r12 && saturated_r12;
      if (valid_r12) begin
        report_loop_credit_o.account <= report_r12.account;
        report_loop_credit_o.amount  <= loop_value_t'({1'b0, credit_r12});
      end
    end
  end

endmodule

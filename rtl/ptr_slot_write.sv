// Write stage of the quote-slot table
//
// Once the headroom loop has decided a beat, each lane builds the parts of its
// slot record that change, from the settled record with the writes of the two
// cycles before and the report's pending holding part laid over. The writes go
// to every copy of the table and, for quotes, the old quote part to the undo
// log.
module ptr_slot_write
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                           slot_write_valid_s4_i,
    input lane_write_t [LaneCount-1:0]                    slot_write_info_s4_i,
    input logic        [LaneCount-1:0][NotionalWidth-1:0] slot_write_notional_s4_i,
    input logic        [LaneCount-1:0]                    loop_write_decision_s6_i,
    input logic                                           return_write_squash_s6_i,
    input slot_write_t                                    report_write_pending_i,
    input slot_write_t                                    report_write_write_i,

    output slot_write_t        [     LaneCount-1:0]                write_slot_lane_write_o,
    output slot_lane_holding_t [     LaneCount-1:0]                write_slot_lane_holding_o,
    output slot_open_parts_t   [     LaneCount-1:0]                write_slot_change_s5_o,
    output slot_write_t        [SlotWriteCount-1:0]                write_slot_now_o,
    output slot_write_t        [SlotWriteCount-1:0]                write_slot_prev1_o,
    output logic                                                   write_slot_valid_s6_o,
    output logic               [     LaneCount-1:0]                write_slot_order_s6_o,
    output logic               [     LaneCount-1:0]                write_slot_undo_append_s6_o,
    output slot_undo_entry_t   [     LaneCount-1:0]                write_slot_undo_entry_s6_o,
    output logic               [               4:0][LaneCount-1:0] write_slot_touch_o,
    output slot_id_t           [               4:0][LaneCount-1:0] write_slot_touch_id_o
);

  // Stage registers
  logic                                           valid_s5;
  lane_write_t [LaneCount-1:0]                    write_info_s5;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s5;
  logic                                           valid_s6;
  lane_write_t [LaneCount-1:0]                    write_info_s6;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s5 <= slot_write_valid_s4_i;
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_write_valid_s4_i) begin
      write_info_s5 <= slot_write_info_s4_i;
      notional_s5   <= slot_write_notional_s4_i;
    end
    if (valid_s5) begin
      write_info_s6 <= write_info_s5;
      notional_s6   <= notional_s5;
    end
  end

  // Order change of each lane, a cycle ahead, kept in its two parts. The
  // report takes them in that cycle too and subtracts its own step on the
  // same carry chain, so neither side has a sum ahead of the one after the
  // overlay.
  slot_open_parts_t  [LaneCount-1:0] change_s5;
  slot_open_change_t [LaneCount-1:0] change_s6;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      change_s5[lane] = '0;
      change_s5[lane].added = '{
          open_buy: OpenWidth'(write_info_s5[lane].quantity.bid),
          open_sell: OpenWidth'(write_info_s5[lane].quantity.ask),
          open_notional: notional_s5[lane]
      };
      // The account unit drops a replace that names another instrument or side, so a
      // replace that writes here always takes its order out of this slot
      if (write_info_s5[lane].replace.valid) begin
        if (write_info_s5[lane].replace.sell) begin
          change_s5[lane].taken.open_sell = OpenWidth'(write_info_s5[lane].replace.quantity);
        end else begin
          change_s5[lane].taken.open_buy = OpenWidth'(write_info_s5[lane].replace.quantity);
        end
        change_s5[lane].taken.open_notional = write_info_s5[lane].replace.notional;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        change_s6[lane] <= open_change(change_s5[lane]);
      end
    end
  end

  assign write_slot_change_s5_o = change_s5;

  // Write stage, cycle 6. The settled record gets the writes of the two
  // beats ahead and the holding part a report writes in this cycle, then the
  // lane's own outcome. Only the last lane on a slot writes its quote, and a
  // rejected quote on a slot that nobody has written yet leaves no slot
  // behind. A quote write names the quote part, an order write the holding
  // part, and a write that creates the slot names both, so a way taken over
  // from a freed slot starts with nothing held.
  logic        [     LaneCount-1:0] write_decision_s6;
  slot_write_t [SlotWriteCount-1:0] write_prev2_q;
  logic        [     LaneCount-1:0] order_refill_s6;
  logic        [     LaneCount-1:0] order_refill_q;
  logic        [     LaneCount-1:0] clear_s6;

  assign write_decision_s6 = loop_write_decision_s6_i;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      // The replace went into the order change a cycle ahead
      /* verilator lint_off UNUSEDSIGNAL */
      lane_write_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      slot_record_t current;
      slot_record_t record;
      logic earlier_write;
      logic gone;
      logic refilled;
      logic freed;
      logic taken_over;
      info = write_info_s6[lane];
      taken_over = other_over(info.other, info.key, info.id, write_prev2_q);
      taken_over = other_over(taken_over, info.key, info.id, write_slot_prev1_o);
      current = lay_over(info.settled, info.id, write_prev2_q);
      current = lay_over(current, info.id, write_slot_prev1_o);
      current = slot_write_over(current, info.id, report_write_pending_i);
      write_slot_lane_holding_o[lane].laid = current.holding;
      write_slot_lane_holding_o[lane].kept = same_key(current, info.key);
      write_slot_lane_holding_o[lane].order = 1'b0;

      // A single-order report at r + 12 may free the slot of a quote entry of
      // the beat at r + 7 or r + 8. The entry comes ahead of the report, so it
      // still writes as on the slot that resolve found, and its undo row keeps
      // the quote resolve gave. No write changed that quote in between, since
      // the report frees no slot whose quote was rewritten after its read.
      // An order at r + 7 may have created the slot again with no quote, and
      // an entry at r + 8 still takes the quote resolve gave.
      gone = info.settled.valid && !current.valid;
      refilled = 1'b0;
      for (int unsigned other = 0; other < LaneCount; other++) begin
        if (order_refill_q[other] && write_slot_prev1_o[other].set == info.id.set
            && write_slot_prev1_o[other].way == info.id.way) begin
          refilled = 1'b1;
        end
      end
      freed = info.touch && info.settled.valid && (gone || refilled);

      // A way taken over from an empty slot of another key starts from nothing
      if (!same_key(current, info.key)) begin
        current = '0;
      end
      earlier_write = |(info.same_slot & write_decision_s6);
      record = current;
      record.valid = 1'b1;
      record.account = info.key.account;
      record.instrument = info.key.instrument;
      write_slot_lane_write_o[lane] = '0;
      write_slot_lane_write_o[lane].set = info.id.set;
      write_slot_lane_write_o[lane].way = info.id.way;
      write_slot_lane_write_o[lane].parts.holding = !current.valid;
      if (!current.valid) begin
        record.holding = '0;
      end
      // A slot created here comes back holding the key and an empty quote
      write_slot_undo_entry_s6_o[lane] = '{
          id: info.id,
          valid: 1'b1,
          account: info.key.account,
          instrument: info.key.instrument,
          quote: current.quote
      };
      if (freed) begin
        write_slot_undo_entry_s6_o[lane].quote = info.settled.quote;
      end else if (!current.valid) begin
        write_slot_undo_entry_s6_o[lane].quote = '0;
        write_slot_undo_entry_s6_o[lane].quote.closed = 1'b1;
      end
      if (valid_s6 && !return_write_squash_s6_i && info.touch && info.last) begin
        record.quote = '{
            bid_px: info.quote.bid_px,
            ask_px: info.quote.ask_px,
            live_bid: '0,
            live_ask: '0,
            multiplier: info.multiplier,
            notional: '0,
            version: info.quote.version,
            session: info.quote.session,
            closed: 1'b0
        };
        if (write_decision_s6[lane]) begin
          record.quote.notional = notional_s6[lane];
          record.quote.live_bid = info.quantity.bid;
          record.quote.live_ask = info.quantity.ask;
          write_slot_lane_write_o[lane].valid = 1'b1;
          write_slot_lane_write_o[lane].parts.quote = 1'b1;
        end else if (current.valid || earlier_write || freed) begin
          write_slot_lane_write_o[lane].valid = 1'b1;
          write_slot_lane_write_o[lane].parts.quote = 1'b1;
        end
      end else if (valid_s6 && !return_write_squash_s6_i && info.order && write_decision_s6[lane]) begin
        // A slot that an order creates holds no quote and a closed version
        if (!current.valid) begin
          record.quote = '0;
          record.quote.closed = 1'b1;
          write_slot_lane_write_o[lane].parts.quote = 1'b1;
        end
        record.holding.open_buy = record.holding.open_buy + change_s6[lane].open_buy;
        record.holding.open_sell = record.holding.open_sell + change_s6[lane].open_sell;
        record.holding.open_notional = record.holding.open_notional + change_s6[lane].open_notional;
        write_slot_lane_holding_o[lane].order = 1'b1;
        write_slot_lane_write_o[lane].valid = 1'b1;
        write_slot_lane_write_o[lane].parts.holding = 1'b1;
      end
      write_slot_lane_write_o[lane].record = record;
      write_slot_undo_append_s6_o[lane] = write_slot_lane_write_o[lane].valid && info.touch;
      order_refill_s6[lane] = info.order && gone && write_slot_lane_write_o[lane].valid;

      // A taken-over way whose last entry writes nothing is cleared in every copy, because the
      // other key's slot is gone whatever becomes of the entry. The clear logs no undo row.
      clear_s6[lane] = valid_s6 && ((info.flight && info.last) || info.order)
          && taken_over && !write_slot_lane_write_o[lane].valid;
      if (clear_s6[lane]) begin
        write_slot_lane_write_o[lane] = '0;
        write_slot_lane_write_o[lane].valid = 1'b1;
        write_slot_lane_write_o[lane].parts = '{quote: 1'b1, holding: 1'b1};
        write_slot_lane_write_o[lane].set = info.id.set;
        write_slot_lane_write_o[lane].way = info.id.way;
        write_slot_undo_append_s6_o[lane] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_prev1_o <= '0;
      write_prev2_q      <= '0;
      order_refill_q     <= '0;
    end else begin
      write_slot_prev1_o <= write_slot_now_o;
      write_prev2_q      <= write_slot_prev1_o;
      order_refill_q     <= order_refill_s6;
    end
  end

  // Slots touched by the beats in cycles 4 to 8, for the report in its apply
  // cycle r + 12: those of the beats accepted at r + 8 down to r + 4. Entries
  // that are not judged count too.
  logic     [1:0][LaneCount-1:0] touch_late_q;
  slot_id_t [1:0][LaneCount-1:0] touch_id_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_late_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        touch_late_q[0][lane] <= valid_s6 && write_info_s6[lane].flight;
      end
      touch_late_q[1] <= touch_late_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      touch_id_late_q[0][lane] <= write_info_s6[lane].id;
    end
    touch_id_late_q[1] <= touch_id_late_q[0];
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      write_slot_touch_o[0][lane]    = slot_write_valid_s4_i && slot_write_info_s4_i[lane].flight;
      write_slot_touch_id_o[0][lane] = slot_write_info_s4_i[lane].id;
      write_slot_touch_o[1][lane]    = valid_s5 && write_info_s5[lane].flight;
      write_slot_touch_id_o[1][lane] = write_info_s5[lane].id;
      write_slot_touch_o[2][lane]    = valid_s6 && write_info_s6[lane].flight;
      write_slot_touch_id_o[2][lane] = write_info_s6[lane].id;
      write_slot_touch_o[3][lane]    = touch_late_q[0][lane];
      write_slot_touch_id_o[3][lane] = touch_id_late_q[0][lane];
      write_slot_touch_o[4][lane]    = touch_late_q[1][lane];
      write_slot_touch_id_o[4][lane] = touch_id_late_q[1][lane];
    end
  end

  assign write_slot_now_o = {report_write_write_i, write_slot_lane_write_o};
  assign write_slot_valid_s6_o = valid_s6;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      write_slot_order_s6_o[lane] = write_info_s6[lane].order;
    end
  end

endmodule

// Resolve stage of the quote-slot table
//
// The row a lane read at ingest holds the writes up to the beat five ahead.
// Here we lay the writes of the cycle before and of this cycle over it, so
// every lane sees its slot settled up to the beat three ahead, relate the
// lanes of the beats in flight and work out the long and short checks.
module ptr_slot_resolve
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                                    slot_resolve_valid_s2_i,
    input beat_context_t                                           slot_resolve_context_s2_i,
    input logic          [    LimitWidth-1:0]                      slot_resolve_long_limit_s2_i,
    input logic          [    LimitWidth-1:0]                      slot_resolve_short_limit_s2_i,
    input logic          [     LaneCount-1:0]                      slot_resolve_order_s2_i,
    input slot_record_t  [     LaneCount-1:0][   SlotWayCount-1:0] slot_resolve_row_s2_i,
    input entry_quote_t  [     LaneCount-1:0]                      slot_resolve_quote_s2_i,
    input logic          [     LaneCount-1:0][MultiplierWidth-1:0] slot_resolve_multiplier_s2_i,
    input slot_lookup_t  [     LaneCount-1:0]                      lookup_resolve_result_s3_i,
    input ord_replace_t  [     LaneCount-1:0]                      ord_resolve_replace_s3_i,
    input slot_write_t   [SlotWriteCount-1:0]                      write_resolve_prev1_i,
    input slot_write_t   [SlotWriteCount-1:0]                      write_resolve_now_i,

    output logic                                                 resolve_slot_valid_s4_o,
    output beat_context_t                                        resolve_slot_context_s4_o,
    output logic              [LaneCount-1:0]                    resolve_slot_judge_s4_o,
    output logic              [LaneCount-1:0]                    resolve_slot_capacity_s4_o,
    output lane_write_t       [LaneCount-1:0]                    resolve_slot_write_info_s4_o,
    output slot_relation_t    [LaneCount-1:0]                    resolve_slot_relation_s4_o,
    output quantity_reasons_t [LaneCount-1:0]                    resolve_slot_quantity_reason_s4_o,
    output logic              [LaneCount-1:0][NotionalWidth-1:0] resolve_slot_replaced_notional_s4_o
);

  // Lookup registers. The row keeps all four ways until the resolve stage.
  logic                                                valid_s3;
  beat_context_t                                       context_s3;
  logic          [LimitWidth-1:0]                      long_limit_s3;
  logic          [LimitWidth-1:0]                      short_limit_s3;
  logic          [ LaneCount-1:0]                      order_s3;
  slot_record_t  [ LaneCount-1:0][   SlotWayCount-1:0] row_ways_s3;
  entry_quote_t  [ LaneCount-1:0]                      entry_quote_s3;
  logic          [ LaneCount-1:0][MultiplierWidth-1:0] multiplier_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= slot_resolve_valid_s2_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_resolve_valid_s2_i) begin
      context_s3     <= slot_resolve_context_s2_i;
      long_limit_s3  <= slot_resolve_long_limit_s2_i;
      short_limit_s3 <= slot_resolve_short_limit_s2_i;
      row_ways_s3    <= slot_resolve_row_s2_i;
      entry_quote_s3 <= slot_resolve_quote_s2_i;
      multiplier_s3  <= slot_resolve_multiplier_s2_i;
      order_s3       <= slot_resolve_order_s2_i;
    end
  end

  // Resolve, cycle 3. The row data holds the writes up to the beat five
  // ahead, the previous cycle's writes are the beat four ahead and this
  // cycle's are the beat three ahead.
  lane_write_t     [LaneCount-1:0]                write_info_s3;
  logic            [LaneCount-1:0]                judge_s3;
  logic            [LaneCount-1:0]                touch_s3;
  logic            [LaneCount-1:0]                flight_s3;
  logic            [LaneCount-1:0]                order_slot_s3;
  logic            [LaneCount-1:0]                relate_judge_s3;
  logic            [LaneCount-1:0][SlotWidth-1:0] slot_s3;
  quantity_entry_t [LaneCount-1:0]                quantity_s3;
  slot_quantity_t  [LaneCount-1:0]                settled_quantity_s3;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      judge_s3[lane] = lookup_resolve_result_s3_i[lane].judge;
      touch_s3[lane] = lookup_resolve_result_s3_i[lane].slot_ok && !order_s3[lane];
      flight_s3[lane] = lookup_resolve_result_s3_i[lane].claim && !order_s3[lane];
      order_slot_s3[lane] = lookup_resolve_result_s3_i[lane].slot_ok && order_s3[lane];
      relate_judge_s3[lane] = lookup_resolve_result_s3_i[lane].slot_ok;
      slot_s3[lane] = SlotWidth'(lookup_resolve_result_s3_i[lane].id);
      quantity_s3[lane] = lookup_resolve_result_s3_i[lane].quantity;
      if (ord_resolve_replace_s3_i[lane].valid) begin
        quantity_s3[lane].replaced = ord_resolve_replace_s3_i[lane].quantity;
      end
    end
  end

  // Notional of the order a replace takes over, the old value of its gross check
  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        resolve_slot_replaced_notional_s4_o[lane] <= ord_resolve_replace_s3_i[lane].valid ?
            ord_resolve_replace_s3_i[lane].notional : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_record_t record;
      logic other;
      record = row_ways_s3[lane][lookup_resolve_result_s3_i[lane].id.way];
      // Slot of another key taken over
      other = record.valid && !same_key(record, lookup_resolve_result_s3_i[lane].key);
      other = other_over(
        other,
        lookup_resolve_result_s3_i[lane].key,
        lookup_resolve_result_s3_i[lane].id,
        write_resolve_prev1_i
      );
      other = other_over(
        other,
        lookup_resolve_result_s3_i[lane].key,
        lookup_resolve_result_s3_i[lane].id,
        write_resolve_now_i
      );
      if (!same_key(record, lookup_resolve_result_s3_i[lane].key)) begin
        record = '0;
      end
      record = lay_over(record, lookup_resolve_result_s3_i[lane].id, write_resolve_prev1_i);
      record = lay_over(record, lookup_resolve_result_s3_i[lane].id, write_resolve_now_i);
      if (!same_key(record, lookup_resolve_result_s3_i[lane].key)) begin
        record = '0;
      end
      settled_quantity_s3[lane] = '{
          position: record.holding.position,
          open_buy: record.holding.open_buy,
          open_sell: record.holding.open_sell,
          live_bid: record.quote.live_bid,
          live_ask: record.quote.live_ask
      };

      write_info_s3[lane].touch = touch_s3[lane];
      write_info_s3[lane].flight = flight_s3[lane];
      write_info_s3[lane].order = order_slot_s3[lane];
      write_info_s3[lane].other = other;
      // An entry that only touches can be the last on its slot too
      write_info_s3[lane].last = flight_s3[lane];
      write_info_s3[lane].same_slot = '0;
      for (int unsigned peer = 0; peer < LaneCount; peer++) begin
        if (lookup_resolve_result_s3_i[peer].id == lookup_resolve_result_s3_i[lane].id) begin
          if (touch_s3[peer] && peer < lane) begin
            write_info_s3[lane].same_slot[peer] = 1'b1;
          end else if (flight_s3[peer] && peer > lane) begin
            write_info_s3[lane].last = 1'b0;
          end
        end
      end
      write_info_s3[lane].key = lookup_resolve_result_s3_i[lane].key;
      write_info_s3[lane].id = lookup_resolve_result_s3_i[lane].id;
      write_info_s3[lane].quantity = quantity_s3[lane];
      write_info_s3[lane].quote = entry_quote_s3[lane];
      write_info_s3[lane].multiplier = multiplier_s3[lane];
      write_info_s3[lane].replace = ord_resolve_replace_s3_i[lane];
      write_info_s3[lane].settled = record;
    end
  end

  // Lane relations and the long and short checks
  quantity_effect_t [LaneCount-1:0] quantity_far_s3;
  quantity_effect_t [LaneCount-1:0] quantity_near_s3;

  ptr_slot_relate u_relate (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_relate_valid_s3_i   (valid_s3),
      .slot_relate_judge_s3_i   (relate_judge_s3),
      .slot_relate_order_s3_i   (order_slot_s3),
      .slot_relate_touch_s3_i   (touch_s3),
      .slot_relate_slot_s3_i    (slot_s3),
      .slot_relate_quantity_s3_i(quantity_s3),
      .relate_quantity_far_s3_o (quantity_far_s3),
      .relate_quantity_near_s3_o(quantity_near_s3),
      .relate_loop_relation_s4_o(resolve_slot_relation_s4_o)
  );

  ptr_slot_quantity u_quantity (
      .clk_i                         (clk_i),
      .slot_quantity_valid_s3_i      (valid_s3),
      .slot_quantity_long_limit_s3_i (long_limit_s3),
      .slot_quantity_short_limit_s3_i(short_limit_s3),
      .slot_quantity_entry_s3_i      (quantity_s3),
      .slot_quantity_settled_s3_i    (settled_quantity_s3),
      .slot_quantity_far_s3_i        (quantity_far_s3),
      .slot_quantity_near_s3_i       (quantity_near_s3),
      .quantity_slot_reason_s4_o     (resolve_slot_quantity_reason_s4_o)
  );

  // Resolve registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_slot_valid_s4_o <= 1'b0;
    end else begin
      resolve_slot_valid_s4_o <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      resolve_slot_context_s4_o    <= context_s3;
      resolve_slot_judge_s4_o      <= judge_s3;
      resolve_slot_write_info_s4_o <= write_info_s3;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        resolve_slot_capacity_s4_o[lane] <= lookup_resolve_result_s3_i[lane].capacity;
      end
    end
  end

endmodule

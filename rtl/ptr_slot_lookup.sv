// Way choice of the quote-slot table
//
// Each lane matches its key against the four ways of its row and against the
// slots that the four beats ahead and the earlier lanes of its own beat have
// claimed. A claimed key keeps the claimed way, a key in the row keeps its
// way unless another key claims that way in flight (it took our empty slot,
// whose write has not reached the row yet, so we have no slot), and a new key
// takes the lowest way that is free in the row and claimed by nobody in
// flight. A way is free when it holds no slot, or an empty slot
// that no report in flight on the set may still give a position. Without
// such a way the entry fails with CAPACITY. An entry of the beat that reveals
// a kill abort claims its way all the same, but is never judged.
module ptr_slot_lookup
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                           slot_lookup_valid_s2_i,
    input logic                                           slot_lookup_configured_s2_i,
    input slot_ingest_t [LaneCount-1:0]                   slot_lookup_ingest_s2_i,
    input logic         [LaneCount-1:0]                   report_lookup_busy_s2_i,
    input logic         [LaneCount-1:0]                   ref_lookup_instr_valid_s2_i,
    input slot_tag_t    [LaneCount-1:0][SlotWayCount-1:0] store_lookup_row_s2_i,

    output slot_lookup_t [LaneCount-1:0] lookup_slot_result_s3_o
);

  localparam int unsigned AheadCount = 4;

  slot_lookup_t [AheadCount-1:0][LaneCount-1:0] ahead_q;
  slot_lookup_t [ LaneCount-1:0]                lookup_s2;

  always_comb begin
    slot_lookup_t [LaneCount-1:0] lookup;
    lookup = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      // The order flag travels on past the lookup
      /* verilator lint_off UNUSEDSIGNAL */
      slot_ingest_t ingest;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [SlotWayCount-1:0] taken;
      logic claimed;
      logic [SlotWayWidth-1:0] claimed_way;
      logic in_row;
      logic [SlotWayWidth-1:0] row_way;
      logic found_free;
      logic [SlotWayWidth-1:0] free_way;
      logic reach;

      ingest = slot_lookup_ingest_s2_i[lane];

      // Claims in flight
      claimed = 1'b0;
      claimed_way = '0;
      taken = '0;
      for (int unsigned ahead = AheadCount; ahead > 0; ahead--) begin
        for (int unsigned other = 0; other < LaneCount; other++) begin
          if (ahead_q[ahead-1][other].claim && ahead_q[ahead-1][other].id.set == ingest.set) begin
            taken[ahead_q[ahead-1][other].id.way] = 1'b1;
            if (ahead_q[ahead-1][other].key == ingest.key) begin
              claimed = 1'b1;
              claimed_way = ahead_q[ahead-1][other].id.way;
            end
          end
        end
      end
      for (int unsigned other = 0; other < lane; other++) begin
        if (lookup[other].claim && lookup[other].id.set == ingest.set) begin
          taken[lookup[other].id.way] = 1'b1;
          if (lookup[other].key == ingest.key) begin
            claimed = 1'b1;
            claimed_way = lookup[other].id.way;
          end
        end
      end

      // Row match and the lowest free way
      in_row = 1'b0;
      row_way = '0;
      found_free = 1'b0;
      free_way = '0;
      for (int unsigned way = SlotWayCount; way > 0; way--) begin
        // Another key's claim in flight took our empty slot there, though the row still shows it
        if (store_lookup_row_s2_i[lane][way-1].valid
            && store_lookup_row_s2_i[lane][way-1].key == ingest.key && !taken[way-1]) begin
          in_row  = 1'b1;
          row_way = SlotWayWidth'(way - 1);
        end
        if ((!store_lookup_row_s2_i[lane][way-1].valid
             || (store_lookup_row_s2_i[lane][way-1].empty && !report_lookup_busy_s2_i[lane]))
            && !taken[way-1]) begin
          found_free = 1'b1;
          free_way   = SlotWayWidth'(way - 1);
        end
      end

      // An entry that only touches its slot claims it, but is neither judged nor short of a way
      reach = ingest.candidate && slot_lookup_configured_s2_i && ingest.instrument_ok
          && ref_lookup_instr_valid_s2_i[lane];
      lookup[lane].judge = ingest.candidate && !ingest.touch_only && slot_lookup_configured_s2_i;
      lookup[lane].need = reach && !ingest.touch_only;
      lookup[lane].claim = reach && (claimed || in_row || found_free);
      lookup[lane].slot_ok = lookup[lane].claim && !ingest.touch_only;
      lookup[lane].capacity = lookup[lane].need && !(claimed || in_row || found_free);
      lookup[lane].key = ingest.key;
      lookup[lane].id.set = ingest.set;
      lookup[lane].id.way = claimed ? claimed_way : (in_row ? row_way : free_way);
      lookup[lane].quantity = ingest.quantity;
    end
    lookup_s2 = lookup;
  end

  // Claims of the four beats ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q[0] <= slot_lookup_valid_s2_i ? lookup_s2 : '0;
      for (int unsigned ahead = 1; ahead < AheadCount; ahead++) begin
        ahead_q[ahead] <= ahead_q[ahead-1];
      end
    end
  end

  assign lookup_slot_result_s3_o = ahead_q[0];
endmodule

// Slot relations between the lanes of a beat and the two undecided beats ahead
//
// At resolve we compare each lane's slot with the earlier lanes of its beat
// and with the lanes of the beats in sum and select. The loop gets the chain
// within the beat and, for a first touch, the lane ahead that last wrote the
// slot. The quantity checks get the entry ahead that changes the slot, which
// is the single order or the last quote lane on it.
module ptr_slot_relate
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                           slot_relate_valid_s3_i,
    input logic            [LaneCount-1:0]                slot_relate_judge_s3_i,
    input logic            [LaneCount-1:0]                slot_relate_order_s3_i,
    input logic            [LaneCount-1:0]                slot_relate_touch_s3_i,
    input logic            [LaneCount-1:0][SlotWidth-1:0] slot_relate_slot_s3_i,
    input quantity_entry_t [LaneCount-1:0]                slot_relate_quantity_s3_i,

    output quantity_effect_t [LaneCount-1:0] relate_quantity_far_s3_o,
    output quantity_effect_t [LaneCount-1:0] relate_quantity_near_s3_o,
    output slot_relation_t   [LaneCount-1:0] relate_loop_relation_s4_o
);

  // Copies of the beats in sum (ahead by one) and select (ahead by two)
  logic                                           ahead_valid_q   [2];
  logic            [LaneCount-1:0]                ahead_touch_q   [2];
  logic            [LaneCount-1:0]                ahead_change_q  [2];
  logic            [LaneCount-1:0][SlotWidth-1:0] ahead_slot_q    [2];
  quantity_entry_t [LaneCount-1:0]                ahead_quantity_q[2];

  logic            [LaneCount-1:0]                change_s3;

  assign change_s3 = slot_relate_touch_s3_i | (slot_relate_judge_s3_i & slot_relate_order_s3_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_valid_q[0] <= 1'b0;
      ahead_valid_q[1] <= 1'b0;
    end else begin
      ahead_valid_q[0] <= slot_relate_valid_s3_i;
      ahead_valid_q[1] <= ahead_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_relate_valid_s3_i) begin
      ahead_touch_q[0]    <= slot_relate_touch_s3_i;
      ahead_change_q[0]   <= change_s3;
      ahead_slot_q[0]     <= slot_relate_slot_s3_i;
      ahead_quantity_q[0] <= slot_relate_quantity_s3_i;
    end
    if (ahead_valid_q[0]) begin
      ahead_touch_q[1]    <= ahead_touch_q[0];
      ahead_change_q[1]   <= ahead_change_q[0];
      ahead_slot_q[1]     <= ahead_slot_q[0];
      ahead_quantity_q[1] <= ahead_quantity_q[0];
    end
  end

  // Compares
  slot_relation_t [LaneCount-1:0] relation_s3;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic first_touch;
      relation_s3[lane] = '0;
      first_touch = slot_relate_touch_s3_i[lane];
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (slot_relate_touch_s3_i[lane] && slot_relate_touch_s3_i[earlier]
            && slot_relate_slot_s3_i[earlier] == slot_relate_slot_s3_i[lane]) begin
          relation_s3[lane].same_slot[earlier] = 1'b1;
          first_touch = 1'b0;
        end
      end

      // Last writer ahead, nearest beat first
      for (int unsigned ahead_lane = 0; ahead_lane < LaneCount; ahead_lane++) begin
        if (first_touch && ahead_valid_q[1] && ahead_touch_q[1][ahead_lane]
            && ahead_slot_q[1][ahead_lane] == slot_relate_slot_s3_i[lane]) begin
          relation_s3[lane].prev2_valid = 1'b1;
          relation_s3[lane].prev2_lane  = LaneIndexWidth'(ahead_lane);
        end
      end
      for (int unsigned ahead_lane = 0; ahead_lane < LaneCount; ahead_lane++) begin
        if (first_touch && ahead_valid_q[0] && ahead_touch_q[0][ahead_lane]
            && ahead_slot_q[0][ahead_lane] == slot_relate_slot_s3_i[lane]) begin
          relation_s3[lane].prev1_valid = 1'b1;
          relation_s3[lane].prev1_lane  = LaneIndexWidth'(ahead_lane);
        end
      end
      if (relation_s3[lane].prev1_valid) begin
        relation_s3[lane].prev2_valid = 1'b0;
        relation_s3[lane].prev2_lane  = '0;
      end

      // Entries ahead that change the slot's quantities
      relate_quantity_far_s3_o[lane]  = '0;
      relate_quantity_near_s3_o[lane] = '0;
      for (int unsigned ahead_lane = 0; ahead_lane < LaneCount; ahead_lane++) begin
        if (slot_relate_judge_s3_i[lane] && ahead_valid_q[1] && ahead_change_q[1][ahead_lane]
            && ahead_slot_q[1][ahead_lane] == slot_relate_slot_s3_i[lane]) begin
          relation_s3[lane].quantity_prev2_valid = 1'b1;
          relation_s3[lane].quantity_prev2_lane = LaneIndexWidth'(ahead_lane);
          relate_quantity_far_s3_o[lane] = '{valid: 1'b1, entry: ahead_quantity_q[1][ahead_lane]};
        end
        if (slot_relate_judge_s3_i[lane] && ahead_valid_q[0] && ahead_change_q[0][ahead_lane]
            && ahead_slot_q[0][ahead_lane] == slot_relate_slot_s3_i[lane]) begin
          relation_s3[lane].quantity_prev1_valid = 1'b1;
          relation_s3[lane].quantity_prev1_lane = LaneIndexWidth'(ahead_lane);
          relate_quantity_near_s3_o[lane] = '{
              valid: 1'b1,
              entry: ahead_quantity_q[0][ahead_lane]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_relate_valid_s3_i) begin
      relate_loop_relation_s4_o <= relation_s3;
    end
  end

endmodule

// Assertions for ptr_acct_loop
//
// We judge each beat in select again, lane by lane in message order, from our
// own copies of the sum stage inputs, and require the same verdicts and the
// same new headroom as the parallel sums and candidate selection.
module ptr_acct_loop_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slot_beat_t                   slot_loop_beat_s4_i,
    input slot_lane_t   [LaneCount-1:0] slot_loop_lane_s4_i,
    input lane_result_t [LaneCount-1:0] lane_loop_result_s4_i,

    input logic                                         sel_valid_s5,
    input logic                                         sel_after_prev_s5,
    input acct_mode_e                                   sel_mode_s5,
    input loop_value_t                                  sel_head_s5,
    input logic        [LaneCount-1:0]                  sel_write_s5,
    input logic        [LaneCount-1:0][            7:0] sel_entry_reason_s5,
    input loop_value_t                                  sel_next_head_s5,
    input loop_value_t                                  sel_credit_s5,
    input logic        [LaneCount-1:0]                  acct_loop_squash_s5_i,
    input loop_value_t                                  out_head_s6,
    input logic        [LaneCount-1:0]                  out_write_s6,
    input logic        [LaneCount-1:0]                  out_squash_s6,
    input logic        [LaneCount-1:0][NotionalWidth:0] out_after_s6
);

  // Own copy of the sum stage
  logic        [LaneCount-1:0]                          chk_judge_s5;
  logic        [LaneCount-1:0]                          chk_order_s5;
  logic        [LaneCount-1:0]                          chk_touch_s5;
  logic        [LaneCount-1:0][     LaneCount-1:0]      chk_same_slot_s5;
  logic        [LaneCount-1:0]                          chk_prev1_valid_s5;
  logic        [LaneCount-1:0][LaneIndexWidth-1:0]      chk_prev1_lane_s5;
  loop_value_t [LaneCount-1:0]                          chk_base_s5;
  loop_value_t [LaneCount-1:0]                          chk_new_s5;
  logic        [LaneCount-1:0][  OutcomeCount-1:0][7:0] chk_reason_s5;
  logic        [LaneCount-1:0]                          chk_near_valid_s5;
  logic        [LaneCount-1:0][LaneIndexWidth-1:0]      chk_near_lane_s5;

  always_ff @(posedge clk_i) begin
    if (slot_loop_beat_s4_i.valid) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        slot_lane_t   entry;
        lane_result_t result;
        int unsigned  far;
        entry  = slot_loop_lane_s4_i[lane];
        result = lane_loop_result_s4_i[lane];
        chk_judge_s5[lane] <= entry.judge;
        chk_order_s5[lane] <= entry.order;
        chk_touch_s5[lane] <= entry.touch;
        chk_same_slot_s5[lane] <= entry.same_slot;
        chk_prev1_valid_s5[lane] <= entry.prev1_valid;
        chk_prev1_lane_s5[lane] <= entry.prev1_lane;
        chk_near_valid_s5[lane] <= entry.quantity_prev1_valid;
        chk_near_lane_s5[lane] <= entry.quantity_prev1_lane;
        chk_new_s5[lane] <= (result.bid_present ? loop_value_t'(result.bid_notional) : '0)
            + (result.ask_present ? loop_value_t'(result.ask_notional) : '0);
        if (entry.touch && entry.prev2_valid) begin
          chk_base_s5[lane] <= loop_value_t'(out_after_s6[entry.prev2_lane]);
        end else begin
          chk_base_s5[lane] <= loop_value_t'(entry.base);
        end
        far = OutcomeRejected;
        if (entry.quantity_prev2_valid && out_squash_s6[entry.quantity_prev2_lane]) begin
          far = OutcomeSquashed;
        end else if (entry.quantity_prev2_valid && out_write_s6[entry.quantity_prev2_lane]) begin
          far = OutcomeAccepted;
        end
        for (int unsigned near = 0; near < OutcomeCount; near++) begin
          if (result.reason != RsnNone) begin
            chk_reason_s5[lane][near] <= result.reason;
          end else if (entry.capacity) begin
            chk_reason_s5[lane][near] <= RsnCapacity;
          end else begin
            chk_reason_s5[lane][near] <= entry.quantity_reason[far][near];
          end
        end
      end
    end
  end

  // Serial walk of the beat in select
  logic        [LaneCount-1:0]      serial_write;
  logic        [LaneCount-1:0][7:0] serial_reason;
  loop_value_t                      serial_head;
  logic                             serial_match;

  always_comb begin
    loop_value_t head;
    loop_value_t [LaneCount-1:0] value;
    head = sel_after_prev_s5 ? out_head_s6 : sel_head_s5;
    value = '0;
    serial_write = '0;
    serial_reason = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic [7:0] reason;
      loop_value_t old;
      logic fit;
      int unsigned near;
      logic chained;
      near = OutcomeRejected;
      if (chk_near_valid_s5[lane] && out_squash_s6[chk_near_lane_s5[lane]]) begin
        near = OutcomeSquashed;
      end else if (chk_near_valid_s5[lane] && out_write_s6[chk_near_lane_s5[lane]]) begin
        near = OutcomeAccepted;
      end
      reason = chk_reason_s5[lane][near];
      old = chk_base_s5[lane];
      chained = 1'b0;
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (chk_same_slot_s5[lane][earlier]) begin
          old = value[earlier];
          chained = 1'b1;
        end
      end
      if (!chained && chk_prev1_valid_s5[lane]) begin
        old = loop_value_t'(out_after_s6[chk_prev1_lane_s5[lane]]);
      end
      // A squashed lane is not judged and leaves its slot as it was
      if (acct_loop_squash_s5_i[lane]) begin
        value[lane] = old;
        continue;
      end
      fit = (head - (chk_new_s5[lane] - old)) >= 0;
      if (chk_judge_s5[lane] && (reason == RsnNone) && !fit) begin
        reason = RsnGross;
      end
      if (!chk_judge_s5[lane]) begin
        reason = RsnNone;
      end
      serial_reason[lane] = reason;
      if (chk_touch_s5[lane]) begin
        serial_write[lane] = (sel_mode_s5 == ModeRejectMessage) || (reason == RsnNone);
        if (serial_write[lane]) begin
          head = head - (chk_new_s5[lane] - old);
          value[lane] = chk_new_s5[lane];
        end else begin
          head = head + old;
          value[lane] = '0;
        end
      end else if (chk_judge_s5[lane] && chk_order_s5[lane]) begin
        serial_write[lane] = (reason == RsnNone);
        if (serial_write[lane]) begin
          head = head - (chk_new_s5[lane] - old);
        end
      end
    end
    serial_head = head + sel_credit_s5;
    serial_match = !sel_valid_s5 || ((serial_write == sel_write_s5)
        && (serial_reason == sel_entry_reason_s5) && (serial_head == sel_next_head_s5));
  end

  serial_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serial_match);

  // Lane relations promised by the slot stage
  slot_beat_t prev1_beat_q;
  slot_beat_t prev2_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev1_beat_q <= '0;
      prev2_beat_q <= '0;
    end else begin
      prev1_beat_q <= slot_loop_beat_s4_i;
      prev2_beat_q <= prev1_beat_q;
    end
  end

  logic relations_valid;

  assign relations_valid = slot_relations_valid(
      slot_loop_beat_s4_i, prev1_beat_q, prev2_beat_q, slot_loop_lane_s4_i, lane_loop_result_s4_i
  );

  slot_relations_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_loop_beat_s4_i.valid || relations_valid);

endmodule

bind ptr_acct_loop ptr_acct_loop_chk ptr_acct_loop_chk_i (.*);

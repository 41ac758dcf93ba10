// Proof harness for the headroom loop
module ptr_acct_loop_fv
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slot_beat_t                      slot_loop_beat_s4_i,
    input slot_lane_t   [   LaneCount-1:0] slot_loop_lane_s4_i,
    input lane_result_t [   LaneCount-1:0] lane_loop_result_s4_i,
    input loop_credit_t                    acct_loop_credit_i,
    input loop_credit_t                    acct_loop_report_credit_i,
    input logic         [   LaneCount-1:0] acct_loop_squash_s5_i,
    input logic         [AccountWidth-1:0] acct_loop_peek_account_i
);

  logic signed [HeadroomWidth-1:0] peek_headroom;
  loop_verdict_t verdict;
  loop_value_t charge;

  ptr_acct_loop dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_loop_beat_s4_i      (slot_loop_beat_s4_i),
      .slot_loop_lane_s4_i      (slot_loop_lane_s4_i),
      .lane_loop_result_s4_i    (lane_loop_result_s4_i),
      .acct_loop_credit_i       (acct_loop_credit_i),
      .acct_loop_report_credit_i(acct_loop_report_credit_i),
      .acct_loop_squash_s5_i    (acct_loop_squash_s5_i),
      .acct_loop_peek_account_i (acct_loop_peek_account_i),
      .loop_acct_reject_s5_o    (),
      .loop_acct_peek_headroom_o(peek_headroom),
      .loop_acct_verdict_s6_o   (verdict),
      .loop_acct_charge_s7_o    (charge)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Inputs keep to the slot stage's promises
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

  always_comb begin
    if (slot_loop_beat_s4_i.valid) begin
      assume (slot_relations_valid(
          slot_loop_beat_s4_i,
          prev1_beat_q,
          prev2_beat_q,
          slot_loop_lane_s4_i,
          lane_loop_result_s4_i
      ));
    end
  end

  // A squash that reaches a lane on a slot is message-level and takes every lane of the beat.
  // Only an order alone can be squashed for a full order set.
  logic [LaneCount-1:0] touch_s5_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      touch_s5_q[lane] <= slot_loop_lane_s4_i[lane].touch;
    end
  end

  always_comb begin
    if ((acct_loop_squash_s5_i & touch_s5_q) != '0) begin
      assume (acct_loop_squash_s5_i == '1);
    end
  end

`ifdef NARROW
  // Inputs of at most 6 bits, so the narrowed loop arithmetic never wraps
  // within the proof depth
`ifdef NARROW_WIDTH
  localparam int unsigned NarrowWidth = `NARROW_WIDTH;
`else
  localparam int unsigned NarrowWidth = 6;
`endif

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      assume (lane_loop_result_s4_i[lane].bid_notional < (64'd1 << NarrowWidth));
      assume (lane_loop_result_s4_i[lane].ask_notional < (64'd1 << NarrowWidth));
      assume (slot_loop_lane_s4_i[lane].base < (64'd1 << NarrowWidth));
    end
    assume (acct_loop_credit_i.amount < (LoopWidth'(1) << NarrowWidth)
        && acct_loop_credit_i.amount > -(LoopWidth'(1) << NarrowWidth));
    assume (acct_loop_report_credit_i.amount < (LoopWidth'(1) << NarrowWidth)
        && acct_loop_report_credit_i.amount > -(LoopWidth'(1) << NarrowWidth));
  end
`endif

endmodule

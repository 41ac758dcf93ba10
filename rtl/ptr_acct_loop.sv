// Headroom loop, sum and select stages
//
// The sum stage adds up, for every decision vector of a beat, the exposure
// change up to each lane, chaining lanes that share a slot. The select stage
// walks the lanes against registered start values and loads, for the beat
// behind it, one corrected start value per lane from the candidate of the
// chosen vector. That beat sums its first touch of a slot written by this
// beat against zero, because our decisions arrive too late, and each lane's
// start value adds back only what its own and earlier lanes need. A beat that
// the account unit squashes at select is held, so its account keeps its
// headroom and its slots keep their values.
module ptr_acct_loop
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter int unsigned HeadroomDepth = AccountCount
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_beat_t                   slot_loop_beat_s4_i,
    input slot_lane_t   [LaneCount-1:0] slot_loop_lane_s4_i,
    input lane_result_t [LaneCount-1:0] lane_loop_result_s4_i,

    input loop_credit_t acct_loop_credit_i,
    input loop_credit_t acct_loop_report_credit_i,

    input logic [LaneCount-1:0] acct_loop_squash_s5_i,

    input  logic        [ AccountWidth-1:0] acct_loop_peek_account_i,
    output logic signed [HeadroomWidth-1:0] loop_acct_peek_headroom_o,

    output logic          [LaneCount-1:0] loop_acct_reject_s5_o,
    output loop_verdict_t                 loop_acct_verdict_s6_o,
    output loop_value_t                   loop_acct_charge_s7_o
);

  localparam int unsigned VectorCount = 2 ** LaneCount;
  localparam int unsigned CompareCount = VectorCount - 1;
  localparam int unsigned HeadroomIndexWidth = (HeadroomDepth > 1) ? $clog2(HeadroomDepth) : 1;

  typedef logic [LaneCount-1:0] vector_t;

  // Lane indexes are at least one bit wide, so arrays read through them are
  // padded to a power of two to keep a one-lane build from reading past the end
  localparam int unsigned LaneSlots = 2 ** LaneIndexWidth;

  typedef logic [LaneSlots-1:0] lane_vector_t;

  // Sum stage inputs
  slot_beat_t                   sum_beat_s4;
  slot_lane_t   [LaneCount-1:0] sum_lane_s4;
  lane_result_t [LaneCount-1:0] sum_result_s4;

  assign sum_beat_s4   = slot_loop_beat_s4_i;
  assign sum_lane_s4   = slot_loop_lane_s4_i;
  assign sum_result_s4 = lane_loop_result_s4_i;

  // Select stage registers
  logic sel_valid_s5;
  logic sel_first_s5;
  acct_mode_e sel_mode_s5;
  logic [AccountWidth-1:0] sel_account_s5;
  logic sel_after_prev_s5;
  loop_value_t sel_head_s5;
  loop_value_t [LaneCount-1:0] sel_start_s5;
  loop_value_t sel_plain_start_s5;
  loop_value_t [CompareCount-1:0] sel_compare_s5;
  loop_value_t [VectorCount-1:0] sel_total_s5;
  logic [LaneCount-1:0] sel_judge_s5;
  logic [LaneCount-1:0] sel_touch_s5;
  logic [LaneCount-1:0] sel_quantity_prev1_valid_s5;
  logic [LaneCount-1:0][LaneIndexWidth-1:0] sel_quantity_prev1_lane_s5;
  logic [LaneCount-1:0][OutcomeCount-1:0][7:0] sel_reason_s5;
  logic [LaneCount-1:0][NotionalWidth:0] sel_new_s5;
  logic [LaneCount-1:0][NotionalWidth:0] sel_before_s5;

  // Out stage registers
  logic out_valid_s6;
  logic [AccountWidth-1:0] out_account_s6;
  loop_value_t out_head_s6;
  vector_t out_write_s6;
  vector_t out_squash_s6;
  logic [LaneCount-1:0][NotionalWidth:0] out_after_s6;
  logic [LaneSlots-1:0][NotionalWidth:0] out_after_lanes_s6;

  assign out_after_lanes_s6 = (LaneSlots * (NotionalWidth + 1))'(out_after_s6);
  loop_verdict_t out_verdict_s6;
  logic out_first_s6;
  loop_value_t out_charge_start_s6;

  // Headroom flops
  logic signed [HeadroomWidth-1:0] headroom_q[HeadroomDepth];

  // Lane roles
  logic [LaneCount-1:0] sum_first_touch_s4;
  logic [LaneCount-1:0][LaneCount-1:0] sum_last_s4;
  logic [LaneCount-1:0] sum_order_s4;
  logic [LaneCount-1:0][NotionalWidth:0] sum_new_s4;
  loop_value_t [LaneCount-1:0] sum_base_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sum_order_s4[lane] = sum_lane_s4[lane].judge && sum_lane_s4[lane].order;
      sum_first_touch_s4[lane] = sum_lane_s4[lane].touch;
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (sum_lane_s4[lane].same_slot[earlier]) begin
          sum_first_touch_s4[lane] = 1'b0;
        end
      end
    end
  end

  // sum_last_s4[upto][lane]: lane holds the last write to its slot among lanes up to upto
  always_comb begin
    for (int unsigned upto = 0; upto < LaneCount; upto++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sum_last_s4[upto][lane] = (lane <= upto) && sum_lane_s4[lane].touch;
        for (int unsigned later = lane + 1; later <= upto; later++) begin
          if (sum_lane_s4[later].touch && sum_lane_s4[later].same_slot[lane]) begin
            sum_last_s4[upto][lane] = 1'b0;
          end
        end
      end
    end
  end

  // Entry notional and old value
  logic [LaneCount-1:0][NotionalWidth-1:0] sum_bid_s4;
  logic [LaneCount-1:0][NotionalWidth-1:0] sum_ask_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sum_bid_s4[lane] = sum_result_s4[lane].bid_present ? sum_result_s4[lane].bid_notional : '0;
      sum_ask_s4[lane] = sum_result_s4[lane].ask_present ? sum_result_s4[lane].ask_notional : '0;
      sum_new_s4[lane] = (NotionalWidth + 1)'(sum_bid_s4[lane])
          + (NotionalWidth + 1)'(sum_ask_s4[lane]);

      sum_base_s4[lane] = loop_value_t'(sum_lane_s4[lane].base);
      if (!sum_lane_s4[lane].order && sum_lane_s4[lane].prev1_valid) begin
        sum_base_s4[lane] = '0;
      end else if (!sum_lane_s4[lane].order && sum_lane_s4[lane].prev2_valid) begin
        sum_base_s4[lane] = loop_value_t'(out_after_lanes_s6[sum_lane_s4[lane].prev2_lane]);
      end
    end
  end

  // Slot value ahead of the beat, kept for a beat that select will hold
  logic [LaneCount-1:0][NotionalWidth:0] sum_before_s4;
  logic [LaneCount-1:0][NotionalWidth:0] sel_after_s5;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sum_before_s4[lane] = (NotionalWidth + 1)'(sum_lane_s4[lane].base);
      for (int unsigned other = 0; other < LaneCount; other++) begin
        if (!sum_lane_s4[lane].order && sum_lane_s4[lane].prev1_valid) begin
          if (sum_lane_s4[lane].prev1_lane == LaneIndexWidth'(other)) begin
            sum_before_s4[lane] = sel_after_s5[other];
          end
        end else if (!sum_lane_s4[lane].order && sum_lane_s4[lane].prev2_valid) begin
          if (sum_lane_s4[lane].prev2_lane == LaneIndexWidth'(other)) begin
            sum_before_s4[lane] = out_after_s6[other];
          end
        end
      end
      for (int unsigned earlier = lane; earlier > 0; earlier--) begin
        if (sum_lane_s4[lane].same_slot[earlier-1]) begin
          sum_before_s4[lane] = sum_before_s4[earlier-1];
        end
      end
    end
  end

  // Lane terms of the outcome sums. Each lane adds nothing, minus its base,
  // its entry, or its entry less its base. All four come from registered
  // values and are formed beside the relation flags, so the flags only pick
  // one term per lane ahead of a short carry-save sum.
  loop_value_t [LaneCount-1:0] sum_entry_s4;
  loop_value_t [LaneCount-1:0] sum_net_s4;
  loop_value_t [LaneCount-1:0] sum_minus_base_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sum_entry_s4[lane] = loop_value_t'(sum_new_s4[lane]);
      sum_net_s4[lane] = loop_value_t'(sum_new_s4[lane]) - sum_base_s4[lane];
      sum_minus_base_s4[lane] = -sum_base_s4[lane];
    end
  end

  // sum_term_s4[upto][lane][taken]: lane's term in the sum up to upto, by its outcome bit
  loop_value_t [LaneCount-1:0][LaneCount-1:0][1:0] sum_term_s4;

  always_comb begin
    for (int unsigned upto = 0; upto < LaneCount; upto++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic subtract;
        logic add;
        subtract = sum_lane_s4[lane].touch ? sum_first_touch_s4[lane] : sum_order_s4[lane];
        add = sum_lane_s4[lane].touch ? sum_last_s4[upto][lane] : sum_order_s4[lane];
        sum_term_s4[upto][lane][0] = (sum_lane_s4[lane].touch && sum_first_touch_s4[lane]) ?
            sum_minus_base_s4[lane] : '0;
        if (add) begin
          sum_term_s4[upto][lane][1] = subtract ? sum_net_s4[lane] : sum_entry_s4[lane];
        end else begin
          sum_term_s4[upto][lane][1] = subtract ? sum_minus_base_s4[lane] : '0;
        end
      end
    end
  end

  // Outcome sums, per decision vector over every lane and per compare over
  // the lanes up to the judged one. A one-lane sum is padded with a zero row
  // to give the carry-save reduction its two rows.
  loop_value_t [CompareCount-1:0] sum_compare_s4;
  loop_value_t [ VectorCount-1:0] sum_total_s4;
  logic        [   LaneCount-1:0] sum_touch_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sum_touch_s4[lane] = sum_lane_s4[lane].touch;
    end
  end

  localparam int unsigned TotalRows = (LaneCount > 1) ? LaneCount : 2;

  for (genvar vector = 0; vector < VectorCount; vector++) begin : g_total
    loop_value_t [TotalRows-1:0] rows;
    loop_value_t                 row_sum;
    loop_value_t                 row_carry;

    always_comb begin
      rows = '0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        rows[lane] = sum_term_s4[LaneCount-1][lane][(vector>>lane)%2];
      end
    end

    ptr_csa #(
        .Width(LoopWidth),
        .Rows (TotalRows)
    ) u_csa (
        .rows_i (rows),
        .sum_o  (row_sum),
        .carry_o(row_carry)
    );

    assign sum_total_s4[vector] = row_sum + row_carry;
  end

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_compare
    localparam int unsigned CompareRows = (lane > 0) ? lane + 1 : 2;

    for (genvar prefix = 0; prefix < (2 ** lane); prefix++) begin : g_prefix
      localparam int unsigned Vector = prefix + (2 ** lane);

      loop_value_t [CompareRows-1:0] rows;
      loop_value_t                   row_sum;
      loop_value_t                   row_carry;

      always_comb begin
        rows = '0;
        for (int unsigned earlier = 0; earlier <= lane; earlier++) begin
          rows[earlier] = sum_term_s4[lane][earlier][(Vector>>earlier)%2];
        end
      end

      ptr_csa #(
          .Width(LoopWidth),
          .Rows (CompareRows)
      ) u_csa (
          .rows_i (rows),
          .sum_o  (row_sum),
          .carry_o(row_carry)
      );

      assign sum_compare_s4[(2**lane)-1+prefix] = row_sum + row_carry;
    end
  end

  // Corrections for the beat in select
  logic                                                        sum_after_prev_s4;
  logic        [LaneCount-1:0][  LaneCount-1:0]                sum_reuse_s4;
  loop_value_t [LaneCount-1:0][VectorCount-1:0][LaneCount-1:0] sum_correction_s4;

  assign sum_after_prev_s4 = sum_beat_s4.valid && sel_valid_s5
      && (sum_beat_s4.account == sel_account_s5);

  // Reuse of a slot that a select lane wrote last, by a first touch up to each lane
  always_comb begin
    for (int unsigned upto = 0; upto < LaneCount; upto++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sum_reuse_s4[upto][lane] = 1'b0;
        for (int unsigned reader = 0; reader <= upto; reader++) begin
          if (sum_first_touch_s4[reader] && sum_lane_s4[reader].prev1_valid
              && (sum_lane_s4[reader].prev1_lane == LaneIndexWidth'(lane))) begin
            sum_reuse_s4[upto][lane] = sum_after_prev_s4;
          end
        end
      end
    end
  end

  // One correction term per lane of the beat in select, left unsummed for the offsets
  always_comb begin
    for (int unsigned upto = 0; upto < LaneCount; upto++) begin
      for (int unsigned vector = 0; vector < VectorCount; vector++) begin
        vector_t outcome;
        outcome = vector_t'(vector);
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          sum_correction_s4[upto][vector][lane] = (sum_reuse_s4[upto][lane] && outcome[lane]) ?
              loop_value_t'(sel_new_s5[lane]) : '0;
        end
      end
    end
  end

  // A held beat in select leaves its slots as they were, so a reader adds back the old value
  loop_value_t [LaneCount-1:0][LaneCount-1:0] sum_hold_correction_s4;

  always_comb begin
    for (int unsigned upto = 0; upto < LaneCount; upto++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sum_hold_correction_s4[upto][lane] = sum_reuse_s4[upto][lane] ?
            loop_value_t'(sel_before_s5[lane]) : '0;
      end
    end
  end

  // Start headroom when the beat in select belongs to another account
  logic        [HeadroomIndexWidth-1:0] sum_index_s4;
  logic                                 sum_forward_s4;
  logic                                 credit_select;
  logic                                 credit_sum;
  logic                                 credit_store;
  loop_value_t                          sum_head_s4;

  assign sum_index_s4 = HeadroomIndexWidth'(sum_beat_s4.account);
  assign sum_forward_s4 = out_valid_s6 && (out_account_s6 == sum_beat_s4.account);

  // One live copy takes each credit, the select beat first, then the sum beat,
  // then the flops
  assign credit_select = acct_loop_credit_i.valid && sel_valid_s5
      && (acct_loop_credit_i.account == sel_account_s5);
  assign credit_sum = acct_loop_credit_i.valid && !credit_select && sum_beat_s4.valid
      && (acct_loop_credit_i.account == sum_beat_s4.account);
  assign credit_store = acct_loop_credit_i.valid && !credit_select && !credit_sum;

  // Report credits take the same way on their own port
  logic report_select;
  logic report_sum;
  logic report_store;

  assign report_select = acct_loop_report_credit_i.valid && sel_valid_s5
      && (acct_loop_report_credit_i.account == sel_account_s5);
  assign report_sum = acct_loop_report_credit_i.valid && !report_select && sum_beat_s4.valid
      && (acct_loop_report_credit_i.account == sum_beat_s4.account);
  assign report_store = acct_loop_report_credit_i.valid && !report_select && !report_sum;

  assign sum_head_s4 = (sum_forward_s4 ? out_head_s6 : loop_value_t'(headroom_q[sum_index_s4]))
      + (credit_sum ? acct_loop_credit_i.amount : '0)
      + (report_sum ? acct_loop_report_credit_i.amount : '0);

  // Outcome of a lane decided in select, as the quantity checks index it
  function automatic logic [OutcomeWidth-1:0] lane_outcome(input vector_t write,
                                                           input vector_t squash,
                                                           input logic [LaneIndexWidth-1:0] lane);
    lane_vector_t write_lanes;
    lane_vector_t squash_lanes;

    write_lanes  = lane_vector_t'(write);
    squash_lanes = lane_vector_t'(squash);
    if (squash_lanes[lane]) begin
      return OutcomeWidth'(OutcomeSquashed);
    end
    return write_lanes[lane] ? OutcomeWidth'(OutcomeAccepted) : OutcomeWidth'(OutcomeRejected);
  endfunction

  // Quantity checks of the beat two ahead are settled here
  logic [LaneCount-1:0][OutcomeCount-1:0][7:0] sum_reason_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic [OutcomeWidth-1:0] far;
      far = OutcomeWidth'(OutcomeRejected);
      if (sum_lane_s4[lane].quantity_prev2_valid) begin
        far = lane_outcome(out_write_s6, out_squash_s6, sum_lane_s4[lane].quantity_prev2_lane);
      end
      for (int unsigned near = 0; near < OutcomeCount; near++) begin
        if (sum_result_s4[lane].reason != RsnNone) begin
          sum_reason_s4[lane][near] = sum_result_s4[lane].reason;
        end else if (sum_lane_s4[lane].capacity) begin
          sum_reason_s4[lane][near] = RsnCapacity;
        end else begin
          sum_reason_s4[lane][near] = sum_lane_s4[lane].quantity_reason[far][near];
        end
      end
    end
  end

  // Select stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_s5 <= 1'b0;
    end else begin
      sel_valid_s5 <= sum_beat_s4.valid;
    end
  end

  // Select stage data
  always_ff @(posedge clk_i) begin
    if (sum_beat_s4.valid) begin
      sel_first_s5      <= sum_beat_s4.first;
      sel_mode_s5       <= sum_beat_s4.mode;
      sel_account_s5    <= sum_beat_s4.account;
      sel_after_prev_s5 <= sum_after_prev_s4;
      sel_head_s5       <= sum_head_s4;
      sel_compare_s5    <= sum_compare_s4;
      sel_total_s5      <= sum_total_s4;
      sel_touch_s5      <= sum_touch_s4;
      sel_reason_s5     <= sum_reason_s4;
      sel_new_s5        <= sum_new_s4;
      sel_before_s5     <= sum_before_s4;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sel_judge_s5[lane] <= sum_lane_s4[lane].judge;
        sel_quantity_prev1_valid_s5[lane] <= sum_lane_s4[lane].quantity_prev1_valid;
        sel_quantity_prev1_lane_s5[lane] <= sum_lane_s4[lane].quantity_prev1_lane;
      end
    end
  end

  // Squash. A lane rejected by the account unit at select is never judged. Only message-level
  // reasons squash a lane that touches a slot, and they squash every lane of the beat, so such a
  // beat leaves headroom where it found it.
  logic [LaneCount-1:0] sel_live_s5;
  logic                 sel_hold_s5;

  assign sel_live_s5 = sel_judge_s5 & ~acct_loop_squash_s5_i;
  assign sel_hold_s5 = |(acct_loop_squash_s5_i & sel_touch_s5);

  // Lane walk
  logic    [   LaneCount-1:0][7:0] sel_entry_reason_s5;
  logic    [   LaneCount-1:0]      sel_reject_s5;
  vector_t                         sel_write_s5;

  // Every compare is made at once, so the walk below only picks sign bits and the subtracts
  // stay off its chain from lane to lane
  logic    [CompareCount-1:0]      sel_fit_s5;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned prefix = 0; prefix < (2 ** lane); prefix++) begin
        sel_fit_s5[(2**lane)-1+prefix] =
            (sel_start_s5[lane] - sel_compare_s5[(2**lane)-1+prefix]) >= 0;
      end
    end
  end

  always_comb begin
    vector_t write;
    write = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic [7:0] reason;
      logic [OutcomeWidth-1:0] near;
      logic fit;
      int unsigned prefix;
      near = OutcomeWidth'(OutcomeRejected);
      if (sel_quantity_prev1_valid_s5[lane]) begin
        near = lane_outcome(out_write_s6, out_squash_s6, sel_quantity_prev1_lane_s5[lane]);
      end
      reason = sel_reason_s5[lane][near];
      prefix = 0;
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (write[earlier]) begin
          prefix = prefix + (2 ** earlier);
        end
      end
      fit = sel_fit_s5[(2**lane)-1+prefix];
      if (!sel_live_s5[lane]) begin
        reason = RsnNone;
      end else if ((reason == RsnNone) && !fit) begin
        reason = RsnGross;
      end
      sel_entry_reason_s5[lane] = reason;
      sel_reject_s5[lane] = sel_live_s5[lane] && (reason != RsnNone);
      if (acct_loop_squash_s5_i[lane]) begin
        write[lane] = 1'b0;
      end else if (sel_mode_s5 == ModeRejectMessage && sel_touch_s5[lane]) begin
        write[lane] = 1'b1;
      end else begin
        write[lane] = sel_live_s5[lane] && (reason == RsnNone);
      end
    end
    sel_write_s5 = write;
  end

  assign loop_acct_reject_s5_o = sel_reject_s5;

  // Credits taken by the beat in select
  loop_value_t sel_credit_amount_s5;
  loop_value_t sel_report_amount_s5;
  loop_value_t sel_credit_s5;

  assign sel_credit_amount_s5 = credit_select ? acct_loop_credit_i.amount : '0;
  assign sel_report_amount_s5 = report_select ? acct_loop_report_credit_i.amount : '0;
  assign sel_credit_s5 = sel_credit_amount_s5 + sel_report_amount_s5;

  // Offsets ahead of the loop. Everything that does not depend on the start
  // value is reduced to a carry-save pair here: the credits, minus the outcome
  // sum of each vector, and the corrections each lane of the beat behind is
  // owed. The credits are the last rows, because their account compare makes
  // them the latest. The loop then adds one pair to the start value per
  // candidate, with a single carry chain.
  localparam int unsigned HeadRows = 4;
  localparam int unsigned StartRows = LaneCount + 4;
  localparam int unsigned HeldRows = LaneCount + 2;

  loop_value_t [VectorCount-1:0]                  sel_head_sum_s5;
  loop_value_t [VectorCount-1:0]                  sel_head_carry_s5;
  loop_value_t [  LaneCount-1:0][VectorCount-1:0] sel_start_sum_s5;
  loop_value_t [  LaneCount-1:0][VectorCount-1:0] sel_start_carry_s5;
  loop_value_t [  LaneCount-1:0]                  sel_held_sum_s5;
  loop_value_t [  LaneCount-1:0]                  sel_held_carry_s5;

  for (genvar vector = 0; vector < VectorCount; vector++) begin : g_head_offset
    loop_value_t [HeadRows-1:0] rows;

    assign rows = {
      sel_report_amount_s5, sel_credit_amount_s5, LoopWidth'(1), ~sel_total_s5[vector]
    };

    ptr_csa #(
        .Width(LoopWidth),
        .Rows (HeadRows)
    ) u_csa (
        .rows_i (rows),
        .sum_o  (sel_head_sum_s5[vector]),
        .carry_o(sel_head_carry_s5[vector])
    );
  end

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_start_offset
    for (genvar vector = 0; vector < VectorCount; vector++) begin : g_vector
      loop_value_t [StartRows-1:0] rows;

      assign rows = {
        sel_report_amount_s5,
        sel_credit_amount_s5,
        sum_correction_s4[lane][vector],
        LoopWidth'(1),
        ~sel_total_s5[vector]
      };

      ptr_csa #(
          .Width(LoopWidth),
          .Rows (StartRows)
      ) u_csa (
          .rows_i (rows),
          .sum_o  (sel_start_sum_s5[lane][vector]),
          .carry_o(sel_start_carry_s5[lane][vector])
      );
    end

    loop_value_t [HeldRows-1:0] held_rows;

    assign held_rows = {sel_report_amount_s5, sel_credit_amount_s5, sum_hold_correction_s4[lane]};

    ptr_csa #(
        .Width(LoopWidth),
        .Rows (HeldRows)
    ) u_held_csa (
        .rows_i (held_rows),
        .sum_o  (sel_held_sum_s5[lane]),
        .carry_o(sel_held_carry_s5[lane])
    );
  end

  // Candidates, one per decision vector. The hold is folded in ahead of the vector mux, so it
  // stays off the path from the lane walk.
  loop_value_t                                    sel_held_head_s5;
  loop_value_t [  LaneCount-1:0]                  sel_held_start_s5;
  loop_value_t [VectorCount-1:0]                  sel_candidate_s5;
  loop_value_t [  LaneCount-1:0][VectorCount-1:0] sel_candidate_start_s5;

  assign sel_held_head_s5 = sel_plain_start_s5 + sel_credit_amount_s5 + sel_report_amount_s5;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sel_held_start_s5[lane] = sel_plain_start_s5 + sel_held_sum_s5[lane]
          + sel_held_carry_s5[lane];
    end
    for (int unsigned vector = 0; vector < VectorCount; vector++) begin
      sel_candidate_s5[vector] = sel_start_s5[LaneCount-1] + sel_head_sum_s5[vector]
          + sel_head_carry_s5[vector];
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sel_candidate_start_s5[lane][vector] = sel_start_s5[LaneCount-1]
            + sel_start_sum_s5[lane][vector] + sel_start_carry_s5[lane][vector];
      end
      if (sel_hold_s5) begin
        sel_candidate_s5[vector] = sel_held_head_s5;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          sel_candidate_start_s5[lane][vector] = sel_held_start_s5[lane];
        end
      end
    end
  end

  // Slot value each lane leaves behind
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (sel_hold_s5) begin
        sel_after_s5[lane] = sel_before_s5[lane];
      end else if (sel_write_s5[lane]) begin
        sel_after_s5[lane] = sel_new_s5[lane];
      end else begin
        sel_after_s5[lane] = '0;
      end
    end
  end

  loop_value_t                 sel_next_head_s5;
  loop_value_t [LaneCount-1:0] sel_next_start_s5;

  assign sel_next_head_s5 = sel_candidate_s5[sel_write_s5];

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      sel_next_start_s5[lane] = sel_candidate_start_s5[lane][sel_write_s5];
    end
  end

  // Start values of the beat in sum. A beat behind one of its own account
  // starts from our candidates, any other from the stored headroom, so the
  // choice is made ahead of the register and stays out of the loop.
  always_ff @(posedge clk_i) begin
    if (sum_beat_s4.valid) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        sel_start_s5[lane] <= sum_after_prev_s4 ? sel_next_start_s5[lane] : sum_head_s4;
      end
      sel_plain_start_s5 <= sum_after_prev_s4 ? sel_next_head_s5 : sum_head_s4;
    end
  end

  logic sel_doom_s5;
  logic message_doom_q;

  assign sel_doom_s5 = (|sel_reject_s5) || (!sel_first_s5 && message_doom_q);

  // Out stage control and verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_doom_q <= 1'b0;
      out_verdict_s6 <= '0;
    end else begin
      out_verdict_s6.valid <= sel_valid_s5;
      if (sel_valid_s5) begin
        message_doom_q              <= sel_doom_s5;
        out_verdict_s6.first        <= sel_first_s5;
        out_verdict_s6.mode         <= sel_mode_s5;
        out_verdict_s6.account      <= sel_account_s5;
        out_verdict_s6.entry_reject <= sel_reject_s5;
        out_verdict_s6.entry_reason <= sel_entry_reason_s5;
        out_verdict_s6.entry_write  <= sel_write_s5;
        out_verdict_s6.message_doom <= sel_doom_s5;
        out_verdict_s6.headroom     <= HeadroomWidth'(sel_next_head_s5);
      end
    end
  end

  assign out_valid_s6 = out_verdict_s6.valid;
  assign loop_acct_verdict_s6_o = out_verdict_s6;

  // Out stage data
  always_ff @(posedge clk_i) begin
    if (sel_valid_s5) begin
      out_account_s6 <= sel_account_s5;
      out_head_s6    <= sel_next_head_s5;
      out_write_s6 <= sel_write_s5;
      out_squash_s6 <= acct_loop_squash_s5_i;
      out_first_s6 <= sel_first_s5;
      out_charge_start_s6 <= sel_held_head_s5;
      out_after_s6 <= sel_after_s5;
    end
  end

  // Headroom flops take the out stage one edge later, and credits for
  // accounts with nothing in select or sum
  logic [HeadroomIndexWidth-1:0] store_index;
  logic [HeadroomIndexWidth-1:0] credit_index;
  logic signed [HeadroomWidth-1:0] credit_old;
  logic signed [HeadroomWidth-1:0] credit_new;
  logic [HeadroomIndexWidth-1:0] report_index;
  logic signed [HeadroomWidth-1:0] report_old;
  logic signed [HeadroomWidth-1:0] report_new;

  assign store_index = HeadroomIndexWidth'(out_account_s6);
  assign credit_index = HeadroomIndexWidth'(acct_loop_credit_i.account);
  assign credit_old   = (out_valid_s6 && (store_index == credit_index)) ?
      HeadroomWidth'(out_head_s6) : headroom_q[credit_index];
  assign report_index = HeadroomIndexWidth'(acct_loop_report_credit_i.account);
  assign report_old   = (out_valid_s6 && (store_index == report_index)) ?
      HeadroomWidth'(out_head_s6) : headroom_q[report_index];

  // Two stored credits of one account land together
  assign credit_new = credit_old + HeadroomWidth'(acct_loop_credit_i.amount)
      + ((report_store && report_index == credit_index) ?
         HeadroomWidth'(acct_loop_report_credit_i.amount) : '0);
  assign report_new = report_old + HeadroomWidth'(acct_loop_report_credit_i.amount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned account = 0; account < HeadroomDepth; account++) begin
        headroom_q[account] <= '0;
      end
    end else begin
      for (int unsigned account = 0; account < HeadroomDepth; account++) begin
        if (credit_store && (credit_index == HeadroomIndexWidth'(account))) begin
          headroom_q[account] <= credit_new;
        end else if (report_store && (report_index == HeadroomIndexWidth'(account))) begin
          headroom_q[account] <= report_new;
        end else if (out_valid_s6 && (store_index == HeadroomIndexWidth'(account))) begin
          headroom_q[account] <= HeadroomWidth'(out_head_s6);
        end
      end
    end
  end

  // Headroom the message's own entries took, accumulated a cycle after select
  // to keep the adder out of the loop. A restore gives it back as a credit.
  loop_value_t message_charge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_charge_q <= '0;
    end else if (out_valid_s6) begin
      message_charge_q <= (out_first_s6 ? '0 : message_charge_q) + out_charge_start_s6 - out_head_s6;
    end
  end

  assign loop_acct_charge_s7_o = message_charge_q;

  assign loop_acct_peek_headroom_o = headroom_q[HeadroomIndexWidth'(acct_loop_peek_account_i)];

endmodule

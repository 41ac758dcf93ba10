// Assertions for the lane checks
module ptr_lane_chk
  import ptr_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                ing_lane_valid_s1_i,
    input logic         [    LaneWidth-1:0]                    ing_lane_entry_s1_i,
    input logic                                                valid_s2,
    input instr_rec_t                                          ref_lane_instr_s2_i,
    input logic                                                valid_s3,
    input logic                                                instr_error_s3,
    input logic                                                side_error_s3,
    input logic         [              1:0]                    present_s3,
    input logic         [              1:0][NotionalWidth-1:0] notional_sum_s3,
    input logic         [              1:0][NotionalWidth-1:0] notional_carry_s3,
    input logic         [              1:0][NotionalWidth-1:0] notional_s3,
    input logic         [NotionalWidth-1:0]                    max_notional_s3,
    input logic         [              1:0]                    notional_error_s3,
    input lane_result_t                                        lane_acct_result_s4_o
);

  // Inputs known when used
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_lane_valid_s1_i |-> !$isunknown(
      ing_lane_entry_s1_i
  ))
  else $error("lane entry unknown while valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_s2 |-> !$isunknown(
      ref_lane_instr_s2_i
  ))
  else $error("instrument record unknown while valid");

  // Result register
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_s3 |=> !$isunknown(
      lane_acct_result_s4_o
  ))
  else $error("lane result unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_s3 |=> $stable(
      lane_acct_result_s4_o
  ))
  else $error("lane result changed without an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && instr_error_s3 |=> lane_acct_result_s4_o.reason == RsnInstrument)
  else $error("unknown instrument not reported first");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_acct_result_s4_o.reason inside {RsnNone, [RsnInstrument : RsnNotional], RsnSide})
  else $error("lane reason outside the static checks");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && side_error_s3 |-> !(|present_s3))
  else $error("order entry with a bad side byte has a side present");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_acct_result_s4_o.bid_present |-> lane_acct_result_s4_o.bid_notional == '0)
  else $error("absent bid with a notional");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_acct_result_s4_o.ask_present |-> lane_acct_result_s4_o.ask_notional == '0)
  else $error("absent ask with a notional");

  // Carry-save notional, |price| x quantity x multiplier < 2^63
  for (genvar side = 0; side < 2; side++) begin : g_side
    logic [NotionalWidth:0] total;

    assign total = {1'b0, notional_sum_s3[side]} + {1'b0, notional_carry_s3[side]};

    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_s3 |-> !$isunknown(
        total
    ) && total[NotionalWidth:NotionalWidth-1] == '0)
    else $error("notional of side %0d carries past 63 bits", side);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_s3 |-> notional_error_s3[side] ==
        (present_s3[side] && (notional_s3[side] > max_notional_s3)))
    else $error("notional limit check of side %0d disagrees with a plain compare", side);
  end

endmodule

bind ptr_lane ptr_lane_chk u_lane_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ing_lane_valid_s1_i  (ing_lane_valid_s1_i),
    .ing_lane_entry_s1_i  (ing_lane_entry_s1_i),
    .valid_s2             (valid_s2),
    .ref_lane_instr_s2_i  (ref_lane_instr_s2_i),
    .valid_s3             (valid_s3),
    .instr_error_s3       (instr_error_s3),
    .side_error_s3        (side_error_s3),
    .present_s3           (present_s3),
    .notional_sum_s3      (notional_sum_s3),
    .notional_carry_s3    (notional_carry_s3),
    .notional_s3          (notional_s3),
    .max_notional_s3      (max_notional_s3),
    .notional_error_s3    (notional_error_s3),
    .lane_acct_result_s4_o(lane_acct_result_s4_o)
);

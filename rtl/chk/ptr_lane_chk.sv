// Assertions for the lane checks
module ptr_lane_chk
  import ptr_pkg::*;
#(
    parameter int unsigned AgeMarginWidth = MdAgeWidth + 2
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 ing_lane_valid_s1_i,
    input logic         [     LaneWidth-1:0]                    ing_lane_entry_s1_i,
    input logic                                                 valid_s2,
    input instr_rec_t                                           ref_lane_instr_s2_i,
    input md_word_t                                             mdp_lane_word_s2_i,
    input logic         [    MdAgeWidth-1:0]                    mdp_lane_now_s2_i,
    input logic                                                 mdp_lane_saturated_s2_i,
    input logic         [    MdAgeWidth-1:0]                    mdp_lane_max_age_s2_i,
    input logic                                                 valid_s3,
    input logic                                                 instr_error_s3,
    input logic                                                 side_error_s3,
    input logic                                                 restricted_s3,
    input logic                                                 crossed_s3,
    input logic                                                 locked_s3,
    input logic         [               1:0]                    qty_error_s3,
    input logic         [               1:0]                    present_s3,
    input logic         [               1:0][   PriceWidth-1:0] price_s3,
    input logic         [    PriceWidth-1:0]                    reference_s3,
    input logic         [    PriceWidth-1:0]                    band_s3,
    input logic         [               1:0]                    collar_error_s3,
    input logic                                                 md_collar_s3,
    input logic                                                 md_valid_s3,
    input logic         [    MdAgeWidth-1:0]                    md_stamp_s3,
    input logic         [    MdAgeWidth-1:0]                    md_now_s3,
    input logic                                                 md_saturated_s3,
    input logic         [    MdAgeWidth-1:0]                    md_max_age_s3,
    input logic         [AgeMarginWidth-1:0]                    age_margin_s3,
    input logic                                                 md_fresh_s3,
    input logic                                                 reference_error_s3,
    input logic         [               1:0][NotionalWidth-1:0] notional_sum_s3,
    input logic         [               1:0][NotionalWidth-1:0] notional_carry_s3,
    input logic         [               1:0][NotionalWidth-1:0] notional_s3,
    input logic         [ NotionalWidth-1:0]                    max_notional_s3,
    input logic         [               1:0]                    notional_error_s3,
    input lane_result_t                                         lane_acct_result_s4_o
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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s2 && ref_lane_instr_s2_i.md_collar |-> !$isunknown(
      {mdp_lane_word_s2_i, mdp_lane_now_s2_i, mdp_lane_saturated_s2_i, mdp_lane_max_age_s2_i}
  ))
  else $error("market-data word or age terms unknown for a market-data instrument");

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
      lane_acct_result_s4_o.reason inside {
        RsnNone, [RsnInstrument : RsnNotional], RsnSide, RsnReference
      })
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

  // Market-data reference. A word is stamped at or before the beat that sees it, so its age is
  // never negative.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && md_collar_s3 && md_valid_s3 |-> md_now_s3 >= md_stamp_s3)
  else $error("market-data word stamped after the beat that reads it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && md_collar_s3 && md_valid_s3 && md_now_s3 >= md_stamp_s3 |->
      age_margin_s3[AgeMarginWidth-1] == ((md_now_s3 - md_stamp_s3) <= md_max_age_s3))
  else $error("age compare disagrees with a plain compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 |-> md_fresh_s3 == (md_valid_s3 && !md_saturated_s3
      && age_margin_s3[AgeMarginWidth-1]))
  else $error("fresh flag not made of valid, saturation and age");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 |-> reference_error_s3 == (md_collar_s3 && !md_fresh_s3 && (|present_s3)))
  else $error("reference check outside a market-data instrument with a side present");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && reference_error_s3 && !instr_error_s3 && !restricted_s3 && !side_error_s3
      && !crossed_s3 && !locked_s3 && !(|qty_error_s3)
      |=> lane_acct_result_s4_o.reason == RsnReference)
  else $error("stale market-data word not reported after the quantity check");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s3 && !reference_error_s3 |=> lane_acct_result_s4_o.reason != RsnReference)
  else $error("REFERENCE without a stale market-data word");

  // Collar against a plain compare of the whole difference
  for (genvar side = 0; side < 2; side++) begin : g_collar
    longint distance;

    assign distance = longint'(signed'(price_s3[side])) - longint'(signed'(reference_s3));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_s3 |-> collar_error_s3[side] == (present_s3[side]
        && ((distance < 0 ? -distance : distance) > longint'(band_s3))))
    else $error("collar of side %0d disagrees with a plain compare", side);
  end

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
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ing_lane_valid_s1_i    (ing_lane_valid_s1_i),
    .ing_lane_entry_s1_i    (ing_lane_entry_s1_i),
    .valid_s2               (valid_s2),
    .ref_lane_instr_s2_i    (ref_lane_instr_s2_i),
    .mdp_lane_word_s2_i     (mdp_lane_word_s2_i),
    .mdp_lane_now_s2_i      (mdp_lane_now_s2_i),
    .mdp_lane_saturated_s2_i(mdp_lane_saturated_s2_i),
    .mdp_lane_max_age_s2_i  (mdp_lane_max_age_s2_i),
    .valid_s3               (valid_s3),
    .instr_error_s3         (instr_error_s3),
    .side_error_s3          (side_error_s3),
    .restricted_s3          (restricted_s3),
    .crossed_s3             (crossed_s3),
    .locked_s3              (locked_s3),
    .qty_error_s3           (qty_error_s3),
    .present_s3             (present_s3),
    .price_s3               (price_s3),
    .reference_s3           (reference_s3),
    .band_s3                (band_s3),
    .collar_error_s3        (collar_error_s3),
    .md_collar_s3           (md_collar_s3),
    .md_valid_s3            (md_valid_s3),
    .md_stamp_s3            (md_stamp_s3),
    .md_now_s3              (md_now_s3),
    .md_saturated_s3        (md_saturated_s3),
    .md_max_age_s3          (md_max_age_s3),
    .age_margin_s3          (age_margin_s3),
    .md_fresh_s3            (md_fresh_s3),
    .reference_error_s3     (reference_error_s3),
    .notional_sum_s3        (notional_sum_s3),
    .notional_carry_s3      (notional_carry_s3),
    .notional_s3            (notional_s3),
    .max_notional_s3        (max_notional_s3),
    .notional_error_s3      (notional_error_s3),
    .lane_acct_result_s4_o  (lane_acct_result_s4_o)
);

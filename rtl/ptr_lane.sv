// Static checks and notional of one lane
//
// Cycle 1 splits the entry into a bid and an ask side and starts one multiplier per
// side on the signed price x quantity. Cycle 2 brings the instrument record and the
// market-data word, picks the collar reference, finishes the multiply with the contract
// multiplier and runs the quantity and tick checks. Cycle 3 makes the age and collar
// compares and adds up the carry-save notional into its limit compare, then picks the
// first failing check in specification order and registers the result at edge 3.
module ptr_lane
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       ing_lane_valid_s1_i,
    input logic                       ing_lane_is_order_s1_i,
    input logic                       ing_lane_new_order_s1_i,
    input logic       [LaneWidth-1:0] ing_lane_entry_s1_i,
    input instr_rec_t                 ref_lane_instr_s2_i,

    input md_word_t                  mdp_lane_word_s2_i,
    input logic     [MdAgeWidth-1:0] mdp_lane_now_s2_i,
    input logic                      mdp_lane_saturated_s2_i,
    input logic     [MdAgeWidth-1:0] mdp_lane_max_age_s2_i,

    input logic                             csr_lane_reject_locked_i,
    input tick_class_t [TickClassCount-1:0] csr_lane_tick_i,

    output lane_result_t lane_acct_result_s4_o
);

  localparam int unsigned SideCount = 2;
  localparam int unsigned SideBid = 0;
  localparam int unsigned SideAsk = 1;
  // Signed widths of price - reference -/+ band and of now - stamp - max age
  localparam int unsigned BoundWidth = PriceWidth + 2;
  localparam int unsigned AgeMarginWidth = MdAgeWidth + 2;

  typedef struct packed {
    logic present;
    logic signed [PriceWidth-1:0] price;
    logic [QtyWidth-1:0] qty;
  } side_t;

  // Ingest, cycle 1
  quote_entry_t                                 quote_s1;
  // Flags and reserved bytes of an order pass through unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  order_entry_t                                 order_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         order_side_ok_s1;
  logic                                         order_sell_s1;
  logic                                         side_error_s1;
  side_t        [SideCount-1:0]                 side_s1;
  logic         [SideCount-1:0][PriceWidth-1:0] magnitude_s1;
  logic                                         instr_range_error_s1;
  logic                                         crossed_s1;
  logic                                         locked_s1;

  assign quote_s1 = quote_entry_t'(ing_lane_entry_s1_i);
  assign order_s1 = order_entry_t'(ing_lane_entry_s1_i);

  // Side byte, 0 buy and 1 sell. Any other value leaves both sides absent, and only a new order
  // is rejected for it, because a replace with such a byte never matches its order.
  assign order_side_ok_s1 = order_s1.side[7:1] == '0;
  assign order_sell_s1 = order_s1.side[0];
  assign side_error_s1 = ing_lane_is_order_s1_i && ing_lane_new_order_s1_i && !order_side_ok_s1;

  always_comb begin
    if (ing_lane_is_order_s1_i) begin
      side_s1[SideBid].price = order_s1.price;
      side_s1[SideAsk].price = order_s1.price;
      side_s1[SideBid].qty   = (order_side_ok_s1 && !order_sell_s1) ? order_s1.qty : '0;
      side_s1[SideAsk].qty   = (order_side_ok_s1 && order_sell_s1) ? order_s1.qty : '0;
    end else begin
      side_s1[SideBid].price = quote_s1.bid_px;
      side_s1[SideAsk].price = quote_s1.ask_px;
      side_s1[SideBid].qty   = quote_s1.bid_qty;
      side_s1[SideAsk].qty   = quote_s1.ask_qty;
    end
    for (int unsigned side = 0; side < SideCount; side++) begin
      side_s1[side].present = side_s1[side].qty != '0;
      magnitude_s1[side] = side_s1[side].price[PriceWidth-1] ?
          PriceWidth'(-side_s1[side].price) : PriceWidth'(side_s1[side].price);
    end
  end

  // Both formats keep the instrument id in bytes 0 to 3
  assign instr_range_error_s1 = quote_s1.instrument >= InstrumentCount;

  assign crossed_s1 = side_s1[SideBid].present && side_s1[SideAsk].present &&
      (side_s1[SideBid].price > side_s1[SideAsk].price);
  assign locked_s1 = side_s1[SideBid].present && side_s1[SideAsk].present &&
      (side_s1[SideBid].price == side_s1[SideAsk].price) && csr_lane_reject_locked_i;

  // Ingest registers
  logic                                  valid_s2;
  side_t [SideCount-1:0]                 side_s2;
  logic  [SideCount-1:0][PriceWidth-1:0] magnitude_s2;
  logic                                  instr_range_error_s2;
  logic                                  side_error_s2;
  logic                                  crossed_s2;
  logic                                  locked_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= ing_lane_valid_s1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ing_lane_valid_s1_i) begin
      side_s2              <= side_s1;
      magnitude_s2         <= magnitude_s1;
      instr_range_error_s2 <= instr_range_error_s1;
      side_error_s2        <= side_error_s1;
      crossed_s2           <= crossed_s1;
      locked_s2            <= locked_s1;
    end
  end

  // Notional multiply, |price| x quantity x multiplier, one per side
  instr_rec_t                                    instr_s2;
  logic       [SideCount-1:0][NotionalWidth-1:0] notional_sum_s3;
  logic       [SideCount-1:0][NotionalWidth-1:0] notional_carry_s3;

  assign instr_s2 = ref_lane_instr_s2_i;

  for (genvar side = 0; side < SideCount; side++) begin : g_side_mul
    ptr_mul #(
        .AWidth (PriceWidth),
        .BWidth (QtyWidth),
        .CWidth (MultiplierWidth),
        .ASigned(1'b1)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     ({valid_s2, ing_lane_valid_s1_i}),
        .a_i      (side_s1[side].price),
        .b_i      (side_s1[side].qty),
        .c_i      (instr_s2.multiplier),
        .p_sum_o  (notional_sum_s3[side]),
        .p_carry_o(notional_carry_s3[side])
    );
  end

  // Lookup, cycle 2
  tick_class_t                  tick_s2;
  logic        [ SideCount-1:0] qty_error_s2;
  logic        [ SideCount-1:0] tick_error_s2;
  logic signed [PriceWidth-1:0] reference_s2;

  assign tick_s2 = csr_lane_tick_i[instr_s2.tick_class];

  // Collar reference. Only a mux follows the record read here, and both subtracts of the
  // collar wait for cycle 3 beside the age compare.
  assign reference_s2 = instr_s2.md_collar ? mdp_lane_word_s2_i.price : instr_s2.ref_px;

  always_comb begin
    for (int unsigned side = 0; side < SideCount; side++) begin
      logic [ShiftWidth-1:0] shift;
      logic [PriceWidth-1:0] tick_mask;

      qty_error_s2[side] = side_s2[side].present && (side_s2[side].qty > instr_s2.max_qty);

      shift = (magnitude_s2[side] >= tick_s2.threshold) ? tick_s2.high_shift : tick_s2.low_shift;
      tick_mask = ~({PriceWidth{1'b1}} << shift);
      tick_error_s2[side] = side_s2[side].present && ((magnitude_s2[side] & tick_mask) != '0);
    end
  end

  // Lookup registers
  logic                                            valid_s3;
  logic        [    SideCount-1:0]                 present_s3;
  logic        [    SideCount-1:0][PriceWidth-1:0] price_s3;
  logic                                            instr_error_s3;
  logic                                            restricted_s3;
  logic                                            side_error_s3;
  logic                                            crossed_s3;
  logic                                            locked_s3;
  logic        [    SideCount-1:0]                 qty_error_s3;
  logic        [    SideCount-1:0]                 tick_error_s3;
  logic signed [   PriceWidth-1:0]                 reference_s3;
  logic        [   PriceWidth-1:0]                 band_s3;
  logic        [NotionalWidth-1:0]                 max_notional_s3;
  logic                                            md_collar_s3;
  logic                                            md_valid_s3;
  logic        [   MdAgeWidth-1:0]                 md_stamp_s3;
  logic        [   MdAgeWidth-1:0]                 md_now_s3;
  logic                                            md_saturated_s3;
  logic        [   MdAgeWidth-1:0]                 md_max_age_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      for (int unsigned side = 0; side < SideCount; side++) begin
        present_s3[side] <= side_s2[side].present;
        price_s3[side]   <= side_s2[side].price;
      end
      instr_error_s3  <= instr_range_error_s2 || !instr_s2.valid;
      restricted_s3   <= instr_s2.restricted;
      side_error_s3   <= side_error_s2;
      crossed_s3      <= crossed_s2;
      locked_s3       <= locked_s2;
      qty_error_s3    <= qty_error_s2;
      tick_error_s3   <= tick_error_s2;
      reference_s3    <= reference_s2;
      band_s3         <= instr_s2.band;
      max_notional_s3 <= instr_s2.max_notional;
      md_collar_s3    <= instr_s2.md_collar;
      md_valid_s3     <= mdp_lane_word_s2_i.valid;
      md_stamp_s3     <= mdp_lane_word_s2_i.stamp;
      md_now_s3       <= mdp_lane_now_s2_i;
      md_saturated_s3 <= mdp_lane_saturated_s2_i;
      md_max_age_s3   <= mdp_lane_max_age_s2_i;
    end
  end

  // Resolve, cycle 3
  logic    [     SideCount-1:0][NotionalWidth-1:0] notional_s3;
  logic    [AgeMarginWidth-1:0]                    age_margin_s3;
  logic                                            md_fresh_s3;
  logic                                            reference_error_s3;
  logic    [     SideCount-1:0]                    collar_error_s3;
  logic    [     SideCount-1:0]                    notional_error_s3;
  reason_e                                         reason_s3;

  // Age. now - stamp - max_age - 1 is negative exactly when the age is at most the maximum, and
  // the three terms go into one adder.
  assign age_margin_s3 = AgeMarginWidth'(md_now_s3) + ~AgeMarginWidth'(md_stamp_s3)
      + ~AgeMarginWidth'(md_max_age_s3) + AgeMarginWidth'(1);
  assign md_fresh_s3 = md_valid_s3 && !md_saturated_s3 && age_margin_s3[AgeMarginWidth-1];
  assign reference_error_s3 = md_collar_s3 && !md_fresh_s3 && (|present_s3);

  always_comb begin
    for (int unsigned side = 0; side < SideCount; side++) begin
      logic signed [BoundWidth-1:0] price;
      logic signed [BoundWidth-1:0] reference;
      logic signed [BoundWidth-1:0] band;
      logic signed [BoundWidth-1:0] above_band;
      logic signed [BoundWidth-1:0] below_band;
      logic [NotionalWidth:0] over_limit;

      // |price - reference| > band, split into price - reference - band - 1 >= 0 and
      // price - reference + band < 0. Each is one three-term add and a sign bit.
      price = BoundWidth'(signed'(price_s3[side]));
      reference = BoundWidth'(signed'(reference_s3));
      band = signed'(BoundWidth'(band_s3));
      above_band = price - reference - band - BoundWidth'(1);
      below_band = price - reference + band;
      collar_error_s3[side] = present_s3[side]
          && (!above_band[BoundWidth-1] || below_band[BoundWidth-1]);

      // The limit check runs beside the add rather than after it. The notional exceeds
      // the limit exactly when sum + carry + ~limit carries out of the notional width.
      notional_s3[side] = notional_sum_s3[side] + notional_carry_s3[side];
      over_limit = {1'b0, notional_sum_s3[side]} + {1'b0, notional_carry_s3[side]} +
          {1'b0, ~max_notional_s3};
      notional_error_s3[side] = present_s3[side] && over_limit[NotionalWidth];
    end
  end

  always_comb begin
    if (instr_error_s3) begin
      reason_s3 = RsnInstrument;
    end else if (restricted_s3) begin
      reason_s3 = RsnRestricted;
    end else if (side_error_s3) begin
      reason_s3 = RsnSide;
    end else if (crossed_s3) begin
      reason_s3 = RsnCrossed;
    end else if (locked_s3) begin
      reason_s3 = RsnLocked;
    end else if (|qty_error_s3) begin
      reason_s3 = RsnQuantity;
    end else if (reference_error_s3) begin
      reason_s3 = RsnReference;
    end else if (|collar_error_s3) begin
      reason_s3 = RsnCollar;
    end else if (|tick_error_s3) begin
      reason_s3 = RsnTick;
    end else if (|notional_error_s3) begin
      reason_s3 = RsnNotional;
    end else begin
      reason_s3 = RsnNone;
    end
  end

  // Result register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_acct_result_s4_o <= '0;
    end else if (valid_s3) begin
      lane_acct_result_s4_o.reason       <= reason_s3;
      lane_acct_result_s4_o.bid_present  <= present_s3[SideBid];
      lane_acct_result_s4_o.ask_present  <= present_s3[SideAsk];
      lane_acct_result_s4_o.bid_notional <= notional_s3[SideBid];
      lane_acct_result_s4_o.ask_notional <= notional_s3[SideAsk];
    end
  end

endmodule

// Two-stage product |a| * b * c in carry-save form, with c presented one cycle after a and b
//
// Stage 1 registers the carry-save sum of one row of |a| per bit of b. Stage 2 multiplies
// both halves of that sum by c the same way, so a late c only passes AND gates and 3:2
// counters before its register. The product is p_sum_o + p_carry_o, which never carries
// out of ProductWidth, and the user does that add where it can fold a compare into it. A
// signed a enters as a ^ sign plus one more row of sign * b, since |a| = (a ^ sign) + sign.
module ptr_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 16,
    parameter int unsigned CWidth = 16,
    parameter bit ASigned = 1'b0,
    localparam int unsigned ProductWidth = AWidth + BWidth + CWidth
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [             1:0] en_i,
    input  logic [      AWidth-1:0] a_i,
    input  logic [      BWidth-1:0] b_i,
    input  logic [      CWidth-1:0] c_i,
    output logic [ProductWidth-1:0] p_sum_o,
    output logic [ProductWidth-1:0] p_carry_o
);

  // |a| is at most 2^(AWidth-1) when signed, so |a| * b fits one bit less
  localparam int unsigned MagnitudeWidth = ASigned ? AWidth - 1 : AWidth;
  localparam int unsigned PartialWidth = ASigned ? AWidth + BWidth - 1 : AWidth + BWidth;
  localparam int unsigned TotalWidth = PartialWidth + CWidth;
  localparam int unsigned PartialRows = ASigned ? BWidth + 1 : BWidth;
  localparam int unsigned ProductRows = 2 * CWidth;

  // Stage 1 rows, |a| * b
  logic [MagnitudeWidth-1:0]                   inverted;
  logic [   PartialRows-1:0][PartialWidth-1:0] partial_rows;
  logic [  PartialWidth-1:0]                   partial_sum_d;
  logic [  PartialWidth-1:0]                   partial_carry_d;

  if (ASigned) begin : g_signed
    logic sign;

    assign sign = a_i[AWidth-1];
    assign inverted = a_i[MagnitudeWidth-1:0] ^ {MagnitudeWidth{sign}};
    assign partial_rows[BWidth] = sign ? PartialWidth'(b_i) : '0;
  end else begin : g_unsigned
    assign inverted = a_i;
  end

  for (genvar row = 0; row < BWidth; row++) begin : g_partial_row
    assign partial_rows[row] = b_i[row] ? PartialWidth'(inverted) << row : '0;
  end

  ptr_csa #(
      .Width(PartialWidth),
      .Rows (PartialRows)
  ) u_partial_csa (
      .rows_i (partial_rows),
      .sum_o  (partial_sum_d),
      .carry_o(partial_carry_d)
  );

  logic [PartialWidth-1:0] partial_sum_q;
  logic [PartialWidth-1:0] partial_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_sum_q   <= '0;
      partial_carry_q <= '0;
    end else if (en_i[0]) begin
      partial_sum_q   <= partial_sum_d;
      partial_carry_q <= partial_carry_d;
    end
  end

  // Stage 2 rows, (sum + carry) * c
  logic [ProductRows-1:0][TotalWidth-1:0] product_rows;
  logic [ TotalWidth-1:0]                 product_sum_d;
  logic [ TotalWidth-1:0]                 product_carry_d;

  for (genvar row = 0; row < CWidth; row++) begin : g_product_row
    assign product_rows[2*row]   = c_i[row] ? TotalWidth'(partial_sum_q) << row : '0;
    assign product_rows[2*row+1] = c_i[row] ? TotalWidth'(partial_carry_q) << row : '0;
  end

  ptr_csa #(
      .Width(TotalWidth),
      .Rows (ProductRows)
  ) u_product_csa (
      .rows_i (product_rows),
      .sum_o  (product_sum_d),
      .carry_o(product_carry_d)
  );

  logic [TotalWidth-1:0] product_sum_q;
  logic [TotalWidth-1:0] product_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_sum_q   <= '0;
      product_carry_q <= '0;
    end else if (en_i[1]) begin
      product_sum_q   <= product_sum_d;
      product_carry_q <= product_carry_d;
    end
  end

  assign p_sum_o   = ProductWidth'(product_sum_q);
  assign p_carry_o = ProductWidth'(product_carry_q);

endmodule

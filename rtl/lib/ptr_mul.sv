// Two-stage unsigned product a * b * c, with c presented one cycle after a and b
module ptr_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 16,
    parameter int unsigned CWidth = 16,
    localparam int unsigned PartialWidth = AWidth + BWidth,
    localparam int unsigned ProductWidth = PartialWidth + CWidth
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [             1:0] en_i,
    input  logic [      AWidth-1:0] a_i,
    input  logic [      BWidth-1:0] b_i,
    input  logic [      CWidth-1:0] c_i,
    output logic [ProductWidth-1:0] p_o
);

  logic [PartialWidth-1:0] partial_d;
  logic [PartialWidth-1:0] partial_q;
  logic [ProductWidth-1:0] product_d;
  logic [ProductWidth-1:0] product_q;

  // Stage 1, a * b
  assign partial_d = PartialWidth'(a_i) * PartialWidth'(b_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else if (en_i[0]) begin
      partial_q <= partial_d;
    end
  end

  // Stage 2, (a * b) * c
  assign product_d = ProductWidth'(partial_q) * ProductWidth'(c_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else if (en_i[1]) begin
      product_q <= product_d;
    end
  end

  assign p_o = product_q;

endmodule

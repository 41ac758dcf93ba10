// Two-flop synchronizer for a quasi-static or single-bit signal
module ptr_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] sync_first_q;
  logic [Width-1:0] sync_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_first_q  <= ResetValue;
      sync_second_q <= ResetValue;
    end else begin
      sync_first_q  <= data_i;
      sync_second_q <= sync_first_q;
    end
  end

  assign data_o = sync_second_q;

endmodule

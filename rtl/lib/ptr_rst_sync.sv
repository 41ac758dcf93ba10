// Reset synchronizer, asynchronous assert and synchronous release
module ptr_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  logic rst_first_q;
  logic rst_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_first_q  <= 1'b0;
      rst_second_q <= 1'b0;
    end else begin
      rst_first_q  <= 1'b1;
      rst_second_q <= rst_first_q;
    end
  end

  assign rst_sync_no = rst_second_q;

endmodule

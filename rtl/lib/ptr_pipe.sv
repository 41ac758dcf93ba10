// Enabled delay line of Stages registers, reset to zero
module ptr_pipe #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Stages == 0) begin : g_wire
    logic unused_controls;

    assign unused_controls = ^{clk_i, rst_ni, en_i};
    assign data_o = data_i;
  end else begin : g_regs
    logic [Stages-1:0][Width-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else if (en_i) begin
        stage_q[0] <= data_i;
        for (int unsigned stage = 1; stage < Stages; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign data_o = stage_q[Stages-1];
  end

endmodule

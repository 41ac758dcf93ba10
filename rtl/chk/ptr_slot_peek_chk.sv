// Assertions for the host peek of the slot table
module ptr_slot_peek_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic peek_busy_q,
    input logic peek_csr_done_o
);

  // The answer comes within 4 cycles, as a report read is never needed in
  // two cycles in a row, far inside the 64 cycles of the register map
  localparam int unsigned BusyLimit = 4;

  logic [3:0] busy_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles_q <= '0;
    end else begin
      busy_cycles_q <= peek_busy_q ? busy_cycles_q + 1'b1 : '0;
    end
  end

  peek_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(busy_cycles_q) <= BusyLimit);

  peek_done_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peek_csr_done_o |=> !peek_csr_done_o);

endmodule

bind ptr_slot_peek ptr_slot_peek_chk ptr_slot_peek_chk_i (.*);

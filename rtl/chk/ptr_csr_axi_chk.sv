// Assertions for the AXI4-Lite handshakes of the register file
module ptr_csr_axi_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic csr_awready_o,
    input logic csr_wready_o,
    input logic csr_bvalid_o,
    input logic address_held_q,
    input logic data_held_q,
    input logic write_fire
);

  // A lone address or data waits for the other half, never both
  held_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(address_held_q && data_held_q));

  address_ready_or_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(csr_awready_o && address_held_q));

  data_ready_or_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(csr_wready_o && data_held_q));

  held_until_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (address_held_q || data_held_q) && !write_fire |=> address_held_q || data_held_q);

  write_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_fire |=> csr_bvalid_o);

endmodule

bind ptr_csr_axi ptr_csr_axi_chk u_csr_axi_chk (.*);

// Register file, staging registers and the update queue
module ptr_csr
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  logic                         csr_awvalid_i,
  output logic                         csr_awready_o,
  input  logic [CsrAddrWidth-1:0]      csr_awaddr_i,
  input  logic                         csr_wvalid_i,
  output logic                         csr_wready_o,
  input  logic [CsrDataWidth-1:0]      csr_wdata_i,
  input  logic [CsrDataWidth/8-1:0]    csr_wstrb_i,
  output logic                         csr_bvalid_o,
  input  logic                         csr_bready_i,
  output logic [1:0]                   csr_bresp_o,
  input  logic                         csr_arvalid_i,
  output logic                         csr_arready_o,
  input  logic [CsrAddrWidth-1:0]      csr_araddr_i,
  output logic                         csr_rvalid_o,
  input  logic                         csr_rready_i,
  output logic [CsrDataWidth-1:0]      csr_rdata_o,
  output logic [1:0]                   csr_rresp_o,

  input  logic                         top_csr_init_done_i,
  input  logic [StatCount-1:0]         top_csr_stat_i,
  input  logic                         top_csr_kill_pin_i,

  output logic [SessionCount-1:0]      csr_ing_session_enable_o,
  output logic [SessionCount-1:0]      csr_ing_seq_resync_o,
  output logic                         csr_ing_update_valid_o,
  output update_t                      csr_ing_update_o,
  input  logic                         ing_csr_update_pop_i,
  output logic                         csr_lane_reject_locked_o,
  output tick_class_t [TickClassCount-1:0] csr_lane_tick_o
);

endmodule

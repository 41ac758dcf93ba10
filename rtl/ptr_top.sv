// Barometer-PTR pre-trade risk gate, top level
module ptr_top
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Order ingress from the trading engine
  input  logic                          ing_tvalid_i,
  output logic                          ing_tready_o,
  input  logic [DataWidth-1:0]          ing_tdata_i,
  input  logic [KeepWidth-1:0]          ing_tkeep_i,
  input  logic                          ing_tlast_i,

  // Order egress to the TCP engine
  output logic                          egr_tvalid_o,
  input  logic                          egr_tready_i,
  output logic [DataWidth-1:0]          egr_tdata_o,
  output logic [KeepWidth-1:0]          egr_tkeep_o,
  output logic                          egr_tlast_o,
  output logic                          egr_tuser_o,

  // Execution reports from the exchange side
  input  logic                          rpt_tvalid_i,
  output logic                          rpt_tready_o,
  input  logic [ReportWidth-1:0]        rpt_tdata_i,
  input  logic [ReportWidth/8-1:0]      rpt_tkeep_i,
  input  logic                          rpt_tlast_i,

  // Reject notices to the trading engine
  output logic                          ntc_tvalid_o,
  input  logic                          ntc_tready_i,
  output logic [NoticeWidth-1:0]        ntc_tdata_o,
  output logic [NoticeWidth/8-1:0]      ntc_tkeep_o,
  output logic                          ntc_tlast_o,

  // Configuration, AXI4-Lite
  input  logic                          csr_awvalid_i,
  output logic                          csr_awready_o,
  input  logic [CsrAddrWidth-1:0]       csr_awaddr_i,
  input  logic [2:0]                    csr_awprot_i,
  input  logic                          csr_wvalid_i,
  output logic                          csr_wready_o,
  input  logic [CsrDataWidth-1:0]       csr_wdata_i,
  input  logic [CsrDataWidth/8-1:0]     csr_wstrb_i,
  output logic                          csr_bvalid_o,
  input  logic                          csr_bready_i,
  output logic [1:0]                    csr_bresp_o,
  input  logic                          csr_arvalid_i,
  output logic                          csr_arready_o,
  input  logic [CsrAddrWidth-1:0]       csr_araddr_i,
  input  logic [2:0]                    csr_arprot_i,
  output logic                          csr_rvalid_o,
  input  logic                          csr_rready_i,
  output logic [CsrDataWidth-1:0]       csr_rdata_o,
  output logic [1:0]                    csr_rresp_o,

  // Audit records, AXI4 write master
  output logic                          aud_awvalid_o,
  input  logic                          aud_awready_i,
  output logic [AuditAddrWidth-1:0]     aud_awaddr_o,
  output logic [7:0]                    aud_awlen_o,
  output logic [2:0]                    aud_awsize_o,
  output logic [1:0]                    aud_awburst_o,
  output logic [3:0]                    aud_awcache_o,
  output logic [2:0]                    aud_awprot_o,
  output logic                          aud_wvalid_o,
  input  logic                          aud_wready_i,
  output logic [AuditDataWidth-1:0]     aud_wdata_o,
  output logic [AuditDataWidth/8-1:0]   aud_wstrb_o,
  output logic                          aud_wlast_o,
  input  logic                          aud_bvalid_i,
  output logic                          aud_bready_o,
  input  logic [1:0]                    aud_bresp_i,

  // Time of day in nanoseconds, synchronous to clk_i
  input  logic [TimeWidth-1:0]          tod_ns_i,

  // Kill pin, asynchronous, active high
  input  logic                          kill_i
);

endmodule

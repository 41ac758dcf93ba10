// Reset of the netlist from unknown values: every control output must be known
module ptr_gate_reset_tb;
  timeunit 1ps; timeprecision 1ps;

  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int ClockHigh = 1562;
  localparam int ClockLow = 1563;
  localparam int ResetEdges = 16;
  localparam int CheckedEdges = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #ClockLow clk = 1'b1;
    #ClockHigh clk = 1'b0;
  end

  // Ports
  logic                        ing_tready;
  logic                        egr_tvalid;
  logic [       DataWidth-1:0] egr_tdata;
  logic [       KeepWidth-1:0] egr_tkeep;
  logic                        egr_tlast;
  logic                        egr_tuser;
  logic                        rpt_tready;
  logic                        ntc_tvalid;
  logic [     NoticeWidth-1:0] ntc_tdata;
  logic [   NoticeWidth/8-1:0] ntc_tkeep;
  logic                        ntc_tlast;
  logic                        csr_awready;
  logic                        csr_wready;
  logic                        csr_bvalid;
  logic [                 1:0] csr_bresp;
  logic                        csr_arready;
  logic                        csr_rvalid;
  logic [    CsrDataWidth-1:0] csr_rdata;
  logic [                 1:0] csr_rresp;
  logic                        aud_awvalid;
  logic [  AuditAddrWidth-1:0] aud_awaddr;
  logic [                 7:0] aud_awlen;
  logic [                 2:0] aud_awsize;
  logic [                 1:0] aud_awburst;
  logic [                 3:0] aud_awcache;
  logic [                 2:0] aud_awprot;
  logic                        aud_wvalid;
  logic [  AuditDataWidth-1:0] aud_wdata;
  logic [AuditDataWidth/8-1:0] aud_wstrb;
  logic                        aud_wlast;
  logic                        aud_bready;
  logic                        md_tready;

  ptr_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ing_tvalid_i (1'b0),
      .ing_tready_o (ing_tready),
      .ing_tdata_i  ('0),
      .ing_tkeep_i  ('0),
      .ing_tlast_i  (1'b0),
      .egr_tvalid_o (egr_tvalid),
      .egr_tready_i (1'b1),
      .egr_tdata_o  (egr_tdata),
      .egr_tkeep_o  (egr_tkeep),
      .egr_tlast_o  (egr_tlast),
      .egr_tuser_o  (egr_tuser),
      .rpt_tvalid_i (1'b0),
      .rpt_tready_o (rpt_tready),
      .rpt_tdata_i  ('0),
      .rpt_tkeep_i  ('0),
      .rpt_tlast_i  (1'b0),
      .ntc_tvalid_o (ntc_tvalid),
      .ntc_tready_i (1'b1),
      .ntc_tdata_o  (ntc_tdata),
      .ntc_tkeep_o  (ntc_tkeep),
      .ntc_tlast_o  (ntc_tlast),
      .csr_awvalid_i(1'b0),
      .csr_awready_o(csr_awready),
      .csr_awaddr_i ('0),
      .csr_awprot_i ('0),
      .csr_wvalid_i (1'b0),
      .csr_wready_o (csr_wready),
      .csr_wdata_i  ('0),
      .csr_wstrb_i  ('0),
      .csr_bvalid_o (csr_bvalid),
      .csr_bready_i (1'b1),
      .csr_bresp_o  (csr_bresp),
      .csr_arvalid_i(1'b0),
      .csr_arready_o(csr_arready),
      .csr_araddr_i ('0),
      .csr_arprot_i ('0),
      .csr_rvalid_o (csr_rvalid),
      .csr_rready_i (1'b1),
      .csr_rdata_o  (csr_rdata),
      .csr_rresp_o  (csr_rresp),
      .aud_awvalid_o(aud_awvalid),
      .aud_awready_i(1'b1),
      .aud_awaddr_o (aud_awaddr),
      .aud_awlen_o  (aud_awlen),
      .aud_awsize_o (aud_awsize),
      .aud_awburst_o(aud_awburst),
      .aud_awcache_o(aud_awcache),
      .aud_awprot_o (aud_awprot),
      .aud_wvalid_o (aud_wvalid),
      .aud_wready_i (1'b1),
      .aud_wdata_o  (aud_wdata),
      .aud_wstrb_o  (aud_wstrb),
      .aud_wlast_o  (aud_wlast),
      .aud_bvalid_i (1'b0),
      .aud_bready_o (aud_bready),
      .aud_bresp_i  ('0),
      .md_tvalid_i  (1'b0),
      .md_tready_o  (md_tready),
      .md_tdata_i   ('0),
      .tod_ns_i     ('0),
      .kill_i       (1'b0)
  );

  // Control outputs: every valid, ready, last and response
  logic [19:0] controls;

  assign controls = {
    ing_tready,
    egr_tvalid,
    egr_tlast,
    rpt_tready,
    ntc_tvalid,
    ntc_tlast,
    csr_awready,
    csr_wready,
    csr_bvalid,
    csr_bresp,
    csr_arready,
    csr_rvalid,
    csr_rresp,
    aud_awvalid,
    aud_wvalid,
    aud_wlast,
    aud_bready,
    md_tready
  };

  // Data outputs are only read under their valid
  logic unused_outputs;

  assign unused_outputs = ^{egr_tuser, egr_tdata, egr_tkeep, ntc_tdata, ntc_tkeep, csr_rdata, aud_awaddr,
                            aud_awlen, aud_awsize, aud_awburst, aud_awcache, aud_awprot, aud_wdata,
                            aud_wstrb};

  // Reset from the first edge, then the outputs are checked at every edge after the release
  int errors = 0;

  initial begin
    #100 rst_n = 1'b0;
    repeat (ResetEdges) @(posedge clk);
    #100 rst_n = 1'b1;
    for (int edge_index = 0; edge_index < CheckedEdges; edge_index++) begin
      @(posedge clk);
      #100;
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) begin
          $display("edge %0d after the release: control outputs %b", edge_index, controls);
        end
      end
    end
    if (errors != 0) begin
      $fatal(1, "control outputs unknown at %0d edges after reset", errors);
    end
    $display("every control output known at %0d edges after reset", CheckedEdges);
    $display("TEST PASSED");
    $finish;
  end

endmodule

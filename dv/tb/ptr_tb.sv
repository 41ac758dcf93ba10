// Top-level testbench of the risk gate

// Age counter of the market-data table. A test build shortens it to reach saturation.
`ifndef PTR_TB_MD_UNIT_LOG2
`define PTR_TB_MD_UNIT_LOG2 14
`endif
`ifndef PTR_TB_MD_STAMP_LIMIT
`define PTR_TB_MD_STAMP_LIMIT 2147483647
`endif

module ptr_tb;
  timeunit 1ps; timeprecision 1ps;

  import ptr_cfg_pkg::*;
  import ptr_env_pkg::*;

  // 3.125 ns clock
  localparam int ClockHigh = 1562;
  localparam int ClockLow = 1563;
  localparam int ReportErrorLimit = 20;
  localparam int CounterWaitLimit = 256;
  localparam int unsigned MdAgeUnitDefault = 14;
  localparam int unsigned MdUnitLog2 = `PTR_TB_MD_UNIT_LOG2;
  localparam logic [30:0] MdStampLimit = 31'(`PTR_TB_MD_STAMP_LIMIT);

  logic clk;

  ptr_tb_ctrl_if ctrl (.clk(clk));
  ptr_tb_stream_if ing (.clk(clk));
  ptr_tb_stream_if egr (.clk(clk));
  ptr_tb_stream_if ntc (.clk(clk));
  ptr_tb_report_if rpt (.clk(clk));
  ptr_tb_csr_if csr (.clk(clk));
  ptr_tb_audit_if aud (.clk(clk));
  ptr_tb_md_if md (.clk(clk));

  // A netlist has no parameters left, because synthesis fixes them at their defaults
  ptr_top
`ifndef PTR_TB_NETLIST
  #(
      .MdUnitLog2  (MdUnitLog2),
      .MdStampLimit(MdStampLimit)
  )
`endif
  dut (
      .clk_i        (clk),
      .rst_ni       (ctrl.rst_n),
      .ing_tvalid_i (ing.tvalid),
      .ing_tready_o (ing.tready),
      .ing_tdata_i  (ing.tdata),
      .ing_tkeep_i  (ing.tkeep),
      .ing_tlast_i  (ing.tlast),
      .egr_tvalid_o (egr.tvalid),
      .egr_tready_i (egr.tready),
      .egr_tdata_o  (egr.tdata),
      .egr_tkeep_o  (egr.tkeep),
      .egr_tlast_o  (egr.tlast),
      .egr_tuser_o  (egr.tuser),
      .rpt_tvalid_i (rpt.tvalid),
      .rpt_tready_o (rpt.tready),
      .rpt_tdata_i  (rpt.tdata),
      .rpt_tkeep_i  (rpt.tkeep),
      .rpt_tlast_i  (rpt.tlast),
      .ntc_tvalid_o (ntc.tvalid),
      .ntc_tready_i (ntc.tready),
      .ntc_tdata_o  (ntc.tdata),
      .ntc_tkeep_o  (ntc.tkeep),
      .ntc_tlast_o  (ntc.tlast),
      .csr_awvalid_i(csr.awvalid),
      .csr_awready_o(csr.awready),
      .csr_awaddr_i (csr.awaddr),
      .csr_awprot_i (csr.awprot),
      .csr_wvalid_i (csr.wvalid),
      .csr_wready_o (csr.wready),
      .csr_wdata_i  (csr.wdata),
      .csr_wstrb_i  (csr.wstrb),
      .csr_bvalid_o (csr.bvalid),
      .csr_bready_i (csr.bready),
      .csr_bresp_o  (csr.bresp),
      .csr_arvalid_i(csr.arvalid),
      .csr_arready_o(csr.arready),
      .csr_araddr_i (csr.araddr),
      .csr_arprot_i (csr.arprot),
      .csr_rvalid_o (csr.rvalid),
      .csr_rready_i (csr.rready),
      .csr_rdata_o  (csr.rdata),
      .csr_rresp_o  (csr.rresp),
      .aud_awvalid_o(aud.awvalid),
      .aud_awready_i(aud.awready),
      .aud_awaddr_o (aud.awaddr),
      .aud_awlen_o  (aud.awlen),
      .aud_awsize_o (aud.awsize),
      .aud_awburst_o(aud.awburst),
      .aud_awcache_o(aud.awcache),
      .aud_awprot_o (aud.awprot),
      .aud_wvalid_o (aud.wvalid),
      .aud_wready_i (aud.wready),
      .aud_wdata_o  (aud.wdata),
      .aud_wstrb_o  (aud.wstrb),
      .aud_wlast_o  (aud.wlast),
      .aud_bvalid_i (aud.bvalid),
      .aud_bready_o (aud.bready),
      .aud_bresp_i  (aud.bresp),
      .md_tvalid_i  (md.tvalid),
      .md_tready_o  (md.tready),
      .md_tdata_i   (md.tdata),
      .tod_ns_i     (ctrl.tod_ns),
      .kill_i       (ctrl.kill)
  );

  ptr_model_pkg::ptr_model model;
  ptr_scoreboard_pkg::ptr_scoreboard scoreboard;
  ptr_env env;

  initial begin
    clk = 1'b0;
    forever begin
      #(ClockLow) clk = 1'b1;
      #(ClockHigh) clk = 1'b0;
    end
  end

  // Expected AXI4-Lite responses
  typedef struct {
    bit        known;
    bit        later;
    longint    edge_taken;
    bit [11:0] addr;
    bit [31:0] data;
    bit [31:0] mask;
    bit [1:0]  resp;
  } csr_expect_t;

  csr_expect_t read_expect[$];
  bit [1:0] write_expect[$];
  longint e;
  int quiet_edges;
  int quiet_reports;
  int x_reports;
  int ready_reports;
  int md_ready_reports;
  bit report_taken_before;

  function automatic bit is_high(logic value);
    return value === 1'b1;
  endfunction

  // Per-edge sampling, in the order the model expects. The process is testbench code and uses
  // blocking assignments so that each call sees the effects of the one before.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    automatic bit rst_n = is_high(ctrl.rst_n);
    automatic bit aw_hs = is_high(csr.awvalid) && is_high(csr.awready);
    automatic bit w_hs = is_high(csr.wvalid) && is_high(csr.wready);
    automatic bit ar_hs = is_high(csr.arvalid) && is_high(csr.arready);
    automatic bit ing_hs = is_high(ing.tvalid) && is_high(ing.tready);
    automatic bit rpt_hs = is_high(rpt.tvalid) && is_high(rpt.tready);
    automatic bit md_hs = is_high(md.tvalid) && is_high(md.tready);
    e++;
    ctrl.edge_count = e;

    if (!rst_n) model.reset();
    model.tick(e, is_high(ing.tready));
    model.kill_pin(e, is_high(ctrl.kill));
    model.time_of_day(e, ctrl.tod_ns);

    // Market-data records reach the table before any later edge is judged, and md_tready_o
    // follows the reset and the clears exactly. Before the testbench first drives rst_ni the
    // block's state is its random start, so the ready is judged from then on.
    model.md_port(e, md_hs, 1'b1, md.tdata);
    if (ctrl.rst_driven && model.md_ready_known()
        && is_high(md.tready) != model.md_ready_expected(e)) begin
      env.test_errors++;
      if (md_ready_reports++ < ReportErrorLimit)
        $error("md_tready_o is %0b at edge %0d, expected %0b", is_high(md.tready), e,
               model.md_ready_expected(e));
    end

    if (ar_hs) begin
      csr_expect_t expect_read;
      expect_read.addr = csr.araddr;
      expect_read.edge_taken = e;
      expect_read.known =
          model.csr_read(e, csr.araddr, expect_read.data, expect_read.mask, expect_read.resp);
      expect_read.later = model.read_taken(e, csr.araddr);
      read_expect.push_back(expect_read);
    end

    if (aw_hs != w_hs) begin
      env.csr_errors++;
      $error("AXI4-Lite write address and data taken at different edges (edge %0d)", e);
    end
    if (aw_hs && w_hs) write_expect.push_back(model.csr_write(e, csr.awaddr, csr.wdata));
    model.audit_port(e, is_high(aud.awvalid), is_high(aud.awready), aud.awaddr, aud.awlen,
                     is_high(aud.wvalid), is_high(aud.wready), is_high(aud.bvalid),
                     is_high(aud.bready), aud.bresp);

    if (ing_hs) model.ingress(e, ing.tdata, ing.tkeep, ing.tlast, ctrl.tod_ns);
    if (rpt_hs) model.report(e, rpt.tdata, rpt.tkeep, rpt.tlast);

    // Report ready by the rule of the build, once init has ended
    if (rst_n && quiet_edges == 0 && model.init_seen &&
        is_high(rpt.tready) != model.report_ready_expected(report_taken_before)) begin
      env.test_errors++;
      if (ready_reports++ < ReportErrorLimit)
        $error("rpt_tready_o is %0b at edge %0d, expected %0b", is_high(rpt.tready), e,
               model.report_ready_expected(report_taken_before));
    end
    report_taken_before = rpt_hs;

    scoreboard.ingress_edge(e, is_high(ing.tvalid), is_high(ing.tready));
    scoreboard.egress_edge(e, is_high(egr.tvalid), is_high(egr.tready), egr.tdata, egr.tkeep,
                           is_high(egr.tlast), is_high(egr.tuser));
    scoreboard.notice_edge(e, is_high(ntc.tvalid), is_high(ntc.tready), ntc.tdata, ntc.tkeep,
                           is_high(ntc.tlast));
    scoreboard.ready_edge(e, is_high(ing.tready));

    // Responses against the model
    if (is_high(csr.bvalid) && is_high(csr.bready)) begin
      if (write_expect.size() == 0) begin
        env.csr_errors++;
        $error("write response without a write at edge %0d", e);
      end else begin
        automatic bit [1:0] want = write_expect.pop_front();
        if (csr.bresp !== want) begin
          env.csr_errors++;
          $error("bresp %0d, expected %0d at edge %0d", csr.bresp, want, e);
        end
      end
    end
    if (is_high(csr.rvalid) && is_high(csr.rready)) begin
      if (read_expect.size() == 0) begin
        env.csr_errors++;
        $error("read response without a read at edge %0d", e);
      end else begin
        automatic csr_expect_t want = read_expect.pop_front();
        if (want.addr == RegPeekStatus && csr.rresp == 2'b00)
          model.peek_status_seen(want.edge_taken, csr.rdata[0]);
        if (want.later) model.read_returned(want.edge_taken, want.addr, csr.rdata, csr.rresp);
        if (want.known && (csr.rresp !== want.resp ||
                           (csr.rdata & want.mask) !== (want.data & want.mask))) begin
          env.csr_errors++;
          $error("read of 0x%03h taken at edge %0d returned 0x%08h resp %0d, expected 0x%08h mask 0x%08h resp %0d",
                 want.addr, want.edge_taken, csr.rdata, csr.rresp, want.data, want.mask, want.resp);
        end
      end
    end

    env.sample(e, rst_n, is_high(ing.tvalid), is_high(ing.tready), ing.tdata, is_high(ing.tlast),
               is_high(egr.tvalid), is_high(egr.tready), egr.tdata, is_high(egr.tlast));

    // Outputs quiet while the internal reset is asserted, through the second edge after release.
    // Before the testbench first drives rst_ni both it and the block hold their random start.
    if (!rst_n && ctrl.rst_driven) quiet_edges = 2;
    if ((!rst_n && ctrl.rst_driven) || quiet_edges > 0) begin
      if ({ing.tready, rpt.tready, md.tready, csr.awready, csr.wready, csr.arready, egr.tvalid,
           ntc.tvalid, aud.awvalid, aud.wvalid, csr.bvalid, csr.rvalid} !== '0) begin
        env.test_errors++;
        if (quiet_reports++ < ReportErrorLimit)
          $error("a valid or ready output is not low during reset at edge %0d", e);
      end
      if (rst_n) quiet_edges--;
    end
    if (rst_n) begin
      if ($isunknown(
              {
                ing.tready,
                rpt.tready,
                md.tready,
                csr.awready,
                csr.wready,
                csr.arready,
                egr.tvalid,
                ntc.tvalid,
                aud.awvalid,
                aud.wvalid,
                csr.bvalid,
                csr.rvalid
              }
          )) begin
        env.test_errors++;
        if (x_reports++ < ReportErrorLimit)
          $error("a valid or ready output is unknown at edge %0d", e);
      end
    end
    if (!rst_n) begin
      read_expect.delete();
      write_expect.delete();
    end
  end
  /* verilator lint_on BLKSEQ */

  // Entry counters once the traffic has drained
  task automatic check_entry_counters();
    bit [11:0] addresses[4] = '{RegEntryIn, RegEntryRejected, RegReportsIn, RegReportsUnknown};
    string names[4] = '{"ENTRY_IN", "ENTRY_REJECTED", "REPORTS_IN", "REPORTS_UNKNOWN"};
    int waited = 0;
    while (!model.counters_quiet(e) && waited < CounterWaitLimit) begin
      @(posedge clk);
      waited++;
    end
    if (!model.counters_quiet(e)) begin
      env.test_errors++;
      $error("entry counters not checked: %0d egress and %0d notice beats still expected",
             model.egress_q.size(), model.notice_q.size());
      return;
    end
    foreach (addresses[i]) begin
      bit [31:0] value;
      bit [31:0] want;
      bit [31:0] mask;
      bit [ 1:0] resp;
      bit [ 1:0] resp_seen;
      void'(model.csr_read(e, addresses[i], want, mask, resp));
      env.host.reg_read(addresses[i], value, resp_seen);
      if (resp_seen != resp || (value & mask) !== (want & mask)) begin
        env.test_errors++;
        $error("%s reads %0d resp %0d, the model counts %0d", names[i], value, resp_seen, want);
      end else begin
        $display("%s %0d as the model counts", names[i], value);
      end
    end
  endtask

  // Cycle watchdog
  initial begin
    wait (env != null);
    forever begin
      @(posedge clk);
      if (e > env.watchdog) $fatal(1, "watchdog: the test ran past edge %0d", env.watchdog);
    end
  end

  initial begin
    string name;
    e = -1;
    ctrl.rst_n = 1'b1;
    ctrl.kill = 1'b0;
    ctrl.edge_count = 0;
    rpt.tvalid = 1'b0;
    md.tvalid = 1'b0;
    md_ready_reports = 0;
    model = new();
    model.md_counter(MdUnitLog2, longint'(MdStampLimit));
    scoreboard = new(model);
    env = new(ctrl, ing, egr, ntc, rpt, csr, aud, md);
    env.model = model;
    env.md_unit_log2 = MdUnitLog2;
    env.md_stamp_limit = longint'(MdStampLimit);
    env.host.idle_bus();
    #100 ctrl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no test named, use +TEST=<name>");
    $display("test %s in the %s build", name, BuildName);
`ifdef PTR_TB_NETLIST
    if (MdUnitLog2 != MdAgeUnitDefault || MdStampLimit != '1)
      $fatal(1, "a netlist keeps the default market-data age counter");
`endif
    if (MdUnitLog2 != MdAgeUnitDefault || MdStampLimit != '1)
      $display("market-data age unit of %0d cycles, saturating at %0d", 1 << MdUnitLog2,
               MdStampLimit);

    fork
      env.engine.run(ctrl);
      env.egress.run();
      env.notices.run();
      env.exchange.run();
      env.dma.run();
      env.clock.run();
      env.md.run();
    join_none

    ptr_tests_pkg::run_test(name, env);
    env.drain();
    env.check_exposure(env.exposure_account_limit);
    check_entry_counters();
    env.wait_reads();

    scoreboard.final_check();
    env.report_figures();
    if (env.dma.errors != 0) env.test_errors++;
    if (env.md.errors != 0) env.test_errors++;
    if (env.l_wrong != 0 || env.m_wrong != 0) env.test_errors++;
    if (scoreboard.errors != 0 || env.test_errors != 0 || env.csr_errors != 0)
      $fatal(
          1,
          "test %s failed: %0d scoreboard, %0d test and %0d register errors",
          name,
          scoreboard.errors,
          env.test_errors,
          env.csr_errors
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Port protocol and top-level invariants
module ptr_top_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_n,
    input logic top_init_done,
    input logic dec_ing_hold,
    input logic ref_ing_update_ready,
    input logic acct_ing_update_ready,
    input logic slot_ing_update_ready,
    input update_kind_e ing_update_kind_s1,

    input logic                 ing_tvalid_i,
    input logic                 ing_tready_o,
    input logic [DataWidth-1:0] ing_tdata_i,
    input logic [KeepWidth-1:0] ing_tkeep_i,
    input logic                 ing_tlast_i,

    input logic                 egr_tvalid_o,
    input logic                 egr_tready_i,
    input logic [DataWidth-1:0] egr_tdata_o,
    input logic [KeepWidth-1:0] egr_tkeep_o,
    input logic                 egr_tlast_o,
    input logic                 egr_tuser_o,

    input logic                     rpt_tvalid_i,
    input logic                     rpt_tready_o,
    input logic [  ReportWidth-1:0] rpt_tdata_i,
    input logic [ReportWidth/8-1:0] rpt_tkeep_i,
    input logic                     rpt_tlast_i,

    input logic                     ntc_tvalid_o,
    input logic                     ntc_tready_i,
    input logic [  NoticeWidth-1:0] ntc_tdata_o,
    input logic [NoticeWidth/8-1:0] ntc_tkeep_o,
    input logic                     ntc_tlast_o,

    input logic                      csr_awvalid_i,
    input logic                      csr_awready_o,
    input logic [  CsrAddrWidth-1:0] csr_awaddr_i,
    input logic [               2:0] csr_awprot_i,
    input logic                      csr_wvalid_i,
    input logic                      csr_wready_o,
    input logic [  CsrDataWidth-1:0] csr_wdata_i,
    input logic [CsrDataWidth/8-1:0] csr_wstrb_i,
    input logic                      csr_bvalid_o,
    input logic                      csr_bready_i,
    input logic [               1:0] csr_bresp_o,
    input logic                      csr_arvalid_i,
    input logic                      csr_arready_o,
    input logic [  CsrAddrWidth-1:0] csr_araddr_i,
    input logic [               2:0] csr_arprot_i,
    input logic                      csr_rvalid_o,
    input logic                      csr_rready_i,
    input logic [  CsrDataWidth-1:0] csr_rdata_o,
    input logic [               1:0] csr_rresp_o,

    input logic                        aud_awvalid_o,
    input logic                        aud_awready_i,
    input logic [  AuditAddrWidth-1:0] aud_awaddr_o,
    input logic [                 7:0] aud_awlen_o,
    input logic [                 2:0] aud_awsize_o,
    input logic [                 1:0] aud_awburst_o,
    input logic [                 3:0] aud_awcache_o,
    input logic [                 2:0] aud_awprot_o,
    input logic                        aud_wvalid_o,
    input logic                        aud_wready_i,
    input logic [  AuditDataWidth-1:0] aud_wdata_o,
    input logic [AuditDataWidth/8-1:0] aud_wstrb_o,
    input logic                        aud_wlast_o,
    input logic                        aud_bvalid_i,
    input logic                        aud_bready_o,
    input logic [                 1:0] aud_bresp_i,

    input logic md_tready_o
);

  // Reset, every output valid and ready low while the internal reset is asserted. The first edge
  // of a simulation sees the random start, before rst_ni has acted on any flop, so it is not
  // judged. The flag needs a known start of its own, which only an initializer gives.
  /* verilator lint_off PROCASSINIT */
  bit started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  reset_quiet_a :
  assert property (@(posedge clk_i) started && !rst_n |-> !egr_tvalid_o && !ntc_tvalid_o && !aud_awvalid_o
      && !aud_wvalid_o && !csr_bvalid_o && !csr_rvalid_o && !ing_tready_o && !rpt_tready_o
      && !csr_awready_o && !csr_wready_o && !csr_arready_o && !md_tready_o);

  reset_bready_a :
  assert property (@(posedge clk_i) started |-> aud_bready_o == rst_n);

  // Order ingress
  ing_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ing_tvalid_i && !ing_tready_o |=> ing_tvalid_i);

  ing_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ing_tvalid_i && !ing_tready_o |=> $stable(
      {ing_tdata_i, ing_tkeep_i, ing_tlast_i}
  ));

  // Order egress
  egr_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) egr_tvalid_o && !egr_tready_i |=> egr_tvalid_o);

  egr_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) egr_tvalid_o && !egr_tready_i |=> $stable(
      {egr_tdata_o, egr_tkeep_o, egr_tlast_o, egr_tuser_o}
  ));

  egr_user_with_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) egr_tvalid_o && egr_tuser_o |-> egr_tlast_o);

  // Sent beats keep the framing rule, only an aborting beat may break it
  egr_keep_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      egr_tvalid_o && !egr_tlast_o |-> egr_tkeep_o == '1);

  egr_keep_low_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      egr_tvalid_o && !egr_tuser_o |-> egr_tkeep_o[0] && ((egr_tkeep_o & (egr_tkeep_o + 1'b1)) == '0));

  // Execution reports
  rpt_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rpt_tvalid_i && !rpt_tready_o |=> rpt_tvalid_i);

  rpt_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rpt_tvalid_i && !rpt_tready_o |=> $stable(
      {rpt_tdata_i, rpt_tkeep_i, rpt_tlast_i}
  ));

  // Reject notices
  ntc_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ntc_tvalid_o && !ntc_tready_i |=> ntc_tvalid_o);

  ntc_payload_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ntc_tvalid_o && !ntc_tready_i |=> $stable(
      {ntc_tdata_o, ntc_tkeep_o, ntc_tlast_o}
  ));

  ntc_keep_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ntc_tvalid_o && !ntc_tlast_o |-> ntc_tkeep_o == '1);

  ntc_keep_low_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ntc_tvalid_o |-> ntc_tkeep_o[0] && ((ntc_tkeep_o & (ntc_tkeep_o + 1'b1)) == '0));

  // Configuration, AXI4-Lite
  csr_aw_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      csr_awvalid_i && !csr_awready_o |=> csr_awvalid_i && $stable(
      {csr_awaddr_i, csr_awprot_i}
  ));

  csr_w_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      csr_wvalid_i && !csr_wready_o |=> csr_wvalid_i && $stable(
      {csr_wdata_i, csr_wstrb_i}
  ));

  csr_b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      csr_bvalid_o && !csr_bready_i |=> csr_bvalid_o && $stable(
      csr_bresp_o
  ));

  csr_ar_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      csr_arvalid_i && !csr_arready_o |=> csr_arvalid_i && $stable(
      {csr_araddr_i, csr_arprot_i}
  ));

  csr_r_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      csr_rvalid_o && !csr_rready_i |=> csr_rvalid_o && $stable(
      {csr_rdata_o, csr_rresp_o}
  ));

  // Audit records, AXI4 write master
  aud_aw_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      aud_awvalid_o && !aud_awready_i |=> aud_awvalid_o && $stable(
      {aud_awaddr_o, aud_awlen_o, aud_awsize_o, aud_awburst_o, aud_awcache_o, aud_awprot_o}
  ));

  aud_incr_bursts_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      aud_awvalid_o |-> aud_awburst_o == 2'b01 && aud_awsize_o == 3'd4);

  aud_w_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      aud_wvalid_o && !aud_wready_i |=> aud_wvalid_o && $stable(
      {aud_wdata_o, aud_wstrb_o, aud_wlast_o}
  ));

  aud_b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      aud_bvalid_i && !aud_bready_o |=> aud_bvalid_i && $stable(
      aud_bresp_i
  ));

  // Market-data ready, low only in a sweep. A clear in the update stage at edge e + 1 was applied
  // at e and may hold the ready low up to edge e + 129. The reset sweep ends one edge earlier,
  // at r + 128, so both start the window at its full length.
  localparam int unsigned SweepWidth = $clog2(MdSweepCycles + 1);

  logic [SweepWidth-1:0] md_sweep_left_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      md_sweep_left_q <= SweepWidth'(MdSweepCycles);
    end else if (ing_update_kind_s1 == UpdMdClear) begin
      md_sweep_left_q <= SweepWidth'(MdSweepCycles);
    end else if (md_sweep_left_q != '0) begin
      md_sweep_left_q <= md_sweep_left_q - SweepWidth'(1);
    end
  end

  md_ready_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(md_tready_o));

  md_ready_only_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !md_tready_o |-> md_sweep_left_q != '0);

  // Ingress ready follows init and the decision hold
  ing_ready_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ing_tready_o |-> top_init_done);

  // The hold gives the counts after an edge, so it closes the ready of the next cycle
  ing_ready_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) dec_ing_hold |=> !ing_tready_o);

  rpt_ready_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rpt_tready_o |-> top_init_done);

  // Updates apply exactly at their markers, so once init is done no table may refuse one. The
  // account unit's pending store is the only one that could, and its depth is what keeps it from
  // ever filling at the register file's commit rate.
  update_ready_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      top_init_done |-> ref_ing_update_ready && acct_ing_update_ready && slot_ing_update_ready);

endmodule

bind ptr_top ptr_top_chk u_ptr_top_chk (
    .clk_i        (clk_i),
    .rst_n        (rst_n),
    .top_init_done(top_init_done),
    .dec_ing_hold (dec_ing_hold),
    .ref_ing_update_ready (ref_ing_update_ready),
    .acct_ing_update_ready(acct_ing_update_ready),
    .slot_ing_update_ready(slot_ing_update_ready),
    .ing_update_kind_s1   (ing_update_s1.kind),
    .ing_tvalid_i (ing_tvalid_i),
    .ing_tready_o (ing_tready_o),
    .ing_tdata_i  (ing_tdata_i),
    .ing_tkeep_i  (ing_tkeep_i),
    .ing_tlast_i  (ing_tlast_i),
    .egr_tvalid_o (egr_tvalid_o),
    .egr_tready_i (egr_tready_i),
    .egr_tdata_o  (egr_tdata_o),
    .egr_tkeep_o  (egr_tkeep_o),
    .egr_tlast_o  (egr_tlast_o),
    .egr_tuser_o  (egr_tuser_o),
    .rpt_tvalid_i (rpt_tvalid_i),
    .rpt_tready_o (rpt_tready_o),
    .rpt_tdata_i  (rpt_tdata_i),
    .rpt_tkeep_i  (rpt_tkeep_i),
    .rpt_tlast_i  (rpt_tlast_i),
    .ntc_tvalid_o (ntc_tvalid_o),
    .ntc_tready_i (ntc_tready_i),
    .ntc_tdata_o  (ntc_tdata_o),
    .ntc_tkeep_o  (ntc_tkeep_o),
    .ntc_tlast_o  (ntc_tlast_o),
    .csr_awvalid_i(csr_awvalid_i),
    .csr_awready_o(csr_awready_o),
    .csr_awaddr_i (csr_awaddr_i),
    .csr_awprot_i (csr_awprot_i),
    .csr_wvalid_i (csr_wvalid_i),
    .csr_wready_o (csr_wready_o),
    .csr_wdata_i  (csr_wdata_i),
    .csr_wstrb_i  (csr_wstrb_i),
    .csr_bvalid_o (csr_bvalid_o),
    .csr_bready_i (csr_bready_i),
    .csr_bresp_o  (csr_bresp_o),
    .csr_arvalid_i(csr_arvalid_i),
    .csr_arready_o(csr_arready_o),
    .csr_araddr_i (csr_araddr_i),
    .csr_arprot_i (csr_arprot_i),
    .csr_rvalid_o (csr_rvalid_o),
    .csr_rready_i (csr_rready_i),
    .csr_rdata_o  (csr_rdata_o),
    .csr_rresp_o  (csr_rresp_o),
    .aud_awvalid_o(aud_awvalid_o),
    .aud_awready_i(aud_awready_i),
    .aud_awaddr_o (aud_awaddr_o),
    .aud_awlen_o  (aud_awlen_o),
    .aud_awsize_o (aud_awsize_o),
    .aud_awburst_o(aud_awburst_o),
    .aud_awcache_o(aud_awcache_o),
    .aud_awprot_o (aud_awprot_o),
    .aud_wvalid_o (aud_wvalid_o),
    .aud_wready_i (aud_wready_i),
    .aud_wdata_o  (aud_wdata_o),
    .aud_wstrb_o  (aud_wstrb_o),
    .aud_wlast_o  (aud_wlast_o),
    .aud_bvalid_i (aud_bvalid_i),
    .aud_bready_o (aud_bready_o),
    .aud_bresp_i  (aud_bresp_i),
    .md_tready_o  (md_tready_o)
);

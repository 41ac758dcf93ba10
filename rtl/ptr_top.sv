// Barometer-PTR pre-trade risk gate, top level
module ptr_top
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    // Market-data age unit and saturation value. Every build keeps the defaults; the
    // testbench shortens them to reach saturation.
    parameter int unsigned                  MdUnitLog2   = MdAgeUnitLog2,
    parameter logic        [MdAgeWidth-1:0] MdStampLimit = MdAgeLimit
) (
    input logic clk_i,
    input logic rst_ni,

    // Order ingress from the trading engine
    input  logic                 ing_tvalid_i,
    output logic                 ing_tready_o,
    input  logic [DataWidth-1:0] ing_tdata_i,
    input  logic [KeepWidth-1:0] ing_tkeep_i,
    input  logic                 ing_tlast_i,

    // Order egress to the TCP engine
    output logic                 egr_tvalid_o,
    input  logic                 egr_tready_i,
    output logic [DataWidth-1:0] egr_tdata_o,
    output logic [KeepWidth-1:0] egr_tkeep_o,
    output logic                 egr_tlast_o,
    output logic                 egr_tuser_o,

    // Execution reports from the exchange side
    input  logic                     rpt_tvalid_i,
    output logic                     rpt_tready_o,
    input  logic [  ReportWidth-1:0] rpt_tdata_i,
    input  logic [ReportWidth/8-1:0] rpt_tkeep_i,
    input  logic                     rpt_tlast_i,

    // Reject notices to the trading engine
    output logic                     ntc_tvalid_o,
    input  logic                     ntc_tready_i,
    output logic [  NoticeWidth-1:0] ntc_tdata_o,
    output logic [NoticeWidth/8-1:0] ntc_tkeep_o,
    output logic                     ntc_tlast_o,

    // Configuration, AXI4-Lite
    input  logic                      csr_awvalid_i,
    output logic                      csr_awready_o,
    input  logic [  CsrAddrWidth-1:0] csr_awaddr_i,
    input  logic [               2:0] csr_awprot_i,
    input  logic                      csr_wvalid_i,
    output logic                      csr_wready_o,
    input  logic [  CsrDataWidth-1:0] csr_wdata_i,
    input  logic [CsrDataWidth/8-1:0] csr_wstrb_i,
    output logic                      csr_bvalid_o,
    input  logic                      csr_bready_i,
    output logic [               1:0] csr_bresp_o,
    input  logic                      csr_arvalid_i,
    output logic                      csr_arready_o,
    input  logic [  CsrAddrWidth-1:0] csr_araddr_i,
    input  logic [               2:0] csr_arprot_i,
    output logic                      csr_rvalid_o,
    input  logic                      csr_rready_i,
    output logic [  CsrDataWidth-1:0] csr_rdata_o,
    output logic [               1:0] csr_rresp_o,

    // Audit records, AXI4 write master
    output logic                        aud_awvalid_o,
    input  logic                        aud_awready_i,
    output logic [  AuditAddrWidth-1:0] aud_awaddr_o,
    output logic [                 7:0] aud_awlen_o,
    output logic [                 2:0] aud_awsize_o,
    output logic [                 1:0] aud_awburst_o,
    output logic [                 3:0] aud_awcache_o,
    output logic [                 2:0] aud_awprot_o,
    output logic                        aud_wvalid_o,
    input  logic                        aud_wready_i,
    output logic [  AuditDataWidth-1:0] aud_wdata_o,
    output logic [AuditDataWidth/8-1:0] aud_wstrb_o,
    output logic                        aud_wlast_o,
    input  logic                        aud_bvalid_i,
    output logic                        aud_bready_o,
    input  logic [                 1:0] aud_bresp_i,

    // Market-data records
    input  logic                   md_tvalid_i,
    output logic                   md_tready_o,
    input  logic [MdDataWidth-1:0] md_tdata_i,

    // Time of day in nanoseconds, synchronous to clk_i
    input logic [TimeWidth-1:0] tod_ns_i,

    // Kill pin, asynchronous, active high
    input logic kill_i
);

  // Reset and kill pin
  logic rst_n;
  logic kill_sync;

  ptr_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Audit write responses are taken exactly while the internal reset is not asserted. The port
  // comes straight from the synchronizer flop, since a second synchronizer could release a
  // cycle apart from it.
  assign aud_bready_o = rst_n;

  ptr_sync u_kill_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(kill_i),
      .data_o(kill_sync)
  );

  // Unit interconnect
  beat_t ing_beat_s1;
  beat_t top_beat_s4;
  beat_t top_beat_s5;
  beat_t top_beat_s6;
  update_t ing_update_s1;
  logic ing_csr_update_pop;
  logic ing_kill_inject_ready;
  logic ing_kill_open;
  logic ing_stat_frame_error;
  logic ing_stat_stall;
  logic ref_ing_update_ready;
  logic ref_init_done;
  logic ref_ing_hold;
  instr_rec_t [LaneCount-1:0] ref_lane_instr_s2;
  lane_result_t [LaneCount-1:0] lane_acct_result_s4;
  verdict_t acct_dec_verdict_s6;
  logic [LaneCount-1:0] acct_slot_squash_s5;
  logic [LaneCount-1:0] slot_acct_reject_s5;
  verdict_t slot_verdict_s6;
  logic slot_ing_update_ready;
  logic slot_ing_hold;
  logic slot_init_done;
  logic acct_ing_update_ready;
  logic acct_init_done;
  logic dec_ing_hold;
  logic dec_ing_egress_full;
  reason_e ord_acct_reason_s5;
  logic [LaneCount-1:0] ord_acct_capacity_s5;
  logic ord_ing_hold;
  logic ord_init_done;
  logic kill_acct_hit_s4;
  logic kill_thr_hit_s3;
  logic kill_ing_inject_valid;
  logic [7:0] kill_ing_inject_session;
  logic [15:0] kill_ing_inject_account;
  logic kill_ing_abort;
  logic kill_csr_active;
  logic [CsrDataWidth-1:0] kill_csr_state;
  logic kill_csr_query_result;
  logic thr_acct_reject_s4;
  logic thr_init_done;
  logic acct_thr_configured_s3;
  ord_replace_t [LaneCount-1:0] ord_slot_replace_s3;
  slot_report_t xrp_slot_report;
  logic xrp_ord_valid;
  report_type_e xrp_ord_type;
  logic [AccountWidth-1:0] xrp_ord_account;
  logic [31:0] xrp_ord_client;
  logic [QtyWidth-1:0] xrp_ord_quantity;
  slot_report_t ord_xrp_report;
  logic ord_xrp_unknown;
  logic xrp_stat_reports_in;
  logic xrp_stat_reports_unknown;
  logic slot_stat_report_unknown;
  logic csr_slot_peek_valid;
  peek_request_t csr_slot_peek;
  logic slot_csr_peek_done;
  peek_result_t slot_csr_peek;
  logic top_ing_hold;
  logic [StatCount-1:0][StatStepWidth-1:0] dec_aud_stat;
  logic dec_aud_valid;
  logic [AuditRecordBeats*AuditDataWidth-1:0] dec_aud_record;
  logic [StatCount-1:0][CsrDataWidth-1:0] aud_csr_stat;
  logic csr_aud_size_write;
  logic csr_aud_control_write;
  logic [CsrDataWidth-1:0] aud_csr_head;
  logic [CsrDataWidth-1:0] aud_csr_drops;
  logic aud_csr_error;
  logic [SessionCount-1:0] csr_ing_session_enable;
  logic [SessionCount-1:0] csr_ing_seq_resync;
  logic csr_ing_update_valid;
  update_t csr_ing_update;
  logic csr_lane_reject_locked;
  tick_class_t [TickClassCount-1:0] csr_lane_tick;
  logic csr_kill_command_valid;
  logic [CsrDataWidth-1:0] csr_kill_command;
  logic csr_kill_heartbeat;
  logic [CsrDataWidth-1:0] csr_kill_watchdog_period;
  logic [15:0] csr_kill_query_account;
  logic csr_aud_enable;
  logic [AuditAddrWidth-1:0] csr_aud_base;
  logic [CsrDataWidth-1:0] csr_aud_size;
  logic [CsrDataWidth-1:0] csr_aud_tail;
  logic top_init_done;
  logic slot_csr_fill_saturated;
  logic egr_tvalid;
  md_word_t [LaneCount-1:0] mdp_lane_word_s2;
  logic [MdAgeWidth-1:0] mdp_lane_now_s2;
  logic mdp_lane_saturated_s2;
  logic [MdAgeWidth-1:0] mdp_lane_max_age_s2;
  logic csr_mdp_peek_valid;
  logic [31:0] csr_mdp_peek_instrument;
  logic mdp_csr_peek_done;
  md_peek_result_t mdp_csr_peek;
  logic mdp_aud_record;
  logic mdp_aud_drop;
  logic mdp_aud_clear;
  logic mdp_init_done;
  logic [StatStepWidth-1:0] dec_aud_reference;
  logic [MdStatCount-1:0][StatStepWidth-1:0] mdp_aud_stat;
  logic [MdStatCount-1:0][CsrDataWidth-1:0] aud_csr_md_stat;

  assign top_init_done = ref_init_done && acct_init_done && ord_init_done && slot_init_done
      && thr_init_done && mdp_init_done;
  assign top_ing_hold = dec_ing_hold || ord_ing_hold || slot_ing_hold || ref_ing_hold;

  // Register file
  ptr_csr u_csr (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .rst_pin_ni                (rst_ni),
      .csr_awvalid_i             (csr_awvalid_i),
      .csr_awready_o             (csr_awready_o),
      .csr_awaddr_i              (csr_awaddr_i),
      .csr_wvalid_i              (csr_wvalid_i),
      .csr_wready_o              (csr_wready_o),
      .csr_wdata_i               (csr_wdata_i),
      .csr_wstrb_i               (csr_wstrb_i),
      .csr_bvalid_o              (csr_bvalid_o),
      .csr_bready_i              (csr_bready_i),
      .csr_bresp_o               (csr_bresp_o),
      .csr_arvalid_i             (csr_arvalid_i),
      .csr_arready_o             (csr_arready_o),
      .csr_araddr_i              (csr_araddr_i),
      .csr_rvalid_o              (csr_rvalid_o),
      .csr_rready_i              (csr_rready_i),
      .csr_rdata_o               (csr_rdata_o),
      .csr_rresp_o               (csr_rresp_o),
      .top_csr_init_done_i       (top_init_done),
      .csr_ing_session_enable_o  (csr_ing_session_enable),
      .csr_ing_seq_resync_o      (csr_ing_seq_resync),
      .csr_ing_update_valid_o    (csr_ing_update_valid),
      .csr_ing_update_o          (csr_ing_update),
      .ing_csr_update_pop_i      (ing_csr_update_pop),
      .csr_lane_reject_locked_o  (csr_lane_reject_locked),
      .csr_lane_tick_o           (csr_lane_tick),
      .csr_kill_command_valid_o  (csr_kill_command_valid),
      .csr_kill_command_o        (csr_kill_command),
      .csr_kill_heartbeat_o      (csr_kill_heartbeat),
      .csr_kill_watchdog_period_o(csr_kill_watchdog_period),
      .csr_kill_query_account_o  (csr_kill_query_account),
      .kill_csr_active_i         (kill_csr_active),
      .kill_csr_state_i          (kill_csr_state),
      .kill_csr_query_result_i   (kill_csr_query_result),
      .csr_aud_enable_o          (csr_aud_enable),
      .csr_aud_base_o            (csr_aud_base),
      .csr_aud_size_o            (csr_aud_size),
      .csr_aud_tail_o            (csr_aud_tail),
      .csr_aud_size_write_o      (csr_aud_size_write),
      .csr_aud_control_write_o   (csr_aud_control_write),
      .aud_csr_head_i            (aud_csr_head),
      .aud_csr_drops_i           (aud_csr_drops),
      .aud_csr_error_i           (aud_csr_error),
      .aud_csr_stat_i            (aud_csr_stat),
      .slot_csr_fill_saturated_i (slot_csr_fill_saturated),
      .csr_slot_peek_valid_o     (csr_slot_peek_valid),
      .csr_slot_peek_o           (csr_slot_peek),
      .slot_csr_peek_done_i      (slot_csr_peek_done),
      .slot_csr_peek_i           (slot_csr_peek),
      .csr_mdp_peek_valid_o      (csr_mdp_peek_valid),
      .csr_mdp_peek_instrument_o (csr_mdp_peek_instrument),
      .mdp_csr_peek_done_i       (mdp_csr_peek_done),
      .mdp_csr_peek_i            (mdp_csr_peek),
      .aud_csr_md_stat_i         (aud_csr_md_stat)
  );

  // Framer
  ptr_ing u_ing (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .rst_pin_ni               (rst_ni),
      .ing_tvalid_i             (ing_tvalid_i),
      .ing_tready_o             (ing_tready_o),
      .ing_tdata_i              (ing_tdata_i),
      .ing_tkeep_i              (ing_tkeep_i),
      .ing_tlast_i              (ing_tlast_i),
      .tod_ns_i                 (tod_ns_i),
      .top_ing_init_done_i      (top_init_done),
      .top_ing_hold_i           (top_ing_hold),
      .dec_ing_egress_full_i    (dec_ing_egress_full),
      .csr_ing_session_enable_i (csr_ing_session_enable),
      .csr_ing_seq_resync_i     (csr_ing_seq_resync),
      .csr_ing_update_valid_i   (csr_ing_update_valid),
      .csr_ing_update_i         (csr_ing_update),
      .ing_csr_update_pop_o     (ing_csr_update_pop),
      .ref_ing_update_ready_i   (ref_ing_update_ready),
      .acct_ing_update_ready_i  (acct_ing_update_ready && slot_ing_update_ready),
      .kill_ing_inject_valid_i  (kill_ing_inject_valid),
      .kill_ing_inject_session_i(kill_ing_inject_session),
      .kill_ing_inject_account_i(kill_ing_inject_account),
      .ing_kill_inject_ready_o  (ing_kill_inject_ready),
      .kill_ing_abort_i         (kill_ing_abort),
      .ing_kill_open_o          (ing_kill_open),
      .ing_beat_s1_o            (ing_beat_s1),
      .ing_update_s1_o          (ing_update_s1),
      .ing_stat_frame_error_o   (ing_stat_frame_error),
      .ing_stat_stall_o         (ing_stat_stall)
  );

  // Kill state, watchdog and mass cancels
  ptr_kill u_kill (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .csr_kill_command_valid_i  (csr_kill_command_valid),
      .csr_kill_command_i        (csr_kill_command),
      .csr_kill_heartbeat_i      (csr_kill_heartbeat),
      .csr_kill_watchdog_period_i(csr_kill_watchdog_period),
      .csr_kill_query_account_i  (csr_kill_query_account),
      .csr_kill_session_enable_i (csr_ing_session_enable),
      .top_kill_pin_i            (kill_sync),
      .ing_kill_beat_s1_i        (ing_beat_s1),
      .kill_ing_inject_valid_o   (kill_ing_inject_valid),
      .kill_ing_inject_session_o (kill_ing_inject_session),
      .kill_ing_inject_account_o (kill_ing_inject_account),
      .ing_kill_inject_ready_i   (ing_kill_inject_ready),
      .kill_ing_abort_o          (kill_ing_abort),
      .kill_thr_hit_s3_o         (kill_thr_hit_s3),
      .kill_acct_hit_s4_o        (kill_acct_hit_s4),
      .kill_csr_active_o         (kill_csr_active),
      .kill_csr_state_o          (kill_csr_state),
      .kill_csr_query_result_o   (kill_csr_query_result)
  );

  // Token buckets
  ptr_thr u_thr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .ing_thr_beat_s1_i       (ing_beat_s1),
      .ing_thr_update_s1_i     (ing_update_s1),
      .acct_thr_configured_s3_i(acct_thr_configured_s3),
      .kill_thr_hit_s3_i       (kill_thr_hit_s3),
      .thr_acct_reject_s4_o    (thr_acct_reject_s4),
      .thr_init_done_o         (thr_init_done)
  );

  // Instrument table
  ptr_ref u_ref (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ing_ref_beat_s1_i     (ing_beat_s1),
      .ing_ref_update_s1_i   (ing_update_s1),
      .ref_lane_instr_s2_o   (ref_lane_instr_s2),
      .ref_ing_update_ready_o(ref_ing_update_ready),
      .ref_ing_hold_o        (ref_ing_hold),
      .ref_init_done_o       (ref_init_done)
  );

  // Market-data reference prices
  ptr_mdp #(
      .AgeUnitLog2(MdUnitLog2),
      .AgeLimit   (MdStampLimit)
  ) u_mdp (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .md_tvalid_i              (md_tvalid_i),
      .md_tready_o              (md_tready_o),
      .md_tdata_i               (md_tdata_i),
      .ing_mdp_beat_s1_i        (ing_beat_s1),
      .ing_mdp_update_s1_i      (ing_update_s1),
      .mdp_lane_word_s2_o       (mdp_lane_word_s2),
      .mdp_lane_now_s2_o        (mdp_lane_now_s2),
      .mdp_lane_saturated_s2_o  (mdp_lane_saturated_s2),
      .mdp_lane_max_age_s2_o    (mdp_lane_max_age_s2),
      .csr_mdp_peek_valid_i     (csr_mdp_peek_valid),
      .csr_mdp_peek_instrument_i(csr_mdp_peek_instrument),
      .mdp_csr_peek_done_o      (mdp_csr_peek_done),
      .mdp_csr_peek_o           (mdp_csr_peek),
      .mdp_aud_record_o         (mdp_aud_record),
      .mdp_aud_drop_o           (mdp_aud_drop),
      .mdp_aud_clear_o          (mdp_aud_clear),
      .mdp_init_done_o          (mdp_init_done)
  );

  // Check lanes
  logic ing_beat_is_order_s1;

  assign ing_beat_is_order_s1 = (ing_beat_s1.msg.header.msg_type == MsgNewOrder)
      || (ing_beat_s1.msg.header.msg_type == MsgReplace);

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    ptr_lane u_lane (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_n),
        .ing_lane_valid_s1_i     (ing_beat_s1.valid && ing_beat_s1.entry_valid[lane]),
        .ing_lane_is_order_s1_i  (ing_beat_is_order_s1),
        .ing_lane_new_order_s1_i (ing_beat_s1.msg.header.msg_type == MsgNewOrder),
        .ing_lane_entry_s1_i     (ing_beat_s1.data[lane*LaneWidth+:LaneWidth]),
        .ref_lane_instr_s2_i     (ref_lane_instr_s2[lane]),
        .mdp_lane_word_s2_i      (mdp_lane_word_s2[lane]),
        .mdp_lane_now_s2_i       (mdp_lane_now_s2),
        .mdp_lane_saturated_s2_i (mdp_lane_saturated_s2),
        .mdp_lane_max_age_s2_i   (mdp_lane_max_age_s2),
        .csr_lane_reject_locked_i(csr_lane_reject_locked),
        .csr_lane_tick_i         (csr_lane_tick),
        .lane_acct_result_s4_o   (lane_acct_result_s4[lane])
    );
  end

  // Beat pipeline to the select and decision stages
  ptr_pipe #(
      .Width ($bits(beat_t)),
      .Stages(StageSum - StageIngest)
  ) u_beat_pipe_s4 (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .en_i  (1'b1),
      .data_i(ing_beat_s1),
      .data_o(top_beat_s4)
  );

  ptr_pipe #(
      .Width ($bits(beat_t)),
      .Stages(StageSelect - StageSum)
  ) u_beat_pipe_s5 (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .en_i  (1'b1),
      .data_i(top_beat_s4),
      .data_o(top_beat_s5)
  );

  ptr_pipe #(
      .Width ($bits(beat_t)),
      .Stages(1)
  ) u_beat_pipe_s6 (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .en_i  (1'b1),
      .data_i(top_beat_s5),
      .data_o(top_beat_s6)
  );

  // Execution reports
  ptr_xrp u_xrp (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .rst_pin_ni                (rst_ni),
      .rpt_tvalid_i              (rpt_tvalid_i),
      .rpt_tready_o              (rpt_tready_o),
      .rpt_tdata_i               (rpt_tdata_i),
      .rpt_tkeep_i               (rpt_tkeep_i),
      .rpt_tlast_i               (rpt_tlast_i),
      .top_xrp_init_done_i       (top_init_done),
      .xrp_ord_valid_o           (xrp_ord_valid),
      .xrp_ord_type_o            (xrp_ord_type),
      .xrp_ord_account_o         (xrp_ord_account),
      .xrp_ord_client_o          (xrp_ord_client),
      .xrp_ord_quantity_o        (xrp_ord_quantity),
      .ord_xrp_report_i          (ord_xrp_report),
      .ord_xrp_unknown_i         (ord_xrp_unknown),
      .xrp_slot_report_o         (xrp_slot_report),
      .xrp_stat_reports_in_o     (xrp_stat_reports_in),
      .xrp_stat_reports_unknown_o(xrp_stat_reports_unknown)
  );

  // Open orders
  ptr_ord u_ord (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ing_ord_beat_s1_i     (ing_beat_s1),
      .ref_ord_instr_s2_i    (ref_lane_instr_s2),
      .acct_ord_verdict_s6_i (slot_verdict_s6),
      .xrp_ord_valid_i       (xrp_ord_valid),
      .xrp_ord_type_i        (xrp_ord_type),
      .xrp_ord_account_i     (xrp_ord_account),
      .xrp_ord_client_i      (xrp_ord_client),
      .xrp_ord_quantity_i    (xrp_ord_quantity),
      .ord_acct_reason_s5_o  (ord_acct_reason_s5),
      .ord_acct_capacity_s5_o(ord_acct_capacity_s5),
      .ord_slot_replace_s3_o (ord_slot_replace_s3),
      .ord_xrp_report_o      (ord_xrp_report),
      .ord_xrp_unknown_o     (ord_xrp_unknown),
      .ord_ing_hold_o        (ord_ing_hold),
      .ord_init_done_o       (ord_init_done)
  );

  // Accounts and select
  ptr_acct u_acct (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .ing_acct_beat_s1_i      (ing_beat_s1),
      .ing_acct_update_s1_i    (ing_update_s1),
      .top_acct_beat_s4_i      (top_beat_s4),
      .lane_acct_result_s4_i   (lane_acct_result_s4),
      .ord_acct_reason_s5_i    (ord_acct_reason_s5),
      .ord_acct_capacity_s5_i  (ord_acct_capacity_s5),
      .ord_acct_replace_s3_i   (ord_slot_replace_s3),
      .loop_acct_reject_s5_i   (slot_acct_reject_s5),
      .kill_acct_hit_s4_i      (kill_acct_hit_s4),
      .thr_acct_reject_s4_i    (thr_acct_reject_s4),
      .acct_thr_configured_s3_o(acct_thr_configured_s3),
      .acct_loop_squash_s5_o   (acct_slot_squash_s5),
      .acct_dec_verdict_s6_o   (acct_dec_verdict_s6),
      .acct_ing_update_ready_o (acct_ing_update_ready),
      .acct_init_done_o        (acct_init_done)
  );

  // Quote slots and the headroom loop
  ptr_slot u_slot (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .ing_slot_beat_s1_i        (ing_beat_s1),
      .ing_slot_update_s1_i      (ing_update_s1),
      .ref_slot_instr_s2_i       (ref_lane_instr_s2),
      .lane_slot_result_s4_i     (lane_acct_result_s4),
      .acct_slot_squash_s5_i     (acct_slot_squash_s5),
      .acct_slot_verdict_s6_i    (acct_dec_verdict_s6),
      .ord_slot_replace_s3_i     (ord_slot_replace_s3),
      .xrp_slot_report_i         (xrp_slot_report),
      .csr_slot_peek_valid_i     (csr_slot_peek_valid),
      .csr_slot_peek_i           (csr_slot_peek),
      .slot_acct_reject_s5_o     (slot_acct_reject_s5),
      .slot_verdict_s6_o         (slot_verdict_s6),
      .slot_ing_update_ready_o   (slot_ing_update_ready),
      .slot_ing_hold_o           (slot_ing_hold),
      .slot_init_done_o          (slot_init_done),
      .slot_csr_peek_done_o      (slot_csr_peek_done),
      .slot_csr_peek_o           (slot_csr_peek),
      .slot_stat_report_unknown_o(slot_stat_report_unknown),
      .slot_csr_fill_saturated_o (slot_csr_fill_saturated)
  );

  // Decision, egress and notices
  ptr_dec u_dec (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .rst_pin_ni           (rst_ni),
      .top_dec_accept_i     (ing_tvalid_i && ing_tready_o),
      .top_dec_valid_s1_i   (ing_beat_s1.valid),
      .top_dec_beat_s5_i    (top_beat_s5),
      .top_dec_beat_s6_i    (top_beat_s6),
      .acct_dec_verdict_s6_i(slot_verdict_s6),
      .egr_tvalid_o         (egr_tvalid),
      .egr_tready_i         (egr_tready_i),
      .egr_tdata_o          (egr_tdata_o),
      .egr_tkeep_o          (egr_tkeep_o),
      .egr_tlast_o          (egr_tlast_o),
      .egr_tuser_o          (egr_tuser_o),
      .ntc_tvalid_o         (ntc_tvalid_o),
      .ntc_tready_i         (ntc_tready_i),
      .ntc_tdata_o          (ntc_tdata_o),
      .ntc_tkeep_o          (ntc_tkeep_o),
      .ntc_tlast_o          (ntc_tlast_o),
      .dec_ing_hold_o       (dec_ing_hold),
      .dec_ing_egress_full_o(dec_ing_egress_full),
      .dec_aud_valid_o      (dec_aud_valid),
      .dec_aud_record_o     (dec_aud_record),
      .dec_aud_stat_o       (dec_aud_stat),
      .dec_aud_reference_o  (dec_aud_reference)
  );

  // Market-data counter steps
  assign mdp_aud_stat[MdStatRecords]   = StatStepWidth'(mdp_aud_record);
  assign mdp_aud_stat[MdStatDrops]     = StatStepWidth'(mdp_aud_drop);
  assign mdp_aud_stat[MdStatClears]    = StatStepWidth'(mdp_aud_clear);
  assign mdp_aud_stat[MdStatReference] = dec_aud_reference;

  // Audit records and statistics

  ptr_aud u_aud (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .rst_pin_ni               (rst_ni),
      .dec_aud_valid_i          (dec_aud_valid),
      .dec_aud_record_i         (dec_aud_record),
      .csr_aud_enable_i         (csr_aud_enable),
      .csr_aud_base_i           (csr_aud_base),
      .csr_aud_size_i           (csr_aud_size),
      .csr_aud_tail_i           (csr_aud_tail),
      .csr_aud_size_write_i     (csr_aud_size_write),
      .csr_aud_control_write_i  (csr_aud_control_write),
      .aud_csr_head_o           (aud_csr_head),
      .aud_csr_drops_o          (aud_csr_drops),
      .aud_csr_error_o          (aud_csr_error),
      .dec_aud_stat_i           (dec_aud_stat),
      .ing_aud_frame_error_i    (ing_stat_frame_error),
      .ing_aud_stall_i          (ing_stat_stall),
      .xrp_aud_reports_in_i     (xrp_stat_reports_in),
      .xrp_aud_reports_unknown_i(xrp_stat_reports_unknown),
      .slot_aud_report_unknown_i(slot_stat_report_unknown),
      .aud_csr_stat_o           (aud_csr_stat),
      .mdp_aud_stat_i           (mdp_aud_stat),
      .aud_csr_md_stat_o        (aud_csr_md_stat),
      .aud_awvalid_o            (aud_awvalid_o),
      .aud_awready_i            (aud_awready_i),
      .aud_awaddr_o             (aud_awaddr_o),
      .aud_awlen_o              (aud_awlen_o),
      .aud_awsize_o             (aud_awsize_o),
      .aud_awburst_o            (aud_awburst_o),
      .aud_awcache_o            (aud_awcache_o),
      .aud_awprot_o             (aud_awprot_o),
      .aud_wvalid_o             (aud_wvalid_o),
      .aud_wready_i             (aud_wready_i),
      .aud_wdata_o              (aud_wdata_o),
      .aud_wstrb_o              (aud_wstrb_o),
      .aud_wlast_o              (aud_wlast_o),
      .aud_bvalid_i             (aud_bvalid_i),
      .aud_bresp_i              (aud_bresp_i)
  );

  // The egress valid is a multiplexer of registers that the reset pin clears and the internal
  // reset holds clear, like the other ports. The gate with the internal reset stays from when
  // it was logic and repeats what those registers give.
  assign egr_tvalid_o = rst_n && egr_tvalid;

  // Inputs without a consumer
  logic unused_ports;

  assign unused_ports = ^{csr_awprot_i, csr_arprot_i, ing_kill_open};

endmodule

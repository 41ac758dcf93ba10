// Execution-report parser
//
// Reports arrive as packets of their own on the report stream, two 128-bit beats in the small
// build and the low 32 bytes of one beat in the large build. A packet of any other shape is
// discarded up to its tlast. A quote report goes to the slot path as it is, and a single-order
// report first goes to the open-order table, whose answer comes back four cycles later, so both
// reach the slot path in the cycle that ends at edge r + 5.
module ptr_xrp
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::slot_report_t;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input  logic                     rpt_tvalid_i,
    output logic                     rpt_tready_o,
    // The large build carries a report in the low 32 bytes of a beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ReportWidth-1:0] rpt_tdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ReportWidth/8-1:0] rpt_tkeep_i,
    input  logic                     rpt_tlast_i,

    input logic top_xrp_init_done_i,

    output logic                            xrp_ord_valid_o,
    output report_type_e                    xrp_ord_type_o,
    output logic         [AccountWidth-1:0] xrp_ord_account_o,
    output logic         [            31:0] xrp_ord_client_o,
    output logic         [    QtyWidth-1:0] xrp_ord_quantity_o,
    input  slot_report_t                    ord_xrp_report_i,
    input  logic                            ord_xrp_unknown_i,

    output slot_report_t xrp_slot_report_o,
    output logic         xrp_stat_reports_in_o,
    output logic         xrp_stat_reports_unknown_o
);

  localparam int unsigned RecordWidth = ReportRecordBytes * 8;
  localparam int unsigned BeatBits = (ReportWidth < RecordWidth) ? ReportWidth : RecordWidth;
  localparam int unsigned ReportBeatWidth = (ReportBeats > 1) ? $clog2(ReportBeats) : 1;
  localparam int unsigned LastBytes = ReportRecordBytes - (ReportBeats - 1) * (ReportWidth / 8);
  localparam logic [ReportWidth/8-1:0] KeepAll = '1;
  localparam logic [ReportWidth/8-1:0] KeepLast = KeepAll >> (ReportWidth / 8 - LastBytes);

  // The result of a report whose last beat was accepted at edge r is registered at edge r + 4
  localparam int unsigned ResultDelay = 4;

  if (ReportBeats * BeatBits != RecordWidth) begin : g_bad_width
    $error("ptr_xrp needs a report to fill whole beats or the low part of one");
  end

  // Ready, a port register cleared by the reset pin and held clear by the internal reset. A
  // one-beat report leaves the cycle after it for the open-order table's read.
  logic accept;
  logic ready_q;

  assign accept = rpt_tvalid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rst_ni && top_xrp_init_done_i && !(ReportBeats == 1 && accept);
    end
  end

  assign rpt_tready_o = ready_q;

  // Framing
  logic [ReportBeatWidth-1:0] beat_q;
  logic                       discard_q;
  logic                       beat_last;
  logic                       shape_ok;
  logic                       report_done;
  logic                       malformed_end;

  assign beat_last = beat_q == ReportBeatWidth'(ReportBeats - 1);
  assign shape_ok = (rpt_tlast_i == beat_last) && (rpt_tkeep_i == (beat_last ? KeepLast : KeepAll));
  assign report_done = accept && !discard_q && shape_ok && beat_last;
  assign malformed_end = accept && rpt_tlast_i && (discard_q || !shape_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      discard_q <= 1'b0;
    end else if (accept) begin
      if (discard_q || !shape_ok || beat_last) begin
        beat_q <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
      discard_q <= !rpt_tlast_i && (discard_q || !shape_ok);
    end
  end

  // Record assembly, beat k holds bytes from k times the beat width
  logic [ReportBeats-1:0][BeatBits-1:0] record_q;

  always_ff @(posedge clk_i) begin
    if (accept && !discard_q && shape_ok) begin
      record_q[beat_q] <= rpt_tdata_i[BeatBits-1:0];
    end
  end

  // Parse, cycle r + 1. A malformed packet is counted as many edges after its tlast as a report
  // after its last beat.
  logic    report_valid_q;
  logic    malformed_end_q;
  logic    account_ok;
  logic    instrument_ok;
  logic    side_ok;
  logic    single_order;
  // The reserved bytes, the session and the price are not used
  /* verilator lint_off UNUSEDSIGNAL */
  report_t report;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q  <= 1'b0;
      malformed_end_q <= 1'b0;
    end else begin
      report_valid_q  <= report_done;
      malformed_end_q <= malformed_end;
    end
  end

  assign report = report_t'(record_q);
  assign single_order = report.kind != 8'd0;
  assign account_ok = 32'(report.account) < AccountCount;
  assign instrument_ok = 32'(report.instrument) < InstrumentCount;
  assign side_ok = report.side[7:1] == '0;

  assign xrp_ord_valid_o = report_valid_q && single_order && account_ok;
  assign xrp_ord_type_o = report_type_e'(report.rpt_type);
  assign xrp_ord_account_o = report.account[AccountWidth-1:0];
  assign xrp_ord_client_o = report.ref_id;
  assign xrp_ord_quantity_o = report.qty;

  // Quote reports and reports for no account or instrument wait for the order table's answers.
  // A quote report with a side byte other than 0 or 1 is counted and goes no further. A
  // single-order report ignores its side byte.
  typedef struct packed {
    logic         unknown;
    slot_report_t quote;
  } xrp_pending_t;

  xrp_pending_t pending_s1;
  xrp_pending_t pending_s5;

  always_comb begin
    pending_s1 = '0;
    pending_s1.unknown = malformed_end_q
        || (report_valid_q && !account_ok)
        || (report_valid_q && !single_order && !(instrument_ok && side_ok));
    pending_s1.quote.valid = report_valid_q && !single_order && account_ok && instrument_ok
        && side_ok;
    pending_s1.quote.order = 1'b0;
    pending_s1.quote.rpt_type = report_type_e'(report.rpt_type);
    pending_s1.quote.account = report.account[AccountWidth-1:0];
    pending_s1.quote.instrument = report.instrument[InstrumentWidth-1:0];
    pending_s1.quote.sell = report.side[0];
    pending_s1.quote.quantity = report.qty;
    pending_s1.quote.version = report.ref_id;
    pending_s1.quote.notional = '0;
  end

  ptr_pipe #(
      .Width ($bits(xrp_pending_t)),
      .Stages(ResultDelay)
  ) u_pending_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .data_i(pending_s1),
      .data_o(pending_s5)
  );

  // Hand-over, cycle r + 5. Packets end at distinct edges, so the two sources never meet.
  assign xrp_slot_report_o = pending_s5.quote.valid ? pending_s5.quote : ord_xrp_report_i;
  assign xrp_stat_reports_unknown_o = pending_s5.unknown || ord_xrp_unknown_i;
  assign xrp_stat_reports_in_o = report_valid_q;

endmodule

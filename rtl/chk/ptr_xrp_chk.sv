// Assertions for the execution-report parser
module ptr_xrp_chk
  import ptr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic rpt_tready_o,
    input logic accept,
    input logic top_xrp_init_done_i,
    input logic report_valid_q,
    input logic xrp_ord_valid_o,
    input logic ord_report_valid,
    input logic ord_xrp_unknown_i,
    input logic quote_valid_s5,
    input logic pending_unknown_s5,
    input logic slot_report_valid
);

  // Ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) !top_xrp_init_done_i |-> !rpt_tready_o)
  else $error("report ready before init is done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> top_xrp_init_done_i)
  else $error("report beat taken before init is done");

  if (ReportBeats == 1) begin : g_one_beat
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !rpt_tready_o)
    else $error("report beat taken in the cycle after a beat");
  end

  // A report takes two cycles, so its lookups and hand-overs never come back to back
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_valid_q |=> !report_valid_q)
  else $error("two reports in consecutive cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_report_valid |=> !slot_report_valid)
  else $error("two slot reports in consecutive cycles");

  // The order table answers only the reports it was asked about, in the cycle due
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ord_report_valid || ord_xrp_unknown_i |-> $past(
      xrp_ord_valid_o, 4
  ))
  else $error("order table answer without a report asked four cycles before");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(quote_valid_s5 && (ord_report_valid || ord_xrp_unknown_i)))
  else $error("quote report and order answer in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pending_unknown_s5 && ord_xrp_unknown_i))
  else $error("two unknown reports in one cycle");

endmodule

bind ptr_xrp ptr_xrp_chk u_xrp_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rpt_tready_o       (rpt_tready_o),
    .accept             (accept),
    .top_xrp_init_done_i(top_xrp_init_done_i),
    .report_valid_q     (report_valid_q),
    .xrp_ord_valid_o    (xrp_ord_valid_o),
    .ord_report_valid   (ord_xrp_report_i.valid),
    .ord_xrp_unknown_i  (ord_xrp_unknown_i),
    .quote_valid_s5     (pending_s5.quote.valid),
    .pending_unknown_s5 (pending_s5.unknown),
    .slot_report_valid  (xrp_slot_report_o.valid)
);

// Single-order report lookups in the open-order table
//
// A report reads the report copy of its bank at r + 1 and matches its key at r + 2. At r + 3
// it settles the order with that cycle's table writes folded in and splits the open quantity
// into what leaves and what stays, and both products with the unit notional are added at
// r + 4, where the slot path's report and the order's update are registered together.
module ptr_ord_report
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_ord_pkg::*;
  import ptr_slot_pkg::slot_report_t;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            xrp_ord_valid_i,
    input report_type_e                    xrp_ord_type_i,
    input logic         [AccountWidth-1:0] xrp_ord_account_i,
    input logic         [            31:0] xrp_ord_client_i,
    input logic         [    QtyWidth-1:0] xrp_ord_quantity_i,

    output logic                                           read_valid_o,
    output logic [OrderSetWidth-1:0]                       read_set_o,
    input  logic [    OrderWays-1:0][OrderRecordWidth-1:0] read_row_i,

    input  table_write_t commit_write_i,
    input  order_key_t   race_key_i,
    output logic         race_o,

    output table_write_t report_write_o,
    output slot_report_t ord_xrp_report_o,
    output logic         ord_xrp_unknown_o
);

  localparam int unsigned SetWidth = OrderSetWidth;
  localparam int unsigned WayIndexWidth = OrderWayWidth;

  // Table writes of this cycle. They never name the same way.
  function automatic ord_view_t fold_cycle(ord_view_t view, order_key_t key,
                                           logic [SetWidth-1:0] set, table_write_t commit,
                                           table_write_t report);
    return fold_write(fold_write(view, key, set, commit), key, set, report);
  endfunction

  // Reports in flight, stages 1 to 5. A replace whose entry meets a fill, cancel or exchange
  // reject of its key in stages 2 to 5 has raced that report.
  typedef struct packed {
    logic valid;
    logic changes;
    report_type_e rpt_type;
    logic [QtyWidth-1:0] quantity;
    order_key_t key;
    logic [SetWidth-1:0] set;
  } report_ctx_t;

  report_ctx_t report_s1;
  report_ctx_t report_s2;
  report_ctx_t report_s3;
  report_ctx_t report_s4;
  // The last stage only meets replaces
  /* verilator lint_off UNUSEDSIGNAL */
  report_ctx_t report_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    report_s1.valid = xrp_ord_valid_i;
    report_s1.rpt_type = xrp_ord_type_i;
    report_s1.quantity = xrp_ord_quantity_i;
    report_s1.changes = xrp_ord_valid_i && (xrp_ord_type_i == RptFill
        || xrp_ord_type_i == RptCancel || xrp_ord_type_i == RptReject);
    report_s1.key.account = xrp_ord_account_i;
    report_s1.key.client_id = xrp_ord_client_i;
    report_s1.set = order_set(report_s1.key);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_s2 <= '0;
      report_s3 <= '0;
      report_s4 <= '0;
      report_s5 <= '0;
    end else begin
      report_s2 <= report_s1;
      report_s3 <= report_s2;
      report_s4 <= report_s3;
      report_s5 <= report_s4;
    end
  end

  assign race_o = (report_s2.changes && report_s2.key == race_key_i)
      || (report_s3.changes && report_s3.key == race_key_i)
      || (report_s4.changes && report_s4.key == race_key_i)
      || (report_s5.changes && report_s5.key == race_key_i);

  assign read_valid_o = report_s1.valid;
  assign read_set_o = report_s1.set;


  // Match and settle
  ord_view_t report_view_s2;
  ord_view_t report_view_s3_q;
  // The key of the found order is the report's own
  /* verilator lint_off UNUSEDSIGNAL */
  ord_view_t report_view_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign report_view_s2 = fold_cycle(
      view_of_row(
          read_row_i, report_s2.key
      ),
      report_s2.key,
      report_s2.set,
      commit_write_i,
      report_write_o
  );

  always_ff @(posedge clk_i) begin
    if (report_s2.valid) begin
      report_view_s3_q <= report_view_s2;
    end
  end

  assign report_view_s3 = fold_cycle(
      report_view_s3_q, report_s3.key, report_s3.set, commit_write_i, report_write_o
  );

  // Quantity that leaves the order and what stays
  logic [QtyWidth-1:0] leave_s3;
  logic [QtyWidth-1:0] stay_s3;
  logic [QtyWidth-1:0] open_s3;

  always_comb begin
    open_s3  = report_view_s3.record.quantity;
    leave_s3 = '0;
    case (report_s3.rpt_type)
      RptFill: leave_s3 = (report_s3.quantity < open_s3) ? report_s3.quantity : open_s3;
      RptCancel, RptReject: leave_s3 = open_s3;
      default: leave_s3 = '0;
    endcase
    stay_s3 = open_s3 - leave_s3;
  end

  // Both products in carry-save form
  logic [QtyWidth-1:0][NotionalWidth-1:0] leave_rows;
  logic [QtyWidth-1:0][NotionalWidth-1:0] stay_rows;
  logic [NotionalWidth-1:0] leave_sum_s3;
  logic [NotionalWidth-1:0] leave_carry_s3;
  logic [NotionalWidth-1:0] stay_sum_s3;
  logic [NotionalWidth-1:0] stay_carry_s3;

  for (genvar row = 0; row < QtyWidth; row++) begin : g_rows
    assign leave_rows[row] = leave_s3[row] ? NotionalWidth'(report_view_s3.record.unit) << row : '0;
    assign stay_rows[row] = stay_s3[row] ? NotionalWidth'(report_view_s3.record.unit) << row : '0;
  end

  ptr_csa #(
      .Width(NotionalWidth),
      .Rows (QtyWidth)
  ) u_leave_csa (
      .rows_i (leave_rows),
      .sum_o  (leave_sum_s3),
      .carry_o(leave_carry_s3)
  );

  ptr_csa #(
      .Width(NotionalWidth),
      .Rows (QtyWidth)
  ) u_stay_csa (
      .rows_i (stay_rows),
      .sum_o  (stay_sum_s3),
      .carry_o(stay_carry_s3)
  );

  typedef struct packed {
    logic found;
    logic [WayIndexWidth-1:0] way;
    order_rec_t record;
    logic [QtyWidth-1:0] leave;
    logic [QtyWidth-1:0] stay;
    logic [NotionalWidth-1:0] leave_sum;
    logic [NotionalWidth-1:0] leave_carry;
    logic [NotionalWidth-1:0] stay_sum;
    logic [NotionalWidth-1:0] stay_carry;
  } report_settle_t;

  report_settle_t settle_s4_q;

  always_ff @(posedge clk_i) begin
    if (report_s3.valid) begin
      settle_s4_q <= '{
          found: report_view_s3.found,
          way: report_view_s3.found_way,
          record: report_view_s3.record,
          leave: leave_s3,
          stay: stay_s3,
          leave_sum: leave_sum_s3,
          leave_carry: leave_carry_s3,
          stay_sum: stay_sum_s3,
          stay_carry: stay_carry_s3
      };
    end
  end

  // Result and table update, registered at edge 4 of the report
  slot_report_t result_s4;
  table_write_t update_s4;

  always_comb begin
    result_s4 = '0;
    result_s4.valid = report_s4.valid && settle_s4_q.found;
    result_s4.order = 1'b1;
    result_s4.rpt_type = report_s4.rpt_type;
    result_s4.account = report_s4.key.account;
    result_s4.instrument = settle_s4_q.record.instrument;
    result_s4.sell = settle_s4_q.record.sell;
    result_s4.quantity = settle_s4_q.leave;
    result_s4.version = report_s4.key.client_id;
    result_s4.notional = settle_s4_q.leave_sum + settle_s4_q.leave_carry;
    if (!result_s4.valid) begin
      result_s4 = '0;
    end

    update_s4 = '0;
    update_s4.valid = report_s4.changes && settle_s4_q.found;
    update_s4.set = report_s4.set;
    update_s4.way = settle_s4_q.way;
    update_s4.record = settle_s4_q.record;
    update_s4.record.valid = (report_s4.rpt_type == RptFill) && (settle_s4_q.stay != '0);
    update_s4.record.quantity = settle_s4_q.stay;
    update_s4.record.notional = settle_s4_q.stay_sum + settle_s4_q.stay_carry;
  end

  logic unknown_s4;

  assign unknown_s4 = report_s4.valid && !settle_s4_q.found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_xrp_report_o  <= '0;
      ord_xrp_unknown_o <= 1'b0;
      report_write_o    <= '0;
    end else begin
      ord_xrp_report_o  <= result_s4;
      ord_xrp_unknown_o <= unknown_s4;
      report_write_o    <= update_s4;
    end
  end
endmodule

// Assertions for the report read-modify-write of the slot table
module ptr_slot_report_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // Only the valid flags and parts are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_report_t                         xrp_report_report_i,
    input slot_write_t                          report_slot_write_o,
    input loop_credit_t                         report_loop_credit_o,
    input slot_write_t        [2*LaneCount-1:0] slot_report_restore_write_i,
    input slot_write_t        [  LaneCount-1:0] slot_report_lane_write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_lane_holding_t [  LaneCount-1:0] slot_report_lane_holding_i,
    input slot_open_parts_t   [  LaneCount-1:0] slot_report_change_s5_i,
    input logic                                 report_store_read_r9_o,
    input logic                                 report_stat_unknown_o,
    input logic                                 report_csr_saturated_o,
    input logic                                 valid_r12,
    input logic                                 found_r12,
    input logic                                 saturated_r12
);

  // The rate the stages rely on: reports, reads and writes never in two cycles in a row
  report_rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xrp_report_report_i.valid |=> !xrp_report_report_i.valid);

  read_rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_store_read_r9_o |=> !report_store_read_r9_o);

  // A write comes only in the apply cycle and names a part
  write_in_apply_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_slot_write_o.valid |-> valid_r12);

  write_parts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_slot_write_o.valid |-> report_slot_write_o.parts != '0);

  // The holding overlay at r + 11 leaves restores out
  logic restore_holding;

  always_comb begin
    restore_holding = 1'b0;
    for (int unsigned restore = 0; restore < 2 * LaneCount; restore++) begin
      if (slot_report_restore_write_i[restore].valid
          && slot_report_restore_write_i[restore].parts.holding) begin
        restore_holding = 1'b1;
      end
    end
  end

  restore_quote_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restore_holding);

  // The pieces of a lane write's holding part add up to what it writes, with
  // the order change given in the cycle before
  slot_open_parts_t [LaneCount-1:0] change_q;
  logic             [LaneCount-1:0] lane_pieces_differ;

  always_ff @(posedge clk_i) begin
    change_q <= slot_report_change_s5_i;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_holding_t sum;
      sum = '0;
      if (slot_report_lane_holding_i[lane].order) begin
        sum.open_buy = change_q[lane].added.open_buy - change_q[lane].taken.open_buy;
        sum.open_sell = change_q[lane].added.open_sell - change_q[lane].taken.open_sell;
        sum.open_notional = change_q[lane].added.open_notional - change_q[lane].taken.open_notional;
      end
      if (slot_report_lane_holding_i[lane].kept) begin
        sum.position = slot_report_lane_holding_i[lane].laid.position;
        sum.open_buy += slot_report_lane_holding_i[lane].laid.open_buy;
        sum.open_sell += slot_report_lane_holding_i[lane].laid.open_sell;
        sum.open_notional += slot_report_lane_holding_i[lane].laid.open_notional;
      end
      lane_pieces_differ[lane] = slot_report_lane_write_i[lane].valid
          && slot_report_lane_write_i[lane].parts.holding
          && slot_report_lane_write_i[lane].record.holding != sum;
    end
  end

  lane_holding_pieces_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_pieces_differ == '0);

  // A report credits headroom or counts as unknown, never both
  credit_or_unknown_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(report_loop_credit_o.valid && report_stat_unknown_o));

  unknown_follows_miss_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_stat_unknown_o |-> $past(valid_r12 && !found_r12));

  // A saturation is counted once, for a report that found its slot
  saturated_follows_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_csr_saturated_o |-> $past(valid_r12 && found_r12 && saturated_r12));

  saturated_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_csr_saturated_o |=> !report_csr_saturated_o);

endmodule

bind ptr_slot_report ptr_slot_report_chk ptr_slot_report_chk_i (.*);

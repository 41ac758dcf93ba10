// Assertions for the open-order table
module ptr_ord_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned Ways = 4,
    parameter int unsigned Copies = 2,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned HoldLevel = 8,
    localparam int unsigned WayIndexWidth = $clog2(Ways),
    localparam int unsigned LevelWidth = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                  init_busy_q,
    input logic                                                  ord_init_done_o,
    input logic                                                  lookup_s1,
    input logic                                                  report_lookup,
    input logic                                                  commit_candidate_q,
    input logic                                                  commit_valid,
    input logic                                                  report_write_valid,
    input logic [OrderBankCount-1:0][Copies-1:0][LevelWidth-1:0] bank_level,
    input logic                                                  ord_ing_hold_o,

    input logic                             insert_s4,
    input logic         [         Ways-1:0] used_s4,
    input logic         [WayIndexWidth-1:0] free_way_s4,
    input logic                             valid_s5,
    input reason_e                          ord_acct_reason_s5_o,
    input logic         [    LaneCount-1:0] ord_acct_capacity_s5_o,
    input logic         [    LaneCount-1:0] entry_valid_s5,
    input ord_replace_t [    LaneCount-1:0] ord_slot_replace_s3_o,
    input logic         [    LaneCount-1:0] entry_valid_s3
);

  // Init
  assert property (@(posedge clk_i) disable iff (!rst_ni) ord_init_done_o |=> ord_init_done_o)
  else $error("init done fell outside reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_q |-> !lookup_s1 && !report_lookup && !commit_valid && !report_write_valid)
  else $error("order table used during init");

  // Commits
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid |-> commit_candidate_q)
  else $error("commit without a single order at the select stage");

  // A new order that passes its header checks aims at a free way
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_s4 |-> !used_s4[free_way_s4])
  else $error("insert aimed at a used way");

  // Reasons
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_s5 |-> !$isunknown(
      ord_acct_reason_s5_o
  ) && !$isunknown(
      ord_acct_capacity_s5_o
  ))
  else $error("order reasons unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ord_acct_capacity_s5_o != '0 |->
      valid_s5 && ord_acct_reason_s5_o == RsnNone && (ord_acct_capacity_s5_o & ~entry_valid_s5) == '0)
  else $error("full set reported next to a message reason or off the entry lane");

  // Hand-over only on the entry lane
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ord_slot_replace_s3_o[lane].valid |-> entry_valid_s3[lane])
    else $error("replace hand-over off the entry lane");
  end

  // Queues. The hold leaves room for every write the pipeline and the reports may still issue.
  for (genvar bank = 0; bank < OrderBankCount; bank++) begin : g_bank
    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(bank_level[bank][copy]) >= HoldLevel |-> ord_ing_hold_o)
      else $error("bank %0d copy %0d queue past the hold level without a hold", bank, copy);
    end
  end

endmodule

bind ptr_ord ptr_ord_chk #(
    .Ways      (Ways),
    .Copies    (Copies),
    .QueueDepth(QueueDepth),
    .HoldLevel (HoldLevel)
) u_ord_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_busy_q(init_busy_q),
    .ord_init_done_o(ord_init_done_o),
    .lookup_s1(lookup_s1),
    .report_lookup(report_read_valid),
    .commit_candidate_q(commit_candidate_q),
    .commit_valid(commit_valid),
    .report_write_valid(report_write.valid),
    .bank_level(bank_level),
    .ord_ing_hold_o(ord_ing_hold_o),
    .insert_s4             (valid_s4 && ctx_s4.first && lookup_s4 && ctx_s4.new_order
                            && header_reason_s4 == RsnNone && !header_capacity_s4),
    .used_s4(header_view_s4.used),
    .free_way_s4(free_way_s4),
    .valid_s5(valid_s5),
    .ord_acct_reason_s5_o(ord_acct_reason_s5_o),
    .ord_acct_capacity_s5_o(ord_acct_capacity_s5_o),
    .entry_valid_s5(ctx_s5.entry_valid),
    .ord_slot_replace_s3_o(ord_slot_replace_s3_o),
    .entry_valid_s3(ctx_s3.entry_valid)
);

// Assertions for the open-order table
module ptr_ord_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned Ways = 4,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned HoldLevel = 8,
    localparam int unsigned WayIndexWidth = $clog2(Ways),
    localparam int unsigned LevelWidth = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic init_busy_q,
    input logic ord_init_done_o,
    input logic lookup_s1,
    input logic commit_candidate_q,
    input logic commit_valid,
    input logic commit_insert,
    input logic [OrderBankCount-1:0][LevelWidth-1:0] bank_level,
    input logic ord_ing_hold_o,

    input logic                        valid_s5,
    input logic                        new_order_s5,
    input logic                        found_s5,
    input logic    [         Ways-1:0] used_s5,
    input logic    [WayIndexWidth-1:0] free_way_s5,
    input logic                        candidate_s5,
    input reason_e                     ord_acct_reason_s5_o,
    input logic    [    LaneCount-1:0] ord_acct_capacity_s5_o,
    input logic    [    LaneCount-1:0] entry_valid_s5
);

  // Init
  assert property (@(posedge clk_i) disable iff (!rst_ni) ord_init_done_o |=> ord_init_done_o)
  else $error("init done fell outside reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !lookup_s1 && !commit_valid)
  else $error("order table used during init");

  // Commits
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid |-> commit_candidate_q)
  else $error("commit without a single order at the select stage");

  // A lookup that found no free way has rejected its order, so no insert can follow it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s5 && candidate_s5 && new_order_s5 && !found_s5 && (used_s5 != '1) |->
      !used_s5[free_way_s5])
  else $error("insert aimed at a used way");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s5 && candidate_s5 && new_order_s5 && (found_s5 || used_s5 == '1) |=>
      !(commit_valid && commit_insert))
  else $error("order inserted although its key was open or its set full");

  // Reasons
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_s5 |-> !$isunknown(
      ord_acct_reason_s5_o
  ) && !$isunknown(
      ord_acct_capacity_s5_o
  ))
  else $error("order reasons unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s5 && ord_acct_capacity_s5_o != '0 |->
      ord_acct_reason_s5_o == RsnNone && (ord_acct_capacity_s5_o & ~entry_valid_s5) == '0)
  else $error("full set reported next to a message reason or off the entry lane");

  // Queues. The hold leaves room for every write the pipeline may still issue.
  for (genvar bank = 0; bank < OrderBankCount; bank++) begin : g_bank
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bank_level[bank]) <= QueueDepth)
    else $error("bank %0d queue level out of range", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(bank_level[bank]) >= HoldLevel |-> ord_ing_hold_o)
    else $error("bank %0d queue past the hold level without a hold", bank);
  end

endmodule

bind ptr_ord ptr_ord_chk #(
    .Ways      (Ways),
    .QueueDepth(QueueDepth),
    .HoldLevel (HoldLevel)
) u_ord_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .init_busy_q           (init_busy_q),
    .ord_init_done_o       (ord_init_done_o),
    .lookup_s1             (lookup_s1),
    .commit_candidate_q    (commit_candidate_q),
    .commit_valid          (commit_valid),
    .commit_insert         (commit_q.insert),
    .bank_level            (bank_level),
    .ord_ing_hold_o        (ord_ing_hold_o),
    .valid_s5              (valid_s5),
    .new_order_s5          (ctx_s5.new_order),
    .found_s5              (view_s5.found),
    .used_s5               (view_s5.used),
    .free_way_s5           (free_way_s5),
    .candidate_s5          (candidate_s5),
    .ord_acct_reason_s5_o  (ord_acct_reason_s5_o),
    .ord_acct_capacity_s5_o(ord_acct_capacity_s5_o),
    .entry_valid_s5        (ctx_s5.entry_valid)
);

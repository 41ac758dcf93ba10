// Assertions for the account records and the select stage
module ptr_acct_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned AddrWidth = 6,
    parameter int unsigned CopyCount = 2,
    parameter int unsigned PendingDepth = 16,
    parameter int unsigned PendingIndexWidth = 4,
    parameter int unsigned PendingPtrWidth = 5,
    parameter int unsigned RecordWidth = 2,
    localparam int unsigned EntryWidth = AddrWidth + RecordWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic init_busy_q,
    input logic acct_init_done_o,
    input logic header_read_s1,
    input logic [AddrWidth-1:0] account_addr_s1,
    input logic update_valid_s1,
    input logic acct_ing_update_ready_o,

    input logic      [       EntryWidth-1:0]                      pending_q          [PendingDepth],
    input logic      [     PendingDepth-1:0][      CopyCount-1:0] pending_need_q,
    input logic      [  PendingPtrWidth-1:0]                      pending_level,
    input logic                                                   pending_push,
    input logic      [PendingIndexWidth-1:0]                      pending_write_index,
    input logic      [        CopyCount-1:0][PendingPtrWidth-1:0] copy_backlog,
    input logic      [        CopyCount-1:0]                      copy_read,
    input logic      [        CopyCount-1:0]                      copy_head_valid,
    input logic      [        CopyCount-1:0]                      copy_write_head,
    input logic      [        CopyCount-1:0]                      copy_write_update,
    input logic                                                   bypass_update,
    input logic                                                   bypass_hit_s1,
    input logic      [PendingIndexWidth-1:0]                      bypass_index_s1,
    input logic      [       EntryWidth-1:0]                      update_write_s1,
    input logic                                                   valid_s2,
    input logic                                                   first_s2,
    input logic                                                   bypass_hit_s2,
    input logic      [      RecordWidth-1:0]                      record_s2,

    input logic                     select_valid_s5,
    input logic     [LaneCount-1:0] entry_valid_s5,
    input reason_e                  msg_reason_s5,
    input logic     [LaneCount-1:0] ord_acct_capacity_s5_i,
    input logic     [LaneCount-1:0] acct_loop_squash_s5_o,
    input verdict_t                 acct_dec_verdict_s6_o
);

  // Init and updates
  assert property (@(posedge clk_i) disable iff (!rst_ni) acct_init_done_o |=> acct_init_done_o)
  else $error("init done fell outside reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !header_read_s1)
  else $error("header read during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !update_valid_s1)
  else $error("account update during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !acct_ing_update_ready_o |=> !update_valid_s1)
  else $error("account update taken while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_init_done_o && !acct_ing_update_ready_o |->
      32'(pending_level) + 32'(update_valid_s1) >= PendingDepth)
  else $error("update ready low with room in the pending store");

  // Pending store
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending_level) <= PendingDepth)
  else $error("pending store level out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_push |-> 32'(pending_level) < PendingDepth && pending_need_q[pending_write_index] == '0)
  else $error("pending entry pushed over a live one");

  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_head_valid[copy] == (copy_backlog[copy] != '0))
    else $error("copy %0d pointer out of step with the pending entries", copy);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_read[copy] |-> !copy_write_head[copy] && !copy_write_update[copy])
    else $error("copy %0d written in its read cycle", copy);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !copy_head_valid[copy] || !copy_write_update[copy])
    else $error("copy %0d took the new update ahead of an older entry", copy);

    // Parity leaves each copy free at least every second cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !init_busy_q && copy_head_valid[copy] && !copy_write_head[copy] |=>
        copy_write_head[copy])
    else $error("copy %0d left a pending entry for two cycles", copy);
  end

  // Bypass data stays in place until the lookup cycle
  logic [ EntryWidth-1:0] bypass_entry_s1;
  logic [RecordWidth-1:0] bypass_record_s1;
  logic [RecordWidth-1:0] bypass_record_s2;

  assign bypass_entry_s1  = bypass_update ? update_write_s1 : pending_q[bypass_index_s1];
  assign bypass_record_s1 = bypass_entry_s1[RecordWidth-1:0];

  always_ff @(posedge clk_i) begin
    bypass_record_s2 <= bypass_record_s1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_read_s1 && bypass_hit_s1 |->
      bypass_entry_s1[EntryWidth-1:RecordWidth] == account_addr_s1)
  else $error("bypass entry of another account");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_read_s1 && bypass_hit_s1 |=> valid_s2 && first_s2 && bypass_hit_s2 &&
      record_s2 == bypass_record_s2)
  else $error("bypass record changed before the lookup");

  // The squash is decided ahead of select and must still match the select stage's verdict
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_loop_squash_s5_o == (select_valid_s5 ? ({LaneCount{msg_reason_s5 != RsnNone}}
      | ord_acct_capacity_s5_i) : '0))
  else $error("loop squash differs from the message verdict");

  // Verdict
  assert property (@(posedge clk_i) disable iff (!rst_ni) acct_dec_verdict_s6_o.valid == $past(
      select_valid_s5
  ))
  else $error("verdict valid out of step with the beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_valid_s5 |=> (acct_dec_verdict_s6_o.entry_reject & ~$past(
      entry_valid_s5
  )) == '0)
  else $error("entry rejected on a lane without an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_dec_verdict_s6_o.valid && acct_dec_verdict_s6_o.msg_reason != RsnNone |->
      acct_dec_verdict_s6_o.entry_reject == '0)
  else $error("entries judged in a message rejected at message level");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acct_dec_verdict_s6_o.valid |-> !$isunknown(
      acct_dec_verdict_s6_o
  ))
  else $error("verdict unknown");

endmodule

bind ptr_acct ptr_acct_chk #(
    .AddrWidth        (AddrWidth),
    .CopyCount        (CopyCount),
    .PendingDepth     (PendingDepth),
    .PendingIndexWidth(PendingIndexWidth),
    .PendingPtrWidth  (PendingPtrWidth),
    .RecordWidth      (RecordWidth)
) u_acct_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .init_busy_q            (init_busy_q),
    .acct_init_done_o       (acct_init_done_o),
    .header_read_s1         (header_read_s1),
    .account_addr_s1        (account_addr_s1),
    .update_valid_s1        (update_valid_s1),
    .acct_ing_update_ready_o(acct_ing_update_ready_o),
    .pending_q              (pending_q),
    .pending_need_q         (pending_need_q),
    .pending_level          (pending_level),
    .pending_push           (pending_push),
    .pending_write_index    (pending_write_index),
    .copy_backlog           (copy_backlog),
    .copy_read              (copy_read),
    .copy_head_valid        (copy_head_valid),
    .copy_write_head        (copy_write_head),
    .copy_write_update      (copy_write_update),
    .bypass_update          (bypass_update),
    .bypass_hit_s1          (bypass_hit_s1),
    .bypass_index_s1        (bypass_index_s1),
    .update_write_s1        (update_write_s1),
    .valid_s2               (valid_s2),
    .first_s2               (first_s2),
    .bypass_hit_s2          (bypass_hit_s2),
    .record_s2              (record_s2),
    .select_valid_s5        (select_valid_s5),
    .entry_valid_s5         (select_in_s5.entry_valid),
    .msg_reason_s5          (verdict_s5.msg_reason),
    .ord_acct_capacity_s5_i (ord_acct_capacity_s5_i),
    .acct_loop_squash_s5_o  (acct_loop_squash_s5_o),
    .acct_dec_verdict_s6_o  (acct_dec_verdict_s6_o)
);

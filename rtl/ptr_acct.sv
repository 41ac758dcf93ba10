// Account records and the select stage
//
// We keep only the configured flag and the mode of each account, because the slot path reads the
// limits from its own copy. The records are kept in two single-port copies. A free-running parity
// flop picks the copy that a header beat reads in each cycle, so the other copy always has its
// port free for a write. An update is written to each copy in order, in the first cycle that copy
// is free, and is kept in a small pending store until both copies hold it. Until then every header
// read takes the newest pending record of its account instead of the RAM data. The select stage
// joins the account with the framer's message reason, the open-order checks and the lane reasons,
// and registers the verdict at edge 5.
module ptr_acct
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                        ing_acct_beat_s1_i,
    input update_t                      ing_acct_update_s1_i,
    input beat_t                        top_acct_beat_s4_i,
    input lane_result_t [LaneCount-1:0] lane_acct_result_s4_i,
    input reason_e                      ord_acct_reason_s5_i,
    input logic         [LaneCount-1:0] ord_acct_capacity_s5_i,
    input ord_replace_t [LaneCount-1:0] ord_acct_replace_s3_i,
    input logic         [LaneCount-1:0] loop_acct_reject_s5_i,
    input logic                         kill_acct_hit_s4_i,
    input logic                         thr_acct_reject_s4_i,

    output logic acct_thr_configured_s3_o,

    output logic     [LaneCount-1:0] acct_loop_squash_s5_o,
    output verdict_t                 acct_dec_verdict_s6_o,
    output logic                     acct_ing_update_ready_o,
    output logic                     acct_init_done_o
);

  typedef struct packed {
    logic valid;
    acct_mode_e mode;
  } acct_flags_t;

  localparam int unsigned RecordWidth = $bits(acct_flags_t);
  localparam int unsigned AddrWidth = $clog2(AccountCount);
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(AccountCount - 1);
  localparam int unsigned CopyCount = 2;

  // Each update costs two writes and a header in every cycle leaves one free port per cycle, so a
  // burst of updates falls behind by one entry every second edge. A full queue followed by commits
  // at the register file's rate, one every second edge, leaves up to UpdateQueueDepth entries
  // waiting, and twice that keeps ready high with room to spare.
  localparam int unsigned PendingDepth = 2 * UpdateQueueDepth;
  localparam int unsigned PendingIndexWidth = $clog2(PendingDepth);
  localparam int unsigned PendingPtrWidth = PendingIndexWidth + 1;

  if ((PendingDepth & (PendingDepth - 1)) != 0) begin : g_bad_pending_depth
    $error("ptr_acct needs a power-of-two pending store");
  end

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    acct_flags_t record;
  } acct_write_t;

  typedef struct packed {
    logic configured;
    acct_mode_e mode;
  } acct_info_t;

  // Init engine
  logic                 init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_addr_q != LastAddr;
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign acct_init_done_o = !init_busy_q;

  // Header read and update, cycle 1
  // Only the flags and the account of the beat are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                       beat_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  update_t                     update_s1;
  logic                        header_read_s1;
  logic                        account_range_error_s1;
  logic        [AddrWidth-1:0] account_addr_s1;
  logic                        update_valid_s1;
  acct_write_t                 update_write_s1;
  // Only the flag and the mode of the decoded record are kept
  /* verilator lint_off UNUSEDSIGNAL */
  acct_rec_t                   update_record_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_s1 = ing_acct_beat_s1_i;
  assign update_s1 = ing_acct_update_s1_i;

  assign header_read_s1 = beat_s1.valid && beat_s1.first;
  assign account_range_error_s1 = 32'(beat_s1.msg.header.account) >= AccountCount;
  assign account_addr_s1 = beat_s1.msg.header.account[AddrWidth-1:0];

  // Writes to an index past the table are dropped
  assign update_valid_s1 = (update_s1.kind == UpdAccount) && (32'(update_s1.index) < AccountCount);
  assign update_write_s1.addr = update_s1.index[AddrWidth-1:0];
  assign update_record_s1 = decode_acct(update_s1);
  assign update_write_s1.record.valid = update_record_s1.valid;
  assign update_write_s1.record.mode = update_record_s1.mode;

  // Copy parity
  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
    end
  end

  // Pending store
  acct_write_t                                                pending_q           [PendingDepth];
  logic        [     PendingDepth-1:0][        CopyCount-1:0] pending_need_q;
  logic        [  PendingPtrWidth-1:0]                        pending_write_ptr_q;
  logic        [        CopyCount-1:0][  PendingPtrWidth-1:0] copy_ptr_q;
  logic        [        CopyCount-1:0][  PendingPtrWidth-1:0] copy_backlog;
  logic        [  PendingPtrWidth-1:0]                        pending_level;
  logic        [PendingIndexWidth-1:0]                        pending_write_index;
  logic        [        CopyCount-1:0][PendingIndexWidth-1:0] copy_index;
  logic        [        CopyCount-1:0]                        copy_head_valid;
  acct_write_t                                                copy_head           [   CopyCount];

  assign pending_write_index = pending_write_ptr_q[PendingIndexWidth-1:0];

  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy_head
    assign copy_index[copy] = copy_ptr_q[copy][PendingIndexWidth-1:0];
    assign copy_backlog[copy] = pending_write_ptr_q - copy_ptr_q[copy];
    assign copy_head_valid[copy] = pending_need_q[copy_index[copy]][copy];
    assign copy_head[copy] = pending_q[copy_index[copy]];
  end

  assign pending_level = (copy_backlog[0] > copy_backlog[1]) ? copy_backlog[0] : copy_backlog[1];

  // Write choice per copy. A copy takes its oldest pending entry, or the new update when nothing
  // older waits for it, in every cycle it is not read.
  logic [CopyCount-1:0] copy_read;
  logic [CopyCount-1:0] copy_free;
  logic [CopyCount-1:0] copy_write_head;
  logic [CopyCount-1:0] copy_write_update;
  logic                 pending_push;

  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy_write
    assign copy_read[copy] = header_read_s1 && (parity_q == 1'(copy));
    assign copy_free[copy] = !init_busy_q && !copy_read[copy];
    assign copy_write_head[copy] = copy_free[copy] && copy_head_valid[copy];
    assign copy_write_update[copy] = copy_free[copy] && !copy_head_valid[copy] && update_valid_s1;
  end

  assign pending_push = update_valid_s1 && !(&copy_write_update);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_write_ptr_q <= '0;
    end else if (pending_push) begin
      pending_write_ptr_q <= pending_write_ptr_q + 1'b1;
    end
  end

  // A copy that took the new update directly skips its entry
  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy_ptr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_ptr_q[copy] <= '0;
      end else if (copy_write_head[copy] || (copy_write_update[copy] && pending_push)) begin
        copy_ptr_q[copy] <= copy_ptr_q[copy] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_need_q <= '0;
    end else begin
      for (int unsigned copy = 0; copy < CopyCount; copy++) begin
        if (copy_write_head[copy]) begin
          pending_need_q[copy_index[copy]][copy] <= 1'b0;
        end
      end
      if (pending_push) begin
        pending_need_q[pending_write_index] <= ~copy_write_update;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_push) begin
      pending_q[pending_write_index] <= update_write_s1;
    end
  end

  // Room for the update arriving now and for one more on the next edge
  assign acct_ing_update_ready_o = !init_busy_q
      && (32'(pending_level) + 32'(update_valid_s1) < PendingDepth);

  // Bypass. The newest pending entry of the account wins, and the new update is newer than all.
  // Only the entry index is registered, because the entry stays in place for the next cycle.
  logic [     PendingDepth-1:0] bypass_match;
  logic                         bypass_update;
  logic                         bypass_hit_s1;
  logic [PendingIndexWidth-1:0] bypass_index_s1;

  always_comb begin
    for (int unsigned entry = 0; entry < PendingDepth; entry++) begin
      bypass_match[entry] = (|pending_need_q[entry]) && (pending_q[entry].addr == account_addr_s1);
    end
  end

  assign bypass_update = update_valid_s1 && (update_write_s1.addr == account_addr_s1);
  assign bypass_hit_s1 = bypass_update || (|bypass_match);

  // Valid entries run from the oldest up to the write index, so the newest match is the highest
  // one below the write index, or failing that the highest one above it
  always_comb begin
    logic found_below;
    found_below = 1'b0;
    bypass_index_s1 = pending_write_index;
    if (!bypass_update) begin
      for (int unsigned entry = 0; entry < PendingDepth; entry++) begin
        if (bypass_match[entry]) begin
          if (PendingIndexWidth'(entry) < pending_write_index) begin
            bypass_index_s1 = PendingIndexWidth'(entry);
            found_below = 1'b1;
          end else if (!found_below) begin
            bypass_index_s1 = PendingIndexWidth'(entry);
          end
        end
      end
    end
  end

  // RAM copies, init first, then the header read, then a write
  logic [CopyCount-1:0][RecordWidth-1:0] copy_rdata;

  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy
    logic                   ram_request;
    logic                   ram_write;
    logic [  AddrWidth-1:0] ram_addr;
    logic [RecordWidth-1:0] ram_wdata;

    always_comb begin
      ram_request = 1'b0;
      ram_write   = 1'b0;
      ram_addr    = account_addr_s1;
      ram_wdata   = '0;
      if (init_busy_q) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_addr    = init_addr_q;
      end else if (copy_read[copy]) begin
        ram_request = 1'b1;
      end else if (copy_write_head[copy]) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_addr    = copy_head[copy].addr;
        ram_wdata   = copy_head[copy].record;
      end else if (copy_write_update[copy]) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_addr    = update_write_s1.addr;
        ram_wdata   = update_write_s1.record;
      end
    end

    ptr_ram_1p #(
        .Depth(AccountCount),
        .Width(RecordWidth)
    ) u_records (
        .clk_i  (clk_i),
        .req_i  (ram_request),
        .we_i   (ram_write),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(copy_rdata[copy])
    );
  end

  // Ingest registers
  logic                         valid_s2;
  logic                         first_s2;
  logic                         account_range_error_s2;
  logic                         read_copy_s2;
  logic                         bypass_hit_s2;
  logic [PendingIndexWidth-1:0] bypass_index_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= beat_s1.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_s1.valid) begin
      first_s2               <= beat_s1.first;
      account_range_error_s2 <= account_range_error_s1;
      read_copy_s2           <= parity_q;
      bypass_hit_s2          <= bypass_hit_s1;
      bypass_index_s2        <= bypass_index_s1;
    end
  end

  // Lookup, cycle 2
  acct_flags_t record_s2;
  acct_info_t  info_s2;
  acct_info_t  message_info_q;

  always_comb begin
    if (bypass_hit_s2) begin
      record_s2 = pending_q[bypass_index_s2].record;
    end else begin
      record_s2 = acct_flags_t'(copy_rdata[read_copy_s2]);
    end
  end

  always_comb begin
    if (first_s2) begin
      info_s2.configured = record_s2.valid && !account_range_error_s2;
      info_s2.mode       = record_s2.mode;
    end else begin
      info_s2 = message_info_q;
    end
  end

  // Later beats of the message reuse the header's account
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_info_q <= '0;
    end else if (valid_s2 && first_s2) begin
      message_info_q <= info_s2;
    end
  end

  // Account info down to the sum stage
  logic       valid_s3;
  acct_info_t info_s3;
  acct_info_t info_s4;

  assign acct_thr_configured_s3_o = info_s3.configured;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      info_s3 <= info_s2;
    end
  end

  // A replace must name the instrument and side of the order it replaces
  ord_replace_t [LaneCount-1:0] replace_s4;

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      info_s4    <= info_s3;
      replace_s4 <= ord_acct_replace_s3_i;
    end
  end

  // Sum stage, cycle 4. Every message-level reason that is known here is decided here, so the
  // squash of the loop at select comes from flops. Left for select are a fence set by the beat just
  // ahead and the open-order reasons, which both hang on that beat's verdict.
  typedef struct packed {
    logic first;
    logic ends;
    logic discard;
    logic frame_error;
    logic [15:0] account_id;
    logic [CountWidth-1:0] count;
    logic [7:0] msg_type;
    reason_e early_reason;
    acct_info_t account;
    logic [LaneCount-1:0] entry_valid;
    reason_e [LaneCount-1:0] lane_reason;
  } select_in_t;

  // Only the flags and reasons of the beat are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t      beat_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  select_in_t select_in_s4;
  logic       select_valid_s5;
  select_in_t select_in_s5;
  logic       early_reject_s5;
  logic       fence_hit_s5;
  logic       fenced_q;
  logic       killed_q;
  logic       throttled_q;
  logic       killed_s4;
  logic       throttled_s4;
  logic       fenced_s4;
  logic       replace_moved_s4;
  logic       replace_moved_s5;

  assign beat_s4 = top_acct_beat_s4_i;

  // The header's fence, kill and throttle verdicts hold for the whole message. A later beat right
  // behind its header takes the header's fence from the select stage.
  assign killed_s4 = beat_s4.first ? kill_acct_hit_s4_i : killed_q;
  assign throttled_s4 = beat_s4.first ? thr_acct_reject_s4_i : throttled_q;
  assign fenced_s4 = !beat_s4.first
      && ((select_valid_s5 && select_in_s5.first) ? fence_hit_s5 : fenced_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q    <= 1'b0;
      throttled_q <= 1'b0;
    end else if (beat_s4.valid && beat_s4.first) begin
      killed_q    <= kill_acct_hit_s4_i;
      throttled_q <= thr_acct_reject_s4_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= 1'b0;
    end else if (select_valid_s5 && select_in_s5.first) begin
      fenced_q <= fence_hit_s5;
    end
  end

  always_comb begin
    replace_moved_s4 = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      // Only the instrument and the whole side byte are compared
      /* verilator lint_off UNUSEDSIGNAL */
      order_entry_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      entry = order_entry_t'(beat_s4.data[lane*LaneWidth+:LaneWidth]);
      if (beat_s4.entry_valid[lane] && replace_s4[lane].valid
          && ((32'(replace_s4[lane].instrument) != entry.instrument)
          || (entry.side != {7'd0, replace_s4[lane].sell}))) begin
        replace_moved_s4 = 1'b1;
      end
    end
  end

  // Injected mass cancels carry no account and are never rejected
  always_comb begin
    select_in_s4.first       = beat_s4.first;
    select_in_s4.ends        = beat_s4.last || beat_s4.frame_error;
    select_in_s4.discard     = beat_s4.discard;
    select_in_s4.frame_error = beat_s4.frame_error;
    select_in_s4.account_id  = beat_s4.msg.header.account;
    select_in_s4.count       = beat_s4.msg.header.count;
    select_in_s4.msg_type    = beat_s4.msg.header.msg_type;
    select_in_s4.account     = info_s4;
    select_in_s4.entry_valid = beat_s4.entry_valid;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      select_in_s4.lane_reason[lane] = lane_acct_result_s4_i[lane].reason;
    end

    if (beat_s4.msg_reason != RsnNone) begin
      select_in_s4.early_reason = beat_s4.msg_reason;
    end else if (!info_s4.configured && !beat_s4.inject) begin
      select_in_s4.early_reason = RsnAccount;
    end else if (killed_s4 && !beat_s4.inject) begin
      select_in_s4.early_reason = RsnKill;
    end else if (throttled_s4 && !beat_s4.inject) begin
      select_in_s4.early_reason = RsnThrottle;
    end else if (fenced_s4 && !beat_s4.inject) begin
      select_in_s4.early_reason = RsnFence;
    end else begin
      select_in_s4.early_reason = RsnNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_s5 <= 1'b0;
      early_reject_s5 <= 1'b0;
    end else begin
      select_valid_s5  <= beat_s4.valid;
      early_reject_s5  <= beat_s4.valid && (select_in_s4.early_reason != RsnNone || replace_moved_s4);
      replace_moved_s5 <= beat_s4.valid && replace_moved_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_s4.valid) begin
      select_in_s5 <= select_in_s4;
    end
  end

  // Select stage, cycle 5
  verdict_t verdict_s5;
  logic     ord_reject_s5;

  assign ord_reject_s5 = ord_acct_reason_s5_i != RsnNone;

  always_comb begin
    verdict_s5.valid = select_valid_s5;
    verdict_s5.mode  = select_in_s5.account.configured ? select_in_s5.account.mode : ModeNeutralize;

    if (select_in_s5.early_reason != RsnNone) begin
      verdict_s5.msg_reason = select_in_s5.early_reason;
    end else if (fence_hit_s5) begin
      verdict_s5.msg_reason = RsnFence;
    end else if (ord_acct_reason_s5_i != RsnNone) begin
      verdict_s5.msg_reason = ord_acct_reason_s5_i;
    end else if (replace_moved_s5) begin
      verdict_s5.msg_reason = RsnUnknownId;
    end else begin
      verdict_s5.msg_reason = RsnNone;
    end

    // Static lane checks, then the open-order set
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      logic judged;
      reason_e lane_reason;
      judged = select_in_s5.entry_valid[lane] && (verdict_s5.msg_reason == RsnNone);
      lane_reason = select_in_s5.lane_reason[lane];
      if (lane_reason == RsnNone && ord_acct_capacity_s5_i[lane]) begin
        lane_reason = RsnCapacity;
      end
      verdict_s5.entry_reject[lane] = judged && (lane_reason != RsnNone);
      verdict_s5.entry_reason[lane] = judged ? lane_reason : RsnNone;
    end
  end

  // Squash of the loop. A message-level reason or a full open-order set keeps the loop from
  // charging the entry at all. It is the same condition as in the verdict, taken from flops.
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      acct_loop_squash_s5_o[lane] = early_reject_s5 || fence_hit_s5
          || (select_valid_s5 && (ord_reject_s5 || ord_acct_capacity_s5_i[lane]));
    end
  end

  // Fence behind messages whose writes are taken back. The loop's GROSS, LONG, SHORT and
  // CAPACITY rejects doom a reject-mode mass quote just as the lane reasons do.
  reason_e header_reason_s5;

  assign header_reason_s5 = verdict_s5.msg_reason;

  ptr_fence u_fence (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .acct_fence_valid_s5_i        (select_valid_s5 && !select_in_s5.discard),
      .acct_fence_first_s5_i        (select_in_s5.first),
      .acct_fence_end_s5_i          (select_in_s5.ends),
      .acct_fence_frame_error_s5_i  (select_in_s5.frame_error),
      .acct_fence_account_s5_i      (select_in_s5.account_id),
      .acct_fence_count_s5_i        (select_in_s5.count),
      .acct_fence_type_s5_i         (select_in_s5.msg_type),
      .acct_fence_mode_s5_i         (verdict_s5.mode),
      .acct_fence_header_reject_s5_i(header_reason_s5 != RsnNone),
      .acct_fence_entry_reject_s5_i ((|verdict_s5.entry_reject) || (|loop_acct_reject_s5_i)),
      .acct_fence_check_s4_i
      (beat_s4.valid && !beat_s4.discard && beat_s4.first && !beat_s4.inject),
      .acct_fence_check_account_s4_i(beat_s4.msg.header.account),
      .fence_acct_hit_s5_o          (fence_hit_s5)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_dec_verdict_s6_o <= '0;
    end else if (verdict_s5.valid || acct_dec_verdict_s6_o.valid) begin
      acct_dec_verdict_s6_o <= verdict_s5;
    end
  end

endmodule

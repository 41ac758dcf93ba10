// Open single-order table
//
// Orders are kept by account and client id in a 4-way table whose set is a hash of the key, and
// the set's low bits pick one of the banks. The first beat of every new order, cancel and replace
// reads its set in cycle 1, and the select stage turns the ways into DUPLICATE, UNKNOWN_ID or a
// full set. An accepted order reaches its bank's write queue in cycle 6, so a lookup also watches
// the orders decided while it travels from cycle 1 to 5 and folds in those that were accepted.
module ptr_ord
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                      ing_ord_beat_s1_i,
    input instr_rec_t [LaneCount-1:0] ref_ord_instr_s2_i,
    input verdict_t                   acct_ord_verdict_s6_i,

    output reason_e                 ord_acct_reason_s5_o,
    output logic    [LaneCount-1:0] ord_acct_capacity_s5_o,
    output ord_replace_t [LaneCount-1:0] ord_slot_replace_s3_o,
    output logic                    ord_ing_hold_o,
    output logic                    ord_init_done_o
);

  localparam int unsigned Ways = 4;
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam int unsigned SetCount = OrderCount / Ways;
  localparam int unsigned SetWidth = $clog2(SetCount);
  localparam int unsigned BankWidth = $clog2(OrderBankCount);
  localparam int unsigned Rows = SetCount / OrderBankCount;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(Rows - 1);
  localparam int unsigned ClientWidth = 32;

  // A bank that is read in every cycle never drains, so keys that all land in one bank can fill
  // its queue, and the hold then closes the ingress until it drains. Beyond the hold level the
  // queue must take one write per beat already accepted: five in the pipeline, the one in cycle 6
  // and the one accepted at the hold edge.
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned HoldLevel = QueueDepth - 8;

  if (SetCount * Ways != OrderCount || Rows * OrderBankCount != SetCount) begin : g_bad_shape
    $error("ptr_ord needs OrderCount to split evenly into sets and banks");
  end

  typedef struct packed {
    logic [AccountWidth-1:0] account;
    logic [ClientWidth-1:0]  client_id;
  } order_key_t;

  typedef struct packed {
    logic valid;
    order_key_t key;
    logic [InstrumentWidth-1:0] instrument;
    logic sell;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0] quantity;
    logic [MultiplierWidth-1:0] multiplier;
  } order_rec_t;

  localparam int unsigned RecordWidth = $bits(order_rec_t);

  // Per-beat context, every beat carries its message header
  typedef struct packed {
    logic first;
    logic new_order;
    logic cancel;
    logic replace;
    logic [LaneCount-1:0] entry_valid;
    order_key_t key;
    logic [SetWidth-1:0] set;
    logic [InstrumentWidth-1:0] instrument;
    logic sell;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0] quantity;
  } ord_beat_t;

  // What a lookup knows of its set. The matches name the order at the select stage, whose
  // outcome arrives one cycle later.
  typedef struct packed {
    logic found;
    logic [WayIndexWidth-1:0] found_way;
    logic [Ways-1:0] used;
    logic match_key;
    logic match_set;
  } ord_view_t;

  // Write leaving the select stage, applied when its verdict passes
  typedef struct packed {
    logic insert;
    logic [SetWidth-1:0] set;
    logic [WayIndexWidth-1:0] way;
    logic [LaneCount-1:0] entry_valid;
    order_rec_t record;
  } ord_write_t;

  // Init engine
  logic                init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_row_q != LastRow;
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign ord_init_done_o = !init_busy_q;

  // Commit, cycle 6
  logic       commit_candidate_q;
  ord_write_t commit_q;
  logic       commit_valid;
  // Only the message reason and the entry rejects tell whether the order passed
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t   verdict_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign verdict_s6 = acct_ord_verdict_s6_i;
  assign commit_valid = commit_candidate_q && verdict_s6.valid && (verdict_s6.msg_reason == RsnNone)
      && ((verdict_s6.entry_reject & commit_q.entry_valid) == '0);

  // Fold of the order decided in the cycle before
  function automatic ord_view_t fold_commit(ord_view_t view, logic valid, logic insert,
                                            logic [WayIndexWidth-1:0] way);
    ord_view_t folded;
    folded = view;
    if (valid && view.match_key) begin
      folded.found = 1'b1;
      folded.found_way = way;
    end
    if (valid && view.match_set && insert) begin
      folded.used[way] = 1'b1;
    end
    folded.match_key = 1'b0;
    folded.match_set = 1'b0;
    return folded;
  endfunction

  // Ingest, cycle 1
  // Only the header, the entry flags and the data are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                        beat_s1;
  order_entry_t                 entry_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         valid_s1;
  ord_beat_t                    ctx_s1;
  logic                         lookup_s1;
  logic         [BankWidth-1:0] bank_s1;
  logic         [ RowWidth-1:0] row_s1;

  assign beat_s1  = ing_ord_beat_s1_i;
  assign valid_s1 = beat_s1.valid;

  // A single order has one entry, so at most one lane is valid
  always_comb begin
    entry_s1 = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (beat_s1.entry_valid[lane]) begin
        entry_s1 = order_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
      end
    end
  end

  always_comb begin
    ctx_s1.first = beat_s1.first;
    ctx_s1.new_order = beat_s1.msg.header.msg_type == MsgNewOrder;
    ctx_s1.cancel = beat_s1.msg.header.msg_type == MsgCancel;
    ctx_s1.replace = beat_s1.msg.header.msg_type == MsgReplace;
    ctx_s1.entry_valid = beat_s1.entry_valid;
    ctx_s1.key.account = beat_s1.msg.header.account[AccountWidth-1:0];
    ctx_s1.key.client_id = beat_s1.msg.header.client_id;
    ctx_s1.set = beat_s1.msg.header.client_id[SetWidth-1:0]
        ^ beat_s1.msg.header.client_id[2*SetWidth-1:SetWidth]
        ^ SetWidth'(beat_s1.msg.header.account);
    ctx_s1.instrument = entry_s1.instrument[InstrumentWidth-1:0];
    ctx_s1.sell = entry_s1.side[0];
    ctx_s1.price = entry_s1.price;
    ctx_s1.quantity = entry_s1.qty;
  end

  assign lookup_s1 = valid_s1 && ctx_s1.first
      && (ctx_s1.new_order || ctx_s1.cancel || ctx_s1.replace);
  assign bank_s1 = ctx_s1.set[BankWidth-1:0];
  assign row_s1 = ctx_s1.set[SetWidth-1:BankWidth];

  // Beat pipeline
  logic                            valid_s2;
  logic                            valid_s3;
  logic                            valid_s4;
  logic                            valid_s5;
  logic                            lookup_s2;
  logic      [      BankWidth-1:0] bank_s2;
  ord_beat_t                       ctx_s2;
  ord_beat_t                       ctx_s3;
  ord_beat_t                       ctx_s4;
  ord_beat_t                       ctx_s5;
  logic      [MultiplierWidth-1:0] multiplier_s3;
  logic      [MultiplierWidth-1:0] multiplier_s4;
  logic      [MultiplierWidth-1:0] multiplier_s5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      ctx_s2    <= ctx_s1;
      lookup_s2 <= lookup_s1;
      bank_s2   <= bank_s1;
    end
    if (valid_s2) begin
      ctx_s3 <= ctx_s2;
    end
    if (valid_s3) begin
      ctx_s4        <= ctx_s3;
      multiplier_s4 <= multiplier_s3;
    end
    if (valid_s4) begin
      ctx_s5        <= ctx_s4;
      multiplier_s5 <= multiplier_s4;
    end
  end

  // Multiplier of the entry lane, as the lane judges it
  logic [MultiplierWidth-1:0] multiplier_s2;

  always_comb begin
    multiplier_s2 = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (ctx_s2.entry_valid[lane]) begin
        multiplier_s2 = ref_ord_instr_s2_i[lane].multiplier;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      multiplier_s3 <= multiplier_s2;
    end
  end

  // Order at the select stage, whose outcome every younger lookup folds in a cycle later
  logic                      candidate_s5;
  order_key_t                candidate_key;
  logic       [SetWidth-1:0] candidate_set;

  assign candidate_s5 = valid_s5 && (ctx_s5.new_order || ctx_s5.replace)
      && (ctx_s5.entry_valid != '0);
  assign candidate_key = ctx_s5.key;
  assign candidate_set = ctx_s5.set;

  function automatic ord_view_t match_candidate(ord_view_t view, order_key_t own_key,
                                                logic [SetWidth-1:0] own_set);
    ord_view_t matched;
    matched = view;
    matched.match_key = candidate_s5 && (own_key == candidate_key);
    matched.match_set = candidate_s5 && (own_set == candidate_set);
    return matched;
  endfunction

  // Banks
  logic [OrderBankCount-1:0][      Ways-1:0][RecordWidth-1:0] bank_rdata;
  logic [OrderBankCount-1:0][LevelWidth-1:0]                  bank_level;
  logic [OrderBankCount-1:0]                                  bank_hold;

  for (genvar bank = 0; bank < OrderBankCount; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    // The report path will take a write slot here, behind the order path
    assign bank_read  = lookup_s1 && (bank_s1 == BankWidth'(bank));
    assign bank_write = commit_valid && (commit_q.set[BankWidth-1:0] == BankWidth'(bank));

    ptr_ord_bank #(
        .Rows      (Rows),
        .Ways      (Ways),
        .Width     (RecordWidth),
        .QueueDepth(QueueDepth)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_busy_q),
        .init_row_i   (init_row_q),
        .read_valid_i (bank_read),
        .read_row_i   (row_s1),
        .read_data_o  (bank_rdata[bank]),
        .write_valid_i(bank_write),
        .write_row_i  (commit_q.set[SetWidth-1:BankWidth]),
        .write_way_i  (commit_q.way),
        .write_data_i (commit_q.record),
        .queue_level_o(bank_level[bank])
    );

    assign bank_hold[bank] = bank_level[bank] >= LevelWidth'(HoldLevel);
  end

  assign ord_ing_hold_o = |bank_hold;

  // Lookup, cycle 2
  ord_view_t view_s1;
  ord_view_t view_s2_q;
  ord_view_t view_s2;

  assign view_s1 = match_candidate('0, ctx_s1.key, ctx_s1.set);

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      view_s2_q <= view_s1;
    end
  end

  // Only the valid flag and the key of a way are compared
  /* verilator lint_off UNUSEDSIGNAL */
  order_rec_t way_record;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    view_s2 = view_s2_q;
    view_s2.found = 1'b0;
    view_s2.found_way = '0;
    view_s2.used = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      way_record = order_rec_t'(bank_rdata[bank_s2][way]);
      view_s2.used[way] = way_record.valid;
      if (way_record.valid && (way_record.key == ctx_s2.key)) begin
        view_s2.found = 1'b1;
        view_s2.found_way = WayIndexWidth'(way);
      end
    end
    if (!lookup_s2) begin
      view_s2 = view_s2_q;
    end
    view_s2 = match_candidate(fold_commit(view_s2, commit_valid, commit_q.insert, commit_q.way),
                              ctx_s2.key, ctx_s2.set);
  end

  // Resolve and sum, cycles 3 and 4
  ord_view_t view_s3_q;
  ord_view_t view_s3;
  ord_view_t view_s4_q;
  ord_view_t view_s4;
  ord_view_t view_s5_q;

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      view_s3_q <= view_s2;
    end
    if (valid_s3) begin
      view_s4_q <= view_s3;
    end
    if (valid_s4) begin
      view_s5_q <= view_s4;
    end
  end

  assign view_s3 = match_candidate(
      fold_commit(view_s3_q, commit_valid, commit_q.insert, commit_q.way), ctx_s3.key, ctx_s3.set
  );
  assign view_s4 = match_candidate(
      fold_commit(view_s4_q, commit_valid, commit_q.insert, commit_q.way), ctx_s4.key, ctx_s4.set
  );

  // Select, cycle 5. Later beats of a small-build order take the view its header had.
  ord_view_t                     view_s5;
  ord_view_t                     message_view_q;
  logic      [WayIndexWidth-1:0] free_way_s5;
  logic                          set_full_s5;

  always_comb begin
    if (ctx_s5.first) begin
      view_s5 = fold_commit(view_s5_q, commit_valid, commit_q.insert, commit_q.way);
    end else begin
      view_s5 = message_view_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5 && ctx_s5.first) begin
      message_view_q <= view_s5;
    end
  end

  always_comb begin
    free_way_s5 = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!view_s5.used[way]) begin
        free_way_s5 = WayIndexWidth'(way);
      end
    end
  end

  assign set_full_s5 = &view_s5.used;

  always_comb begin
    ord_acct_reason_s5_o = RsnNone;
    if (valid_s5 && ctx_s5.new_order && view_s5.found) begin
      ord_acct_reason_s5_o = RsnDuplicate;
    end else if (valid_s5 && (ctx_s5.cancel || ctx_s5.replace) && !view_s5.found) begin
      ord_acct_reason_s5_o = RsnUnknownId;
    end
  end

  // The replaced order is not handed to the slot path yet
  assign ord_slot_replace_s3_o = '0;

  assign ord_acct_capacity_s5_o = (valid_s5 && ctx_s5.new_order && !view_s5.found && set_full_s5)
      ? ctx_s5.entry_valid : '0;

  // Write of the order at the select stage
  ord_write_t write_s5;

  always_comb begin
    write_s5.insert = ctx_s5.new_order;
    write_s5.set = ctx_s5.set;
    write_s5.way = ctx_s5.new_order ? free_way_s5 : view_s5.found_way;
    write_s5.entry_valid = ctx_s5.entry_valid;
    write_s5.record.valid = 1'b1;
    write_s5.record.key = ctx_s5.key;
    write_s5.record.instrument = ctx_s5.instrument;
    write_s5.record.sell = ctx_s5.sell;
    write_s5.record.price = ctx_s5.price;
    write_s5.record.quantity = ctx_s5.quantity;
    write_s5.record.multiplier = multiplier_s5;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_candidate_q <= 1'b0;
    end else begin
      commit_candidate_q <= candidate_s5;
    end
  end

  always_ff @(posedge clk_i) begin
    if (candidate_s5) begin
      commit_q <= write_s5;
    end
  end

endmodule

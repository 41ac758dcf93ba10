// Open single-order table
//
// Orders are kept by account and client id in a 4-way table whose set is a hash of the key, and
// the set's low bits pick one of the banks. Each bank has a copy read by the first beat of every
// new order, cancel and replace and a copy read by single-order execution reports, and both
// take every write. A lookup folds in the table writes that land while it travels, and the
// verdicts it cannot see yet are handled by the conservative rules of the specification, so the
// reasons leave from flops at edge 4.
module ptr_ord
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_ord_pkg::*;
  import ptr_slot_pkg::slot_report_t;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                      ing_ord_beat_s1_i,
    input instr_rec_t [LaneCount-1:0] ref_ord_instr_s2_i,
    input verdict_t                   acct_ord_verdict_s6_i,

    input logic                            xrp_ord_valid_i,
    input report_type_e                    xrp_ord_type_i,
    input logic         [AccountWidth-1:0] xrp_ord_account_i,
    input logic         [            31:0] xrp_ord_client_i,
    input logic         [    QtyWidth-1:0] xrp_ord_quantity_i,

    output reason_e                      ord_acct_reason_s5_o,
    output logic         [LaneCount-1:0] ord_acct_capacity_s5_o,
    output ord_replace_t [LaneCount-1:0] ord_slot_replace_s3_o,
    output slot_report_t                 ord_xrp_report_o,
    output logic                         ord_xrp_unknown_o,
    output logic                         ord_ing_hold_o,
    output logic                         ord_init_done_o
);

  localparam int unsigned Ways = OrderWays;
  localparam int unsigned WayIndexWidth = OrderWayWidth;
  localparam int unsigned SetCount = OrderCount / Ways;
  localparam int unsigned SetWidth = OrderSetWidth;
  localparam int unsigned BankWidth = $clog2(OrderBankCount);
  localparam int unsigned Rows = SetCount / OrderBankCount;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(Rows - 1);
  localparam int unsigned RecordWidth = OrderRecordWidth;

  // Copies of each bank
  localparam int unsigned CopyOrder = 0;
  localparam int unsigned CopyReport = 1;
  localparam int unsigned Copies = 2;
  localparam int unsigned PortCommit = 0;
  localparam int unsigned PortReport = 1;
  localparam int unsigned WritePorts = 2;

  // A copy at the hold level closes the ingress one edge later, so the beats accepted up to then
  // still commit seven writes. Reports add four in those cycles while their own reads leave the
  // report copy only three drains, and afterwards a report's write can meet the next report's
  // read, which is one entry more.
  localparam int unsigned HoldLevel = 7;
  localparam int unsigned HoldMargin = (StageSelect + 2) + 4 - 3 + 1;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);

  if (SetCount * Ways != OrderCount || Rows * OrderBankCount != SetCount) begin : g_bad_shape
    $error("ptr_ord needs OrderCount to split evenly into sets and banks");
  end

  if (HoldLevel + HoldMargin > QueueDepth) begin : g_bad_queue
    $error("ptr_ord queue too shallow for its hold level");
  end

  // Per-beat context, every beat carries its message header
  typedef struct packed {
    logic first;
    logic new_order;
    logic cancel;
    logic replace;
    logic framer_ok;
    logic [LaneCount-1:0] entry_valid;
    order_key_t key;
    logic [SetWidth-1:0] set;
    logic [InstrumentWidth-1:0] instrument;
    logic sell;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0] quantity;
  } ord_beat_t;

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

  // Table writes of this cycle, a commit and a report update. They never name the same way.
  table_write_t commit_write;
  table_write_t report_write;

  function automatic ord_view_t fold_cycle(ord_view_t view, order_key_t key,
                                           logic [SetWidth-1:0] set, table_write_t commit,
                                           table_write_t report);
    return fold_write(fold_write(view, key, set, commit), key, set, report);
  endfunction

  // Ingest, cycle 1
  // Only the header, the flags, the framer reason and the data are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t        beat_s1;
  order_entry_t entry_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         valid_s1;
  ord_beat_t    ctx_s1;
  logic         lookup_s1;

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
    ctx_s1.framer_ok = beat_s1.msg_reason == RsnNone;
    ctx_s1.entry_valid = beat_s1.entry_valid;
    ctx_s1.key.account = beat_s1.msg.header.account[AccountWidth-1:0];
    ctx_s1.key.client_id = beat_s1.msg.header.client_id;
    ctx_s1.set = order_set(ctx_s1.key);
    ctx_s1.instrument = entry_s1.instrument[InstrumentWidth-1:0];
    ctx_s1.sell = entry_s1.side[0];
    ctx_s1.price = entry_s1.price;
    ctx_s1.quantity = entry_s1.qty;
  end

  assign lookup_s1 = valid_s1 && ctx_s1.first
      && (ctx_s1.new_order || ctx_s1.cancel || ctx_s1.replace);

  // Beat pipeline
  logic                      valid_s2;
  logic                      valid_s3;
  logic                      valid_s4;
  logic                      valid_s5;
  logic                      lookup_s2;
  logic                      lookup_s3;
  logic                      lookup_s4;
  ord_beat_t                 ctx_s2;
  ord_beat_t                 ctx_s3;
  ord_beat_t                 ctx_s4;
  // The select stage reads the key, the flags and the entry fields
  /* verilator lint_off UNUSEDSIGNAL */
  ord_beat_t                 ctx_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [BankWidth-1:0] bank_s2;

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
      bank_s2   <= ctx_s1.set[BankWidth-1:0];
    end
    if (valid_s2) begin
      ctx_s3    <= ctx_s2;
      lookup_s3 <= lookup_s2;
    end
    if (valid_s3) begin
      ctx_s4    <= ctx_s3;
      lookup_s4 <= lookup_s3;
    end
  end

  // Notional and unit notional of the entry lane, as the lane computes them
  logic [MultiplierWidth-1:0] multiplier_s2;
  logic [  NotionalWidth-1:0] notional_sum_s3;
  logic [  NotionalWidth-1:0] notional_carry_s3;
  logic [        UnitWidth:0] unit_sum_s3;
  logic [        UnitWidth:0] unit_carry_s3;
  logic [  NotionalWidth-1:0] notional_s4;
  logic [  NotionalWidth-1:0] notional_s5;
  logic [      UnitWidth-1:0] unit_s4;
  logic [      UnitWidth-1:0] unit_s5;

  always_comb begin
    multiplier_s2 = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (ctx_s2.entry_valid[lane]) begin
        multiplier_s2 = ref_ord_instr_s2_i[lane].multiplier;
      end
    end
  end

  ptr_mul #(
      .AWidth (PriceWidth),
      .BWidth (QtyWidth),
      .CWidth (MultiplierWidth),
      .ASigned(1'b1)
  ) u_notional_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     ({valid_s2, valid_s1}),
      .a_i      (ctx_s1.price),
      .b_i      (ctx_s1.quantity),
      .c_i      (multiplier_s2),
      .p_sum_o  (notional_sum_s3),
      .p_carry_o(notional_carry_s3)
  );

  ptr_mul #(
      .AWidth (PriceWidth),
      .BWidth (1),
      .CWidth (MultiplierWidth),
      .ASigned(1'b1)
  ) u_unit_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     ({valid_s2, valid_s1}),
      .a_i      (ctx_s1.price),
      .b_i      (1'b1),
      .c_i      (multiplier_s2),
      .p_sum_o  (unit_sum_s3),
      .p_carry_o(unit_carry_s3)
  );

  // The product of a 32-bit magnitude and a 16-bit multiplier fits UnitWidth bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UnitWidth:0] unit_total_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unit_total_s3 = unit_sum_s3 + unit_carry_s3;

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      notional_s4 <= notional_sum_s3 + notional_carry_s3;
      unit_s4     <= unit_total_s3[UnitWidth-1:0];
    end
    if (valid_s4) begin
      notional_s5 <= notional_s4;
      unit_s5     <= unit_s4;
    end
  end

  // Single-order reports
  logic                                 report_read_valid;
  logic [SetWidth-1:0]                  report_read_set;
  logic [    Ways-1:0][RecordWidth-1:0] report_row_s2;
  logic                                 report_race_s4;

  ptr_ord_report u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .xrp_ord_valid_i   (xrp_ord_valid_i),
      .xrp_ord_type_i    (xrp_ord_type_i),
      .xrp_ord_account_i (xrp_ord_account_i),
      .xrp_ord_client_i  (xrp_ord_client_i),
      .xrp_ord_quantity_i(xrp_ord_quantity_i),
      .read_valid_o      (report_read_valid),
      .read_set_o        (report_read_set),
      .read_row_i        (report_row_s2),
      .commit_write_i    (commit_write),
      .race_key_i        (ctx_s4.key),
      .race_o            (report_race_s4),
      .report_write_o    (report_write),
      .ord_xrp_report_o  (ord_xrp_report_o),
      .ord_xrp_unknown_o (ord_xrp_unknown_o)
  );

  // Banks
  logic [OrderBankCount-1:0][Copies-1:0][      Ways-1:0][RecordWidth-1:0] bank_rdata;
  logic [OrderBankCount-1:0][Copies-1:0][LevelWidth-1:0]                  bank_level;
  logic [OrderBankCount-1:0]                                              bank_hold;
  logic [     BankWidth-1:0]                                              report_bank_s2;

  for (genvar bank = 0; bank < OrderBankCount; bank++) begin : g_bank
    logic [    Copies-1:0]                    read_valid;
    logic [    Copies-1:0][     RowWidth-1:0] read_row;
    logic [WritePorts-1:0]                    write_valid;
    logic [WritePorts-1:0][     RowWidth-1:0] write_row;
    logic [WritePorts-1:0][WayIndexWidth-1:0] write_way;
    logic [WritePorts-1:0][  RecordWidth-1:0] write_data;

    assign read_valid[CopyOrder] = lookup_s1 && (ctx_s1.set[BankWidth-1:0] == BankWidth'(bank));
    assign read_row[CopyOrder] = ctx_s1.set[SetWidth-1:BankWidth];
    assign read_valid[CopyReport] = report_read_valid
        && (report_read_set[BankWidth-1:0] == BankWidth'(bank));
    assign read_row[CopyReport] = report_read_set[SetWidth-1:BankWidth];

    assign write_valid[PortCommit] = commit_write.valid
        && (commit_write.set[BankWidth-1:0] == BankWidth'(bank));
    assign write_row[PortCommit] = commit_write.set[SetWidth-1:BankWidth];
    assign write_way[PortCommit] = commit_write.way;
    assign write_data[PortCommit] = commit_write.record;
    assign write_valid[PortReport] = report_write.valid
        && (report_write.set[BankWidth-1:0] == BankWidth'(bank));
    assign write_row[PortReport] = report_write.set[SetWidth-1:BankWidth];
    assign write_way[PortReport] = report_write.way;
    assign write_data[PortReport] = report_write.record;

    ptr_ord_bank #(
        .Rows      (Rows),
        .Ways      (Ways),
        .Width     (RecordWidth),
        .Copies    (Copies),
        .WritePorts(WritePorts),
        .QueueDepth(QueueDepth),
        .SliceLow  ({32'(ReportSliceLow), 32'(OrderSliceLow)}),
        .SliceWidth({32'(ReportSliceWidth), 32'(OrderSliceWidth)})
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_busy_q),
        .init_row_i   (init_row_q),
        .read_valid_i (read_valid),
        .read_row_i   (read_row),
        .read_data_o  (bank_rdata[bank]),
        .write_valid_i(write_valid),
        .write_row_i  (write_row),
        .write_way_i  (write_way),
        .write_data_i (write_data),
        .queue_level_o(bank_level[bank])
    );

    always_comb begin
      bank_hold[bank] = 1'b0;
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        if (bank_level[bank][copy] >= LevelWidth'(HoldLevel)) bank_hold[bank] = 1'b1;
      end
    end
  end

  assign ord_ing_hold_o = |bank_hold;

  always_ff @(posedge clk_i) begin
    if (report_read_valid) begin
      report_bank_s2 <= report_read_set[BankWidth-1:0];
    end
  end

  assign report_row_s2 = bank_rdata[report_bank_s2][CopyReport];

  // Lookup, cycle 2
  ord_view_t view_s2;
  ord_view_t view_s3_q;

  always_comb begin
    view_s2 = '0;
    if (lookup_s2) begin
      view_s2 = fold_cycle(
        view_of_row(
          bank_rdata[bank_s2][CopyOrder], ctx_s2.key
        ),
        ctx_s2.key,
        ctx_s2.set,
        commit_write,
        report_write
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      view_s3_q <= view_s2;
    end
  end

  // Resolve, cycle 3. The entry beat of a small-build order takes the view its header left.
  ord_view_t view_s3;
  ord_view_t message_view_q;
  ord_view_t message_view;
  // The hand-over reads only the order's fields
  /* verilator lint_off UNUSEDSIGNAL */
  ord_view_t handover_view;
  /* verilator lint_on UNUSEDSIGNAL */
  ord_view_t header_view_s4;
  ord_view_t view_s4_q;

  order_key_t message_key_q;
  logic [SetWidth-1:0] message_set_q;

  assign view_s3 = fold_cycle(view_s3_q, ctx_s3.key, ctx_s3.set, commit_write, report_write);
  assign message_view = fold_cycle(
      message_view_q, message_key_q, message_set_q, commit_write, report_write
  );

  // A small-build entry right behind its header meets the header at cycle 4
  always_comb begin
    if (ctx_s3.first) begin
      handover_view = view_s3;
    end else if (valid_s4 && ctx_s4.first) begin
      handover_view = header_view_s4;
    end else begin
      handover_view = message_view;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      ord_slot_replace_s3_o[lane] = '0;
      if (valid_s3 && ctx_s3.replace && ctx_s3.entry_valid[lane] && handover_view.found) begin
        ord_slot_replace_s3_o[lane].valid = 1'b1;
        ord_slot_replace_s3_o[lane].sell = handover_view.record.sell;
        ord_slot_replace_s3_o[lane].instrument = handover_view.record.instrument;
        ord_slot_replace_s3_o[lane].quantity = handover_view.record.quantity;
        ord_slot_replace_s3_o[lane].notional = handover_view.record.notional;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      view_s4_q <= view_s3;
    end
  end

  // Sum, cycle 4. The beat at the select stage is undecided, and so is the one committing for
  // the hand-over of a large-build replace, so both count as the conservative rules say.
  typedef struct packed {
    logic ok;
    logic new_order;
    logic insert;
    order_key_t key;
    logic [SetWidth-1:0] set;
    logic [WayIndexWidth-1:0] way;
  } ord_flight_t;

  ord_flight_t                     flight_s5;
  // Two edges ahead only the key matters
  /* verilator lint_off UNUSEDSIGNAL */
  ord_flight_t                     flight_s6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            write_insert_s5_q;
  logic        [WayIndexWidth-1:0] write_way_s5_q;

  assign flight_s5.ok = valid_s5 && (ctx_s5.new_order || ctx_s5.replace)
      && (ctx_s5.entry_valid != '0) && ctx_s5.framer_ok && (ord_acct_reason_s5_o == RsnNone)
      && (ord_acct_capacity_s5_o == '0);
  assign flight_s5.new_order = ctx_s5.new_order;
  assign flight_s5.insert = write_insert_s5_q;
  assign flight_s5.key = ctx_s5.key;
  assign flight_s5.set = ctx_s5.set;
  assign flight_s5.way = write_way_s5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_s6_q <= '0;
    end else begin
      flight_s6_q <= flight_s5;
    end
  end

  ord_view_t                     view_s4;
  logic                          pending_new_s4;
  logic                          pending_any_s4;
  logic      [WayIndexWidth-1:0] free_way_s4;
  logic                          set_full_s4;
  reason_e                       header_reason_s4;
  logic                          header_capacity_s4;
  reason_e                       reason_s4;
  logic      [    LaneCount-1:0] capacity_s4;
  logic                          race_s4;
  reason_e                       message_reason_q;
  logic                          message_capacity_q;

  assign view_s4 = fold_cycle(view_s4_q, ctx_s4.key, ctx_s4.set, commit_write, report_write);

  always_comb begin
    header_view_s4 = view_s4;
    pending_new_s4 = flight_s5.ok && flight_s5.new_order && (flight_s5.key == ctx_s4.key);
    pending_any_s4 = (flight_s5.ok && (flight_s5.key == ctx_s4.key))
        || (flight_s6_q.ok && (flight_s6_q.key == ctx_s4.key));
    if (flight_s5.ok && flight_s5.insert && (flight_s5.set == ctx_s4.set)) begin
      header_view_s4.used[flight_s5.way] = 1'b1;
    end
  end

  always_comb begin
    free_way_s4 = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!header_view_s4.used[way]) begin
        free_way_s4 = WayIndexWidth'(way);
      end
    end
  end

  assign set_full_s4 = &header_view_s4.used;

  always_comb begin
    header_reason_s4   = RsnNone;
    header_capacity_s4 = 1'b0;
    if (ctx_s4.new_order && (header_view_s4.found || pending_new_s4)) begin
      header_reason_s4 = RsnDuplicate;
    end else if (ctx_s4.cancel && !(header_view_s4.found || pending_new_s4)) begin
      header_reason_s4 = RsnUnknownId;
    end else if (ctx_s4.replace && (!header_view_s4.found || pending_any_s4)) begin
      header_reason_s4 = RsnUnknownId;
    end else if (ctx_s4.new_order && set_full_s4) begin
      header_capacity_s4 = 1'b1;
    end
  end

  assign race_s4 = ctx_s4.replace && (ctx_s4.entry_valid != '0) && report_race_s4;

  always_comb begin
    reason_s4   = RsnNone;
    capacity_s4 = '0;
    if (valid_s4) begin
      reason_s4 = ctx_s4.first ? (lookup_s4 ? header_reason_s4 : RsnNone) : message_reason_q;
      if (reason_s4 == RsnNone && race_s4) begin
        reason_s4 = RsnUnknownId;
      end
      if (reason_s4 == RsnNone
          && (ctx_s4.first ? (lookup_s4 && header_capacity_s4) : message_capacity_q)) begin
        capacity_s4 = ctx_s4.entry_valid;
      end
    end
  end

  // The message view follows every table write until the next header takes it over
  always_ff @(posedge clk_i) begin
    if (valid_s4 && ctx_s4.first) begin
      message_key_q      <= ctx_s4.key;
      message_set_q      <= ctx_s4.set;
      message_view_q     <= header_view_s4;
      message_reason_q   <= lookup_s4 ? header_reason_s4 : RsnNone;
      message_capacity_q <= lookup_s4 && header_capacity_s4;
    end else begin
      message_view_q <= message_view;
    end
  end

  // Write of the entry beat, taken from the view of its message
  // The write takes the way, and for a replace the order's instrument and side
  /* verilator lint_off UNUSEDSIGNAL */
  ord_view_t write_view_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write_view_s4 = ctx_s4.first ? header_view_s4 : message_view;

  // A replace keeps the instrument and side of the order it takes over. A new order with a side
  // byte other than 0 or 1 fails SIDE and is never written, so bit 0 is enough there.
  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      ctx_s5 <= ctx_s4;
      if (ctx_s4.replace) begin
        ctx_s5.instrument <= write_view_s4.record.instrument;
        ctx_s5.sell       <= write_view_s4.record.sell;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_acct_reason_s5_o   <= RsnNone;
      ord_acct_capacity_s5_o <= '0;
    end else begin
      ord_acct_reason_s5_o   <= reason_s4;
      ord_acct_capacity_s5_o <= capacity_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      write_insert_s5_q <= ctx_s4.new_order;
      write_way_s5_q <= ctx_s4.new_order ? (ctx_s4.first ? free_way_s4 : free_way_of(
          write_view_s4.used
      )) : write_view_s4.found_way;
    end
  end

  // Select, cycle 5, and the commit in cycle 6
  logic                         candidate_s5;
  logic                         commit_candidate_q;
  logic                         commit_valid;
  // Only the message reason and the entry rejects tell whether the order passed
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                     verdict_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  table_write_t                 commit_q;
  logic         [LaneCount-1:0] commit_entry_valid_q;
  table_write_t                 write_s5;

  assign candidate_s5 = valid_s5 && (ctx_s5.new_order || ctx_s5.replace)
      && (ctx_s5.entry_valid != '0);

  always_comb begin
    write_s5 = '0;
    write_s5.valid = 1'b1;
    write_s5.set = ctx_s5.set;
    write_s5.way = write_way_s5_q;
    write_s5.record.valid = 1'b1;
    write_s5.record.key = ctx_s5.key;
    write_s5.record.instrument = ctx_s5.instrument;
    write_s5.record.sell = ctx_s5.sell;
    write_s5.record.quantity = ctx_s5.quantity;
    write_s5.record.unit = unit_s5;
    write_s5.record.notional = notional_s5;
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
      commit_q             <= write_s5;
      commit_entry_valid_q <= ctx_s5.entry_valid;
    end
  end

  assign verdict_s6 = acct_ord_verdict_s6_i;
  assign commit_valid = commit_candidate_q && verdict_s6.valid && (verdict_s6.msg_reason == RsnNone)
      && ((verdict_s6.entry_reject & commit_entry_valid_q) == '0);

  always_comb begin
    commit_write = commit_q;
    commit_write.valid = commit_valid;
  end


endmodule

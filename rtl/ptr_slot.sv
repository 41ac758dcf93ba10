// Quote-slot table, lookup, write-back and reports
//
// Each lane reads its own copy of the table at ingest, ptr_slot_lookup picks
// a way, and ptr_slot_resolve lays the writes still in flight over the row,
// so the headroom loop and the long and short checks see each slot settled up
// to the beat three ahead. Once the loop has decided, ptr_slot_write builds
// the parts of each slot record that change and sends them to every copy.
// Execution reports and host peeks use the report copy through
// ptr_slot_report and ptr_slot_peek, and report writes join the lane writes
// of their cycle.
module ptr_slot
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                         ing_slot_beat_s1_i,
    input update_t                       ing_slot_update_s1_i,
    input instr_rec_t    [LaneCount-1:0] ref_slot_instr_s2_i,
    input lane_result_t  [LaneCount-1:0] lane_slot_result_s4_i,
    input logic          [LaneCount-1:0] acct_slot_squash_s5_i,
    input verdict_t                      acct_slot_verdict_s6_i,
    input ord_replace_t  [LaneCount-1:0] ord_slot_replace_s3_i,
    input slot_report_t                  xrp_slot_report_i,
    input logic                          csr_slot_peek_valid_i,
    input peek_request_t                 csr_slot_peek_i,

    output logic         [LaneCount-1:0] slot_acct_reject_s5_o,
    output verdict_t                     slot_verdict_s6_o,
    output logic                         slot_ing_update_ready_o,
    output logic                         slot_ing_hold_o,
    output logic                         slot_init_done_o,
    output logic                         slot_csr_peek_done_o,
    output peek_result_t                 slot_csr_peek_o,
    output logic                         slot_stat_report_unknown_o,
    output logic                         slot_csr_fill_saturated_o
);

  localparam int unsigned WayCount = SlotWayCount;
  localparam int unsigned SetWidth = SlotSetWidth;

  // Mass quotes that may be taken back at once
  localparam int unsigned ReplayDepth = 16;

  localparam int unsigned UndoEntryWidth = $bits(slot_undo_entry_t);

  typedef struct packed {
    logic first;
    logic ends;
    logic frame_error;
    logic mass_quote;
    logic track;
    logic [SessionWidth-1:0] session;
    logic [VersionSequenceWidth-1:0] sequence_bits;
    logic [CountWidth-1:0] count;
  } beat_end_t;

  // Writes of the current cycle and of the one before
  slot_write_t  [SlotWriteCount-1:0] write_now;
  slot_write_t  [SlotWriteCount-1:0] write_prev1;

  // Ingest, cycle 1
  // Only the context, flags and entry words of the beat are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                             beat_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              beat_order_s1;
  logic                              beat_judged_s1;
  logic                              beat_reveal_s1;
  slot_ingest_t [     LaneCount-1:0] ingest_s1;
  entry_quote_t [     LaneCount-1:0] entry_quote_s1;

  assign beat_s1 = ing_slot_beat_s1_i;
  assign beat_order_s1 = (beat_s1.msg.header.msg_type == MsgNewOrder)
      || (beat_s1.msg.header.msg_type == MsgReplace);
  assign beat_judged_s1 = beat_s1.valid && !beat_s1.discard && !beat_s1.frame_error
      && !beat_s1.inject && (beat_s1.msg_reason == RsnNone)
      && (beat_order_s1 || beat_s1.msg.header.msg_type == MsgMassQuote);

  // The message of a kill abort passed the framer, so the entries of the beat that reveals it
  // touch their slots like any other. A framing error never leaves entries on its beat.
  assign beat_reveal_s1 = beat_s1.valid && beat_s1.frame_error && !beat_s1.discard
      && (beat_s1.msg_reason == RsnKill) && beat_s1.msg.header.msg_type == MsgMassQuote;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      // Prices, flags and reserved bytes belong to the lanes
      /* verilator lint_off UNUSEDSIGNAL */
      quote_entry_t quote;
      order_entry_t order;
      /* verilator lint_on UNUSEDSIGNAL */
      logic side_ok;
      quote = quote_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
      order = order_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
      side_ok = order.side[7:1] == '0;
      ingest_s1[lane].candidate = (beat_judged_s1 || beat_reveal_s1) && beat_s1.entry_valid[lane];
      ingest_s1[lane].touch_only = beat_reveal_s1;
      ingest_s1[lane].order = beat_order_s1;
      ingest_s1[lane].instrument_ok = quote.instrument < InstrumentCount;
      ingest_s1[lane].key.account = AccountWidth'(beat_s1.msg.header.account);
      ingest_s1[lane].key.instrument = InstrumentWidth'(quote.instrument);
      ingest_s1[lane].set = slot_set(ingest_s1[lane].key);
      ingest_s1[lane].quantity = '0;
      entry_quote_s1[lane] = '{
          bid_px: quote.bid_px,
          ask_px: quote.ask_px,
          version: {
            beat_s1.msg.header.seq_num[VersionWidth-EntryIndexWidth-1:0], beat_s1.entry_index[lane]
          },
          session: beat_s1.msg.header.session[SessionWidth-1:0]
      };
      // A side byte other than 0 or 1 leaves both quantities at zero, because
      // the new order fails SIDE and a replace finds no order
      if (beat_order_s1) begin
        ingest_s1[lane].quantity.order = 1'b1;
        ingest_s1[lane].quantity.sell  = side_ok && order.side[0];
        if (side_ok && order.side[0]) begin
          ingest_s1[lane].quantity.ask = order.qty;
        end else if (side_ok) begin
          ingest_s1[lane].quantity.bid = order.qty;
        end
      end else begin
        ingest_s1[lane].quantity.bid = quote.bid_qty;
        ingest_s1[lane].quantity.ask = quote.ask_qty;
      end
    end
  end

  // Message end flags down to the write stage. The message ends at the beat that revealed a
  // framing error, so a discarded beat that brings the ingress tlast must not end it again, or a
  // take-back would join the restore list and return its charge a second time.
  beat_end_t beat_end_s1;
  beat_end_t beat_end_s6;

  assign beat_end_s1 = '{
          first: beat_s1.first,
          ends: (beat_s1.last || beat_s1.frame_error) && !beat_s1.discard,
          frame_error: beat_s1.frame_error,
          mass_quote: beat_s1.msg.header.msg_type == MsgMassQuote,
          track: beat_judged_s1 && beat_s1.msg.header.msg_type == MsgMassQuote,
          session: beat_s1.msg.header.session[SessionWidth-1:0],
          sequence_bits: beat_s1.msg.header.seq_num[VersionSequenceWidth-1:0],
          count: beat_s1.msg.header.count
      };

  // Mass quotes that end in the stages up to the write stage, each of which may
  // still join the restore list
  localparam int unsigned EndStages = StageSelect + 1;

  logic [EndStages-1:0] mass_quote_end;
  logic [          2:0] ends_in_flight;

  assign mass_quote_end[0] = beat_s1.valid && !beat_s1.discard && beat_end_s1.ends
      && beat_end_s1.mass_quote;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mass_quote_end[EndStages-1:1] <= '0;
    end else begin
      mass_quote_end[EndStages-1:1] <= mass_quote_end[EndStages-2:0];
    end
  end

  assign ends_in_flight = 3'($countones(mass_quote_end));

  ptr_pipe #(
      .Width ($bits(beat_end_t)),
      .Stages(StageSelect)
  ) u_end_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .data_i(beat_end_s1),
      .data_o(beat_end_s6)
  );

  // Account limits. The gross limit only feeds the credit.
  /* verilator lint_off UNUSEDSIGNAL */
  acct_rec_t    account_record_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  loop_credit_t account_credit;
  logic         account_init_done;
  loop_credit_t slot_loop_credit;

  ptr_slot_account u_account (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .slot_account_read_s1_i    (beat_s1.valid && beat_s1.first),
      .slot_account_addr_s1_i    (AccountWidth'(beat_s1.msg.header.account)),
      .ing_account_update_s1_i   (ing_slot_update_s1_i),
      .account_slot_record_s2_o  (account_record_s2),
      .account_loop_credit_o     (account_credit),
      .account_ing_update_ready_o(slot_ing_update_ready_o),
      .account_init_done_o       (account_init_done)
  );

  // Table copies
  logic                                             store_init_done;
  logic                                             store_hold;
  logic                                             store_low;
  logic                                             return_hold;
  logic                                             return_go;
  logic             [  LaneCount-1:0]               read_valid_s1;
  logic             [  LaneCount-1:0][SetWidth-1:0] read_set_s1;
  slot_record_t     [  LaneCount-1:0][WayCount-1:0] read_row_s2;
  logic                                             report_read;
  logic             [   SetWidth-1:0]               report_read_set;
  slot_record_t     [   WayCount-1:0]               report_read_row;
  slot_write_t      [  LaneCount-1:0]               lane_write;
  slot_write_t                                      report_write;
  slot_write_t      [2*LaneCount-1:0]               restore_write;
  logic             [2*LaneCount-1:0]               restore_valid;
  slot_undo_entry_t [2*LaneCount-1:0]               restore_entry;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_valid_s1[lane] = ingest_s1[lane].candidate && ingest_s1[lane].instrument_ok;
      read_set_s1[lane]   = ingest_s1[lane].set;
    end
    for (int unsigned restore = 0; restore < 2 * LaneCount; restore++) begin
      restore_write[restore] = '0;
      restore_write[restore].valid = restore_valid[restore];
      restore_write[restore].parts = '{quote: 1'b1, holding: 1'b0};
      restore_write[restore].set = restore_entry[restore].id.set;
      restore_write[restore].way = restore_entry[restore].id.way;
      restore_write[restore].record.valid = restore_entry[restore].valid;
      restore_write[restore].record.account = restore_entry[restore].account;
      restore_write[restore].record.instrument = restore_entry[restore].instrument;
      restore_write[restore].record.quote = restore_entry[restore].quote;
    end
  end

  // The lane copies keep whole records
  slot_lane_view_t [LaneCount-1:0][WayCount-1:0] read_view_s2;

  function automatic slot_record_t view_record(input slot_lane_view_t view);
    slot_record_t result;
    result.valid = view.valid;
    result.account = view.account;
    result.instrument = view.instrument;
    result.quote = view.quote;
    result.holding = view.holding;
    return result;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned way = 0; way < WayCount; way++) begin
        read_row_s2[lane][way] = view_record(read_view_s2[lane][way]);
      end
    end
  end

  ptr_slot_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_s1_i    (read_valid_s1),
      .read_set_s1_i      (read_set_s1),
      .read_data_s2_o     (read_view_s2),
      .report_read_valid_i(report_read),
      .report_read_set_i  (report_read_set),
      .report_read_data_o (report_read_row),
      .write_i            (lane_write),
      .report_write_i     (report_write),
      .restore_i          (restore_write),
      .store_hold_o       (store_hold),
      .store_low_o        (store_low),
      .store_init_done_o  (store_init_done)
  );

  assign slot_init_done_o = store_init_done && account_init_done;
  assign slot_ing_hold_o  = store_hold || return_hold;
  assign return_go        = store_low;

  // Ingest registers
  logic                         valid_s2;
  logic                         first_s2;
  logic                         account_range_ok_s2;
  slot_ingest_t [LaneCount-1:0] ingest_s2;
  entry_quote_t [LaneCount-1:0] entry_quote_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= beat_s1.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_s1.valid) begin
      first_s2            <= beat_s1.first;
      account_range_ok_s2 <= 32'(beat_s1.msg.header.account) < AccountCount;
      ingest_s2           <= ingest_s1;
      entry_quote_s2      <= entry_quote_s1;
    end
  end

  // Lookup, cycle 2. Later beats reuse the header's account.
  beat_context_t context_s2;
  logic configured_s2;
  logic message_configured_q;
  acct_mode_e message_mode_q;
  logic [LimitWidth-1:0] long_limit_s2;
  logic [LimitWidth-1:0] short_limit_s2;
  logic [LimitWidth-1:0] message_long_q;
  logic [LimitWidth-1:0] message_short_q;

  always_comb begin
    if (first_s2) begin
      configured_s2   = account_record_s2.valid && account_range_ok_s2;
      context_s2.mode = account_record_s2.mode;
      long_limit_s2   = account_record_s2.long_limit;
      short_limit_s2  = account_record_s2.short_limit;
    end else begin
      configured_s2   = message_configured_q;
      context_s2.mode = message_mode_q;
      long_limit_s2   = message_long_q;
      short_limit_s2  = message_short_q;
    end
    if (!configured_s2) begin
      context_s2.mode = ModeNeutralize;
    end
    context_s2.first   = first_s2;
    context_s2.account = ingest_s2[0].key.account;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_configured_q <= 1'b0;
      message_mode_q       <= ModeNeutralize;
      message_long_q       <= '0;
      message_short_q      <= '0;
    end else if (valid_s2 && first_s2) begin
      message_configured_q <= configured_s2;
      message_mode_q       <= context_s2.mode;
      message_long_q       <= long_limit_s2;
      message_short_q      <= short_limit_s2;
    end
  end

  // Sets of the reports between arrival (r + 5) and write (r + 12). An empty
  // slot of such a set is not taken, because the report may still give it a
  // position.
  localparam int unsigned ReportStages = 7;

  typedef struct packed {
    logic valid;
    logic [SetWidth-1:0] set;
  } report_set_t;

  report_set_t [ReportStages-1:0] report_set_q;
  report_set_t                    report_set_r5;
  logic        [   LaneCount-1:0] report_busy_s2;

  assign report_set_r5 = '{
          valid: xrp_slot_report_i.valid,
          set:
          slot_set
          (
              '{account: xrp_slot_report_i.account, instrument: xrp_slot_report_i.instrument}
          )
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_set_q <= '0;
    end else begin
      report_set_q <= {report_set_q[ReportStages-2:0], report_set_r5};
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      report_busy_s2[lane] = report_set_r5.valid && report_set_r5.set == ingest_s2[lane].set;
      for (int unsigned stage = 0; stage < ReportStages; stage++) begin
        if (report_set_q[stage].valid && report_set_q[stage].set == ingest_s2[lane].set) begin
          report_busy_s2[lane] = 1'b1;
        end
      end
    end
  end

  // Way choice
  slot_tag_t    [LaneCount-1:0][WayCount-1:0] row_tag_s2;
  logic         [LaneCount-1:0]               instr_valid_s2;
  slot_lookup_t [LaneCount-1:0]               lookup_s3;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      instr_valid_s2[lane] = ref_slot_instr_s2_i[lane].valid;
      for (int unsigned way = 0; way < WayCount; way++) begin
        row_tag_s2[lane][way] = '{
            valid: read_row_s2[lane][way].valid,
            empty: slot_empty(read_row_s2[lane][way]),
            key: '{
                account: read_row_s2[lane][way].account,
                instrument: read_row_s2[lane][way].instrument
            }
        };
      end
    end
  end

  ptr_slot_lookup u_lookup (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .slot_lookup_valid_s2_i     (valid_s2),
      .slot_lookup_configured_s2_i(configured_s2),
      .slot_lookup_ingest_s2_i    (ingest_s2),
      .report_lookup_busy_s2_i    (report_busy_s2),
      .ref_lookup_instr_valid_s2_i(instr_valid_s2),
      .store_lookup_row_s2_i      (row_tag_s2),
      .lookup_slot_result_s3_o    (lookup_s3)
  );

  // Resolve, cycle 3
  logic                                                   valid_s4;
  beat_context_t                                          context_s4;
  logic              [LaneCount-1:0]                      judge_s4;
  logic              [LaneCount-1:0]                      capacity_s4;
  lane_write_t       [LaneCount-1:0]                      write_info_s4;
  slot_relation_t    [LaneCount-1:0]                      relation_s4;
  quantity_reasons_t [LaneCount-1:0]                      quantity_reason_s4;
  logic              [LaneCount-1:0][  NotionalWidth-1:0] replaced_notional_s4;
  logic              [LaneCount-1:0]                      order_s2;
  logic              [LaneCount-1:0][MultiplierWidth-1:0] multiplier_s2;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      order_s2[lane] = ingest_s2[lane].order;
      multiplier_s2[lane] = ref_slot_instr_s2_i[lane].multiplier;
    end
  end

  ptr_slot_resolve u_resolve (
      .clk_i                              (clk_i),
      .rst_ni                             (rst_ni),
      .slot_resolve_valid_s2_i            (valid_s2),
      .slot_resolve_context_s2_i          (context_s2),
      .slot_resolve_long_limit_s2_i       (long_limit_s2),
      .slot_resolve_short_limit_s2_i      (short_limit_s2),
      .slot_resolve_order_s2_i            (order_s2),
      .slot_resolve_row_s2_i              (read_row_s2),
      .slot_resolve_quote_s2_i            (entry_quote_s2),
      .slot_resolve_multiplier_s2_i       (multiplier_s2),
      .lookup_resolve_result_s3_i         (lookup_s3),
      .ord_resolve_replace_s3_i           (ord_slot_replace_s3_i),
      .write_resolve_prev1_i              (write_prev1),
      .write_resolve_now_i                (write_now),
      .resolve_slot_valid_s4_o            (valid_s4),
      .resolve_slot_context_s4_o          (context_s4),
      .resolve_slot_judge_s4_o            (judge_s4),
      .resolve_slot_capacity_s4_o         (capacity_s4),
      .resolve_slot_write_info_s4_o       (write_info_s4),
      .resolve_slot_relation_s4_o         (relation_s4),
      .resolve_slot_quantity_reason_s4_o  (quantity_reason_s4),
      .resolve_slot_replaced_notional_s4_o(replaced_notional_s4)
  );

  // Sum stage outputs, cycle 4
  slot_beat_t                 slot_loop_beat_s4;
  slot_lane_t [LaneCount-1:0] slot_loop_lane_s4;

  assign slot_loop_beat_s4 = '{
          valid: valid_s4,
          first: context_s4.first,
          mode: context_s4.mode,
          account: context_s4.account
      };

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_loop_lane_s4[lane] = '0;
      slot_loop_lane_s4[lane].judge = judge_s4[lane];
      slot_loop_lane_s4[lane].order = judge_s4[lane] && write_info_s4[lane].quantity.order;
      slot_loop_lane_s4[lane].touch = write_info_s4[lane].touch;
      slot_loop_lane_s4[lane].capacity = capacity_s4[lane];
      slot_loop_lane_s4[lane].same_slot = relation_s4[lane].same_slot;
      slot_loop_lane_s4[lane].prev1_valid = relation_s4[lane].prev1_valid;
      slot_loop_lane_s4[lane].prev1_lane = relation_s4[lane].prev1_lane;
      slot_loop_lane_s4[lane].prev2_valid = relation_s4[lane].prev2_valid;
      slot_loop_lane_s4[lane].prev2_lane = relation_s4[lane].prev2_lane;
      slot_loop_lane_s4[lane].base = write_info_s4[lane].touch ?
          write_info_s4[lane].settled.quote.notional : replaced_notional_s4[lane];
      slot_loop_lane_s4[lane].quantity_prev1_valid = relation_s4[lane].quantity_prev1_valid;
      slot_loop_lane_s4[lane].quantity_prev1_lane = relation_s4[lane].quantity_prev1_lane;
      slot_loop_lane_s4[lane].quantity_prev2_valid = relation_s4[lane].quantity_prev2_valid;
      slot_loop_lane_s4[lane].quantity_prev2_lane = relation_s4[lane].quantity_prev2_lane;
      slot_loop_lane_s4[lane].quantity_reason = quantity_reason_s4[lane];
    end
  end

  // Headroom loop
  // The new headroom and the doom flag of the verdict are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  loop_verdict_t                     loop_verdict_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed   [HeadroomWidth-1:0] loop_peek_headroom;
  logic          [ AccountWidth-1:0] loop_peek_account;
  loop_value_t                       loop_charge_s7;
  loop_credit_t                      report_credit;
  loop_credit_t                      slot_loop_report_credit;

  ptr_acct_loop u_acct_loop (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_loop_beat_s4_i      (slot_loop_beat_s4),
      .slot_loop_lane_s4_i      (slot_loop_lane_s4),
      .lane_loop_result_s4_i    (lane_slot_result_s4_i),
      .acct_loop_credit_i       (slot_loop_credit),
      .acct_loop_report_credit_i(slot_loop_report_credit),
      .acct_loop_squash_s5_i    (acct_slot_squash_s5_i),
      .acct_loop_peek_account_i (loop_peek_account),
      .loop_acct_peek_headroom_o(loop_peek_headroom),
      .loop_acct_reject_s5_o    (slot_acct_reject_s5_o),
      .loop_acct_verdict_s6_o   (loop_verdict_s6),
      .loop_acct_charge_s7_o    (loop_charge_s7)
  );

  // Entry verdicts. The account unit's static and open-order reasons come
  // first, and the loop adds CAPACITY, LONG, SHORT and GROSS for entries that
  // passed them.
  always_comb begin
    slot_verdict_s6_o = acct_slot_verdict_s6_i;
    if (acct_slot_verdict_s6_i.msg_reason == RsnNone) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (!acct_slot_verdict_s6_i.entry_reject[lane] && loop_verdict_s6.entry_reject[lane]) begin
          slot_verdict_s6_o.entry_reject[lane] = 1'b1;
          slot_verdict_s6_o.entry_reason[lane] = loop_verdict_s6.entry_reason[lane];
        end
      end
    end
  end

  // Entry notional down to the write stage
  logic [LaneCount-1:0][NotionalWidth-1:0] notional_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      notional_s4[lane] = (lane_slot_result_s4_i[lane].bid_present ?
          lane_slot_result_s4_i[lane].bid_notional : '0)
          + (lane_slot_result_s4_i[lane].ask_present ?
          lane_slot_result_s4_i[lane].ask_notional : '0);
    end
  end

  // Write stage, cycle 6
  logic                                              valid_s6;
  logic                                              squash_s6;
  logic               [LaneCount-1:0]                order_s6;
  logic               [LaneCount-1:0]                undo_append_s6;
  slot_undo_entry_t   [LaneCount-1:0]                undo_entry_s6;
  slot_write_t                                       report_pending;
  slot_lane_holding_t [LaneCount-1:0]                lane_holding;
  slot_open_parts_t   [LaneCount-1:0]                change_s5;
  logic               [          4:0][LaneCount-1:0] report_touch;
  slot_id_t           [          4:0][LaneCount-1:0] report_touch_id;

  ptr_slot_write u_write (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .slot_write_valid_s4_i      (valid_s4),
      .slot_write_info_s4_i       (write_info_s4),
      .slot_write_notional_s4_i   (notional_s4),
      .loop_write_decision_s6_i   (loop_verdict_s6.entry_write),
      .return_write_squash_s6_i   (squash_s6),
      .report_write_pending_i     (report_pending),
      .report_write_write_i       (report_write),
      .write_slot_lane_write_o    (lane_write),
      .write_slot_lane_holding_o  (lane_holding),
      .write_slot_change_s5_o     (change_s5),
      .write_slot_now_o           (write_now),
      .write_slot_prev1_o         (write_prev1),
      .write_slot_valid_s6_o      (valid_s6),
      .write_slot_order_s6_o      (order_s6),
      .write_slot_undo_append_s6_o(undo_append_s6),
      .write_slot_undo_entry_s6_o (undo_entry_s6),
      .write_slot_touch_o         (report_touch),
      .write_slot_touch_id_o      (report_touch_id)
  );

  logic                          report_store_read;
  logic          [ SetWidth-1:0] report_store_set;
  slot_message_t [ReplayDepth:0] report_undecided;

  ptr_slot_report #(
      .ReplayDepth(ReplayDepth)
  ) u_report (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .xrp_report_report_i        (xrp_slot_report_i),
      .report_store_read_r9_o     (report_store_read),
      .report_store_set_r9_o      (report_store_set),
      .store_report_row_r10_i     (report_read_row),
      .slot_report_lane_write_i   (lane_write),
      .slot_report_lane_holding_i (lane_holding),
      .slot_report_change_s5_i    (change_s5),
      .slot_report_restore_write_i(restore_write),
      .slot_report_touch_i        (report_touch),
      .slot_report_touch_id_i     (report_touch_id),
      .slot_report_undecided_i    (report_undecided),
      .report_slot_pending_o      (report_pending),
      .report_slot_write_o        (report_write),
      .report_loop_credit_o       (report_credit),
      .report_stat_unknown_o      (slot_stat_report_unknown_o),
      .report_csr_saturated_o     (slot_csr_fill_saturated_o)
  );

  // Host peek
  ptr_slot_peek u_peek (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .csr_peek_valid_i    (csr_slot_peek_valid_i),
      .csr_peek_request_i  (csr_slot_peek_i),
      .report_peek_read_i  (report_store_read),
      .report_peek_set_i   (report_store_set),
      .store_peek_row_i    (report_read_row),
      .loop_peek_headroom_i(loop_peek_headroom),
      .peek_store_read_o   (report_read),
      .peek_store_set_o    (report_read_set),
      .peek_loop_account_o (loop_peek_account),
      .peek_csr_done_o     (slot_csr_peek_done_o),
      .peek_csr_result_o   (slot_csr_peek_o)
  );

  // Squash and take-back
  slot_message_t message_s6;

  assign message_s6 = '{
          valid: beat_end_s6.track,
          account: loop_verdict_s6.account,
          session: beat_end_s6.session,
          sequence_bits: beat_end_s6.sequence_bits
      };

  ptr_slot_return #(
      .EntryWidth (UndoEntryWidth),
      .ReplayDepth(ReplayDepth)
  ) u_return (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .slot_return_valid_s6_i      (valid_s6),
      .slot_return_first_s6_i      (beat_end_s6.first),
      .slot_return_ends_s6_i       (beat_end_s6.ends),
      .slot_return_frame_error_s6_i(beat_end_s6.frame_error),
      .slot_return_mass_quote_s6_i (beat_end_s6.mass_quote),
      .slot_return_count_s6_i      (beat_end_s6.count),
      .slot_return_order_s6_i      (order_s6),
      .acct_return_reason_s6_i     (acct_slot_verdict_s6_i.msg_reason),
      .acct_return_reject_s6_i     (acct_slot_verdict_s6_i.entry_reject),
      .slot_return_reject_s6_i     (slot_verdict_s6_o.entry_reject),
      .loop_return_write_s6_i      (loop_verdict_s6.entry_write),
      .loop_return_mode_s6_i       (loop_verdict_s6.mode),
      .loop_return_account_s6_i    (loop_verdict_s6.account),
      .loop_return_charge_s7_i     (loop_charge_s7),
      .slot_return_track_s6_i      (beat_end_s6.track),
      .slot_return_message_s6_i    (message_s6),
      .slot_return_append_s6_i     (undo_append_s6),
      .slot_return_entry_s6_i      (undo_entry_s6),
      .store_return_low_i          (return_go),
      .slot_return_ends_in_flight_i(ends_in_flight),
      .account_return_credit_i     (account_credit),
      .report_return_credit_i      (report_credit),
      .return_slot_squash_s6_o     (squash_s6),
      .return_loop_credit_o        (slot_loop_credit),
      .return_loop_report_credit_o (slot_loop_report_credit),
      .return_store_restore_o      (restore_valid),
      .return_store_entry_o        (restore_entry),
      .return_report_undecided_o   (report_undecided),
      .return_ing_hold_o           (return_hold)
  );
endmodule

// Quote-slot table, lookup, write-back and reports
//
// Each lane reads its own copy of the table at ingest, ptr_slot_lookup picks
// a way, and the resolve stage lays the writes still in flight over the row,
// so the headroom loop and the long and short checks see each slot settled up
// to the beat three ahead. Once the loop has decided, the write stage builds
// the parts of each slot record that change and sends them to every copy.
// Execution reports and host peeks use the report copy through
// ptr_slot_report, and report writes join the lane writes of their cycle.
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
    output logic                         slot_stat_report_unknown_o
);

  localparam int unsigned WayCount = SlotWayCount;
  localparam int unsigned WayWidth = SlotWayWidth;
  localparam int unsigned SetWidth = SlotSetWidth;


  // The lanes' writes of a cycle, then the report's
  localparam int unsigned WriteCount = LaneCount + 1;

  // Mass quotes that may be taken back at once
  localparam int unsigned ReplayDepth = 16;

  // The undo log keeps the quote part alone, because a restore never writes
  // the holding part
  typedef struct packed {
    slot_id_t id;
    logic valid;
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t quote;
  } undo_entry_t;

  localparam int unsigned UndoEntryWidth = $bits(undo_entry_t);

  // Quote fields an entry writes besides its quantities
  typedef struct packed {
    logic signed [PriceWidth-1:0] bid_px;
    logic signed [PriceWidth-1:0] ask_px;
    logic [VersionWidth-1:0] version;
    logic [SessionWidth-1:0] session;
  } entry_quote_t;

  // Lane state from resolve to the write stage
  typedef struct packed {
    logic touch;
    logic order;
    logic last;
    logic [LaneCount-1:0] same_slot;
    slot_key_t key;
    slot_id_t id;
    quantity_entry_t quantity;
    entry_quote_t quote;
    logic [MultiplierWidth-1:0] multiplier;
    ord_replace_t replace;
    slot_record_t settled;
  } lane_write_t;

  typedef struct packed {
    logic first;
    acct_mode_e mode;
    logic [AccountWidth-1:0] account;
  } beat_context_t;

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

  // Only valid and key take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(input slot_record_t record, input slot_key_t key);
    return record.valid && record.account == key.account && record.instrument == key.instrument;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Writes of the current cycle and of the two before, laid over older data
  slot_write_t [WriteCount-1:0] write_now;
  slot_write_t [WriteCount-1:0] write_prev1_q;
  slot_write_t [WriteCount-1:0] write_prev2_q;

  function automatic slot_record_t lay_over(input slot_record_t record, input slot_id_t id,
                                            input slot_write_t [WriteCount-1:0] writes);
    slot_record_t result;
    result = record;
    for (int unsigned index = 0; index < WriteCount; index++) begin
      result = slot_write_over(result, id, writes[index]);
    end
    return result;
  endfunction

  // Ingest, cycle 1
  // Only the context, flags and entry words of the beat are used here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                        beat_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         beat_order_s1;
  logic                         beat_judged_s1;
  slot_ingest_t [LaneCount-1:0] ingest_s1;
  entry_quote_t [LaneCount-1:0] entry_quote_s1;

  assign beat_s1 = ing_slot_beat_s1_i;
  assign beat_order_s1 = (beat_s1.msg.header.msg_type == MsgNewOrder)
      || (beat_s1.msg.header.msg_type == MsgReplace);
  assign beat_judged_s1 = beat_s1.valid && !beat_s1.discard && !beat_s1.frame_error
      && !beat_s1.inject && (beat_s1.msg_reason == RsnNone)
      && (beat_order_s1 || beat_s1.msg.header.msg_type == MsgMassQuote);

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      // Prices, flags and reserved bytes belong to the lanes
      /* verilator lint_off UNUSEDSIGNAL */
      quote_entry_t quote;
      order_entry_t order;
      /* verilator lint_on UNUSEDSIGNAL */
      quote = quote_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
      order = order_entry_t'(beat_s1.data[lane*LaneWidth+:LaneWidth]);
      ingest_s1[lane].candidate = beat_judged_s1 && beat_s1.entry_valid[lane];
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
      if (beat_order_s1) begin
        ingest_s1[lane].quantity.order = 1'b1;
        ingest_s1[lane].quantity.sell  = order.side != '0;
        if (order.side != '0) begin
          ingest_s1[lane].quantity.ask = order.qty;
        end else begin
          ingest_s1[lane].quantity.bid = order.qty;
        end
      end else begin
        ingest_s1[lane].quantity.bid = quote.bid_qty;
        ingest_s1[lane].quantity.ask = quote.ask_qty;
      end
    end
  end

  // Message end flags down to the write stage
  beat_end_t beat_end_s1;
  beat_end_t beat_end_s6;

  assign beat_end_s1 = '{
          first: beat_s1.first,
          ends: beat_s1.last || beat_s1.frame_error,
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
  logic                                       store_init_done;
  logic                                       store_hold;
  logic                                       store_low;
  logic                                       return_hold;
  logic                                       return_go;
  logic         [LaneCount-1:0]               read_valid_s1;
  logic         [LaneCount-1:0][SetWidth-1:0] read_set_s1;
  slot_record_t [LaneCount-1:0][WayCount-1:0] read_row_s2;
  logic                                       report_read;
  logic         [ SetWidth-1:0]               report_read_set;
  slot_record_t [ WayCount-1:0]               report_read_row;
  slot_write_t  [LaneCount-1:0]               lane_write;
  slot_write_t                                report_write;
  slot_write_t  [2*LaneCount-1:0]             restore_write;
  logic         [2*LaneCount-1:0]             restore_valid;
  undo_entry_t  [2*LaneCount-1:0]             restore_entry;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_valid_s1[lane] = ingest_s1[lane].candidate && ingest_s1[lane].instrument_ok;
      read_set_s1[lane] = ingest_s1[lane].set;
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

  assign write_now = {report_write, lane_write};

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
          set: slot_set('{account: xrp_slot_report_i.account,
                          instrument: xrp_slot_report_i.instrument})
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
  slot_lookup_t [LaneCount-1:0]               lookup_s2;
  slot_lookup_t [LaneCount-1:0]               lookup_s3;
  slot_record_t [LaneCount-1:0]               row_record_s2;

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
      row_record_s2[lane] = read_row_s2[lane][lookup_s2[lane].id.way];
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
      .lookup_slot_result_s2_o    (lookup_s2),
      .lookup_slot_result_s3_o    (lookup_s3)
  );

  // Lookup registers
  logic                                                valid_s3;
  beat_context_t                                       context_s3;
  logic          [LimitWidth-1:0]                      long_limit_s3;
  logic          [LimitWidth-1:0]                      short_limit_s3;
  logic          [ LaneCount-1:0]                      order_s3;
  slot_record_t  [ LaneCount-1:0]                      row_record_s3;
  entry_quote_t  [ LaneCount-1:0]                      entry_quote_s3;
  logic          [ LaneCount-1:0][MultiplierWidth-1:0] multiplier_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      context_s3     <= context_s2;
      long_limit_s3  <= long_limit_s2;
      short_limit_s3 <= short_limit_s2;
      row_record_s3  <= row_record_s2;
      entry_quote_s3 <= entry_quote_s2;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        multiplier_s3[lane] <= ref_slot_instr_s2_i[lane].multiplier;
      end
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        order_s3[lane] <= ingest_s2[lane].order;
      end
    end
  end

  // Resolve, cycle 3. The row data holds the writes up to the beat five
  // ahead, the previous cycle's writes are the beat four ahead and this
  // cycle's are the beat three ahead.
  lane_write_t     [LaneCount-1:0]                write_info_s3;
  logic            [LaneCount-1:0]                judge_s3;
  logic            [LaneCount-1:0]                touch_s3;
  logic            [LaneCount-1:0]                order_slot_s3;
  logic            [LaneCount-1:0]                relate_judge_s3;
  logic            [LaneCount-1:0][SlotWidth-1:0] slot_s3;
  quantity_entry_t [LaneCount-1:0]                quantity_s3;
  slot_quantity_t  [LaneCount-1:0]                settled_quantity_s3;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      judge_s3[lane] = lookup_s3[lane].judge;
      touch_s3[lane] = lookup_s3[lane].slot_ok && !order_s3[lane];
      order_slot_s3[lane] = lookup_s3[lane].slot_ok && order_s3[lane];
      relate_judge_s3[lane] = lookup_s3[lane].slot_ok;
      slot_s3[lane] = SlotWidth'(lookup_s3[lane].id);
      quantity_s3[lane] = lookup_s3[lane].quantity;
      if (ord_slot_replace_s3_i[lane].valid) begin
        quantity_s3[lane].replaced = ord_slot_replace_s3_i[lane].quantity;
      end
    end
  end

  // Notional of the order a replace takes over, the old value of its gross check
  logic [LaneCount-1:0][NotionalWidth-1:0] replaced_notional_s4;

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        replaced_notional_s4[lane] <= ord_slot_replace_s3_i[lane].valid ?
            ord_slot_replace_s3_i[lane].notional : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_record_t record;
      record = '0;
      if (same_key(row_record_s3[lane], lookup_s3[lane].key)) begin
        record = row_record_s3[lane];
      end
      record = lay_over(record, lookup_s3[lane].id, write_prev1_q);
      record = lay_over(record, lookup_s3[lane].id, write_now);
      if (!same_key(record, lookup_s3[lane].key)) begin
        record = '0;
      end
      settled_quantity_s3[lane] = '{
          position: record.holding.position,
          open_buy: record.holding.open_buy,
          open_sell: record.holding.open_sell,
          live_bid: record.quote.live_bid,
          live_ask: record.quote.live_ask
      };

      write_info_s3[lane].touch = touch_s3[lane];
      write_info_s3[lane].order = order_slot_s3[lane];
      write_info_s3[lane].last = touch_s3[lane];
      write_info_s3[lane].same_slot = '0;
      for (int unsigned other = 0; other < LaneCount; other++) begin
        if (touch_s3[other] && lookup_s3[other].id == lookup_s3[lane].id) begin
          if (other < lane) begin
            write_info_s3[lane].same_slot[other] = 1'b1;
          end else if (other > lane) begin
            write_info_s3[lane].last = 1'b0;
          end
        end
      end
      write_info_s3[lane].key = lookup_s3[lane].key;
      write_info_s3[lane].id = lookup_s3[lane].id;
      write_info_s3[lane].quantity = quantity_s3[lane];
      write_info_s3[lane].quote = entry_quote_s3[lane];
      write_info_s3[lane].multiplier = multiplier_s3[lane];
      write_info_s3[lane].replace = ord_slot_replace_s3_i[lane];
      write_info_s3[lane].settled = record;
    end
  end

  // Lane relations and the long and short checks
  quantity_effect_t  [LaneCount-1:0] quantity_far_s3;
  quantity_effect_t  [LaneCount-1:0] quantity_near_s3;
  slot_relation_t    [LaneCount-1:0] relation_s4;
  quantity_reasons_t [LaneCount-1:0] quantity_reason_s4;

  ptr_slot_relate u_relate (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_relate_valid_s3_i   (valid_s3),
      .slot_relate_judge_s3_i   (relate_judge_s3),
      .slot_relate_order_s3_i   (order_slot_s3),
      .slot_relate_touch_s3_i   (touch_s3),
      .slot_relate_slot_s3_i    (slot_s3),
      .slot_relate_quantity_s3_i(quantity_s3),
      .relate_quantity_far_s3_o (quantity_far_s3),
      .relate_quantity_near_s3_o(quantity_near_s3),
      .relate_loop_relation_s4_o(relation_s4)
  );

  ptr_slot_quantity u_quantity (
      .clk_i                         (clk_i),
      .slot_quantity_valid_s3_i      (valid_s3),
      .slot_quantity_long_limit_s3_i (long_limit_s3),
      .slot_quantity_short_limit_s3_i(short_limit_s3),
      .slot_quantity_entry_s3_i      (quantity_s3),
      .slot_quantity_settled_s3_i    (settled_quantity_s3),
      .slot_quantity_far_s3_i        (quantity_far_s3),
      .slot_quantity_near_s3_i       (quantity_near_s3),
      .quantity_slot_reason_s4_o     (quantity_reason_s4)
  );

  // Resolve registers
  logic                          valid_s4;
  beat_context_t                 context_s4;
  logic          [LaneCount-1:0] judge_s4;
  logic          [LaneCount-1:0] capacity_s4;
  lane_write_t   [LaneCount-1:0] write_info_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      context_s4    <= context_s3;
      judge_s4      <= judge_s3;
      write_info_s4 <= write_info_s3;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        capacity_s4[lane] <= lookup_s3[lane].capacity;
      end
    end
  end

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

  ptr_acct_loop u_acct_loop (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_loop_beat_s4_i      (slot_loop_beat_s4),
      .slot_loop_lane_s4_i      (slot_loop_lane_s4),
      .lane_loop_result_s4_i    (lane_slot_result_s4_i),
      .acct_loop_credit_i       (slot_loop_credit),
      .acct_loop_report_credit_i(report_credit),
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

  logic                                           valid_s5;
  lane_write_t [LaneCount-1:0]                    write_info_s5;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s5;
  logic                                           valid_s6;
  logic                                           squash_s6;
  lane_write_t [LaneCount-1:0]                    write_info_s6;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      write_info_s5 <= write_info_s4;
      notional_s5   <= notional_s4;
    end
    if (valid_s5) begin
      write_info_s6 <= write_info_s5;
      notional_s6   <= notional_s5;
    end
  end

  // Write stage, cycle 6. The settled record gets the writes of the two
  // beats ahead and the holding part a report writes in this cycle, then the
  // lane's own outcome. Only the last lane on a slot writes its quote, and a
  // rejected quote on a slot that nobody has written yet leaves no slot
  // behind. A quote write names the quote part, an order write the holding
  // part, and a write that creates the slot names both, so a way taken over
  // from a freed slot starts with nothing held.
  logic        [LaneCount-1:0] write_decision_s6;
  logic        [LaneCount-1:0] undo_append_s6;
  slot_write_t                 report_pending;
  undo_entry_t [LaneCount-1:0] undo_entry_s6;

  assign write_decision_s6 = loop_verdict_s6.entry_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      lane_write_t info;
      slot_record_t current;
      slot_record_t record;
      logic earlier_write;
      info = write_info_s6[lane];
      current = lay_over(info.settled, info.id, write_prev2_q);
      current = lay_over(current, info.id, write_prev1_q);
      current = slot_write_over(current, info.id, report_pending);
      // A way taken over from an empty slot of another key starts from nothing
      if (!same_key(current, info.key)) begin
        current = '0;
      end
      earlier_write = |(info.same_slot & write_decision_s6);
      record = current;
      record.valid = 1'b1;
      record.account = info.key.account;
      record.instrument = info.key.instrument;
      lane_write[lane] = '0;
      lane_write[lane].set = info.id.set;
      lane_write[lane].way = info.id.way;
      lane_write[lane].parts.holding = !current.valid;
      if (!current.valid) begin
        record.holding = '0;
      end
      // A slot created here comes back holding the key and an empty quote
      undo_entry_s6[lane] = '{
          id: info.id,
          valid: 1'b1,
          account: info.key.account,
          instrument: info.key.instrument,
          quote: current.quote
      };
      if (!current.valid) begin
        undo_entry_s6[lane].quote = '0;
        undo_entry_s6[lane].quote.closed = 1'b1;
      end
      if (valid_s6 && !squash_s6 && info.touch && info.last) begin
        record.quote = '{
            bid_px: info.quote.bid_px,
            ask_px: info.quote.ask_px,
            live_bid: '0,
            live_ask: '0,
            multiplier: info.multiplier,
            notional: '0,
            version: info.quote.version,
            session: info.quote.session,
            closed: 1'b0
        };
        if (write_decision_s6[lane]) begin
          record.quote.notional = notional_s6[lane];
          record.quote.live_bid = info.quantity.bid;
          record.quote.live_ask = info.quantity.ask;
          lane_write[lane].valid = 1'b1;
          lane_write[lane].parts.quote = 1'b1;
        end else if (current.valid || earlier_write) begin
          lane_write[lane].valid = 1'b1;
          lane_write[lane].parts.quote = 1'b1;
        end
      end else if (valid_s6 && !squash_s6 && info.order && write_decision_s6[lane]) begin
        // A slot that an order creates holds no quote and a closed version
        if (!current.valid) begin
          record.quote = '0;
          record.quote.closed = 1'b1;
          lane_write[lane].parts.quote = 1'b1;
        end
        record.holding.open_buy = record.holding.open_buy + OpenWidth'(info.quantity.bid);
        record.holding.open_sell = record.holding.open_sell + OpenWidth'(info.quantity.ask);
        record.holding.open_notional = record.holding.open_notional + notional_s6[lane];
        // The account unit drops a replace that names another instrument or side, so a
        // replace that writes here always takes its order out of this slot
        if (info.replace.valid) begin
          if (info.replace.sell) begin
            record.holding.open_sell = record.holding.open_sell - OpenWidth'(info.replace.quantity);
          end else begin
            record.holding.open_buy = record.holding.open_buy - OpenWidth'(info.replace.quantity);
          end
          record.holding.open_notional = record.holding.open_notional - info.replace.notional;
        end
        lane_write[lane].valid = 1'b1;
        lane_write[lane].parts.holding = 1'b1;
      end
      lane_write[lane].record = record;
      undo_append_s6[lane] = lane_write[lane].valid && info.touch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_prev1_q <= '0;
      write_prev2_q <= '0;
    end else begin
      write_prev1_q <= write_now;
      write_prev2_q <= write_prev1_q;
    end
  end

  // Execution reports. The slots touched by the beats in cycles 4 to 8 are
  // those of the beats accepted at r + 8 down to r + 4.
  logic     [4:0][LaneCount-1:0] report_touch;
  slot_id_t [4:0][LaneCount-1:0] report_touch_id;
  logic     [1:0][LaneCount-1:0] touch_late_q;
  slot_id_t [1:0][LaneCount-1:0] touch_id_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_late_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        touch_late_q[0][lane] <= valid_s6 && write_info_s6[lane].touch;
      end
      touch_late_q[1] <= touch_late_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      touch_id_late_q[0][lane] <= write_info_s6[lane].id;
    end
    touch_id_late_q[1] <= touch_id_late_q[0];
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      report_touch[0][lane]    = valid_s4 && write_info_s4[lane].touch;
      report_touch_id[0][lane] = write_info_s4[lane].id;
      report_touch[1][lane]    = valid_s5 && write_info_s5[lane].touch;
      report_touch_id[1][lane] = write_info_s5[lane].id;
      report_touch[2][lane]    = valid_s6 && write_info_s6[lane].touch;
      report_touch_id[2][lane] = write_info_s6[lane].id;
      report_touch[3][lane]    = touch_late_q[0][lane];
      report_touch_id[3][lane] = touch_id_late_q[0][lane];
      report_touch[4][lane]    = touch_late_q[1][lane];
      report_touch_id[4][lane] = touch_id_late_q[1][lane];
    end
  end

  logic                           report_store_read;
  logic          [SetWidth-1:0]   report_store_set;
  slot_message_t [ReplayDepth:0]  report_undecided;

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
      .slot_report_restore_write_i(restore_write),
      .slot_report_touch_i        (report_touch),
      .slot_report_touch_id_i     (report_touch_id),
      .slot_report_undecided_i    (report_undecided),
      .report_slot_pending_o      (report_pending),
      .report_slot_write_o        (report_write),
      .report_loop_credit_o       (report_credit),
      .report_stat_unknown_o      (slot_stat_report_unknown_o)
  );

  // Host peek. It reads the report copy in a cycle the report path leaves
  // free and the headroom through the loop's peek port.
  logic                         peek_busy_q;
  logic                         peek_read_q;
  peek_request_t                peek_request_q;
  logic                         peek_read;
  slot_key_t                    peek_key;
  logic                         peek_in_range;
  logic                         peek_found;
  logic          [WayWidth-1:0] peek_way;

  assign peek_key = '{
          account: AccountWidth'(peek_request_q.account),
          instrument: InstrumentWidth'(peek_request_q.instrument)
      };
  assign peek_in_range = 32'(peek_request_q.account) < AccountCount
      && 32'(peek_request_q.instrument) < InstrumentCount;
  assign peek_read = peek_busy_q && !peek_read_q && !report_store_read;
  assign report_read = report_store_read || peek_read;
  assign report_read_set = report_store_read ? report_store_set : slot_set(peek_key);
  assign loop_peek_account = peek_key.account;

  always_comb begin
    peek_found = 1'b0;
    peek_way   = '0;
    for (int unsigned way = WayCount; way > 0; way--) begin
      if (same_key(report_read_row[way-1], peek_key)) begin
        peek_found = peek_in_range;
        peek_way   = WayWidth'(way - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_busy_q          <= 1'b0;
      peek_read_q          <= 1'b0;
      slot_csr_peek_done_o <= 1'b0;
    end else begin
      slot_csr_peek_done_o <= peek_read_q;
      if (peek_read_q) begin
        peek_busy_q <= 1'b0;
        peek_read_q <= 1'b0;
      end else if (peek_read) begin
        peek_read_q <= 1'b1;
      end else if (csr_slot_peek_valid_i && !peek_busy_q) begin
        peek_busy_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_slot_peek_valid_i && !peek_busy_q) begin
      peek_request_q <= csr_slot_peek_i;
    end
    if (peek_read_q) begin
      slot_csr_peek_o.found    <= peek_found;
      slot_csr_peek_o.headroom <= loop_peek_headroom;
      slot_csr_peek_o.record   <= peek_found ? report_read_row[peek_way] : '0;
    end
  end

  // Squash and take-back
  logic          [LaneCount-1:0] order_s6;
  slot_message_t                 message_s6;

  assign message_s6 = '{
          valid: beat_end_s6.track,
          account: loop_verdict_s6.account,
          session: beat_end_s6.session,
          sequence_bits: beat_end_s6.sequence_bits
      };

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      order_s6[lane] = write_info_s6[lane].order;
    end
  end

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
      .return_slot_squash_s6_o     (squash_s6),
      .return_loop_credit_o        (slot_loop_credit),
      .return_store_restore_o      (restore_valid),
      .return_store_entry_o        (restore_entry),
      .return_report_undecided_o   (report_undecided),
      .return_ing_hold_o           (return_hold)
  );
endmodule

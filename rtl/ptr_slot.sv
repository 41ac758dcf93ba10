// Quote-slot table, lookup and write-back
//
// A slot is keyed by account and instrument and lives in one of four ways of
// a set picked by a hash of the key. Every lane reads its own copy of the
// lane fields at ingest, and the lookup stage (ptr_slot_lookup) picks a way.
// The resolve stage lays the writes of the beats three and four ahead over
// the RAM data, so the headroom loop and the long and short checks see each
// slot settled up to the beat three ahead. The loop sits here too, and its
// entry verdicts are joined to the account unit's at cycle 6. Once the loop
// has decided, the write stage builds each new slot record and sends it to
// every copy.
module ptr_slot
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                        ing_slot_beat_s1_i,
    input update_t                      ing_slot_update_s1_i,
    input instr_rec_t   [LaneCount-1:0] ref_slot_instr_s2_i,
    input lane_result_t [LaneCount-1:0] lane_slot_result_s4_i,
    input logic         [LaneCount-1:0] acct_slot_squash_s5_i,
    input verdict_t                     acct_slot_verdict_s6_i,
    input ord_replace_t [LaneCount-1:0] ord_slot_replace_s3_i,
    input slot_report_t                 xrp_slot_report_i,
    input logic                         csr_slot_peek_valid_i,
    input peek_request_t                csr_slot_peek_i,

    output logic     [LaneCount-1:0] slot_acct_reject_s5_o,
    output verdict_t                 slot_verdict_s6_o,
    output logic                     slot_ing_update_ready_o,
    output logic                     slot_ing_hold_o,
    output logic                     slot_init_done_o,
    output logic                     slot_csr_peek_done_o,
    output peek_result_t             slot_csr_peek_o,
    output logic                     slot_stat_report_unknown_o
);

  localparam int unsigned WayCount = SlotWayCount;
  localparam int unsigned SetWidth = SlotSetWidth;

  typedef struct packed {
    logic valid;
    slot_key_t key;
    logic [NotionalWidth-1:0] notional;
    slot_quantity_t quantity;
  } slot_record_t;

  localparam int unsigned RecordWidth = $bits(slot_record_t);

  typedef struct packed {
    logic valid;
    slot_id_t id;
    slot_record_t record;
  } slot_write_t;

  typedef struct packed {
    slot_id_t id;
    slot_record_t record;
  } undo_entry_t;

  localparam int unsigned UndoEntryWidth = $bits(undo_entry_t);

  // Lane state from resolve to the write stage
  typedef struct packed {
    logic touch;
    logic order;
    logic last;
    logic [LaneCount-1:0] same_slot;
    slot_key_t key;
    slot_id_t id;
    quantity_entry_t quantity;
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
    logic [CountWidth-1:0] count;
  } beat_end_t;

  function automatic logic [SetWidth-1:0] slot_set(input slot_key_t key);
    logic [SetWidth-1:0] account_bits;
    account_bits = '0;
    for (
        int unsigned bit_index = 0; bit_index < AccountWidth && bit_index < SetWidth; bit_index++
    ) begin
      account_bits[SetWidth-1-bit_index] = key.account[bit_index];
    end
    return SetWidth'(key.instrument) ^ account_bits;
  endfunction

  // Writes of the current cycle and of the two before, laid over older data
  slot_write_t [LaneCount-1:0] write_now;
  slot_write_t [LaneCount-1:0] write_prev1_q;
  slot_write_t [LaneCount-1:0] write_prev2_q;

  function automatic slot_record_t lay_over(input slot_record_t record, input slot_id_t id,
                                            input slot_write_t [LaneCount-1:0] writes);
    slot_record_t result;
    result = record;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (writes[lane].valid && writes[lane].id == id) begin
        result = writes[lane].record;
      end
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
      if (beat_order_s1) begin
        ingest_s1[lane].quantity.order = 1'b1;
        ingest_s1[lane].quantity.sell = order.side != '0;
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
          count: beat_s1.msg.header.count
      };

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

  // Lane copies. A small bridge packs this unit's records into the store's
  // record type, whose lane view holds every field kept here. The report
  // copy's ports are tied off until reports reach the slot path.
  logic                                                          store_init_done;
  logic                                                          store_hold;
  logic                                                          store_low;
  logic                                                          return_hold;
  logic        [LaneCount-1:0]                                   read_valid_s1;
  logic        [LaneCount-1:0][   SetWidth-1:0]                  read_set_s1;
  logic        [LaneCount-1:0][   WayCount-1:0][RecordWidth-1:0] read_data_s2;
  logic        [LaneCount-1:0]                                   restore_valid;
  undo_entry_t [LaneCount-1:0]                                   restore_entry;

  ptr_slot_pkg::slot_write_t [LaneCount-1:0]                 store_write;
  ptr_slot_pkg::slot_write_t [LaneCount-1:0]                 store_restore;
  slot_lane_view_t           [LaneCount-1:0][WayCount-1:0]   store_read_s2;
  // The report copy is not read yet
  /* verilator lint_off UNUSEDSIGNAL */
  ptr_slot_pkg::slot_record_t [WayCount-1:0]                 store_report_read;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ptr_slot_pkg::slot_record_t store_record(input slot_record_t record);
    ptr_slot_pkg::slot_record_t result;
    result = '0;
    result.valid = record.valid;
    result.account = record.key.account;
    result.instrument = record.key.instrument;
    result.quote.live_bid = record.quantity.live_bid;
    result.quote.live_ask = record.quantity.live_ask;
    result.quote.notional = record.notional;
    result.holding.position = record.quantity.position;
    result.holding.open_buy = record.quantity.open_buy;
    result.holding.open_sell = record.quantity.open_sell;
    return result;
  endfunction

  function automatic slot_record_t view_record(input slot_lane_view_t view);
    slot_record_t result;
    result = '0;
    result.valid = view.valid;
    result.key.account = view.account;
    result.key.instrument = view.instrument;
    result.notional = view.notional;
    result.quantity.position = view.holding.position;
    result.quantity.open_buy = view.holding.open_buy;
    result.quantity.open_sell = view.holding.open_sell;
    result.quantity.live_bid = view.live_bid;
    result.quantity.live_ask = view.live_ask;
    return result;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_valid_s1[lane] = ingest_s1[lane].candidate && ingest_s1[lane].instrument_ok;
      read_set_s1[lane] = ingest_s1[lane].set;
      store_write[lane] = '{
          valid: write_now[lane].valid,
          parts: '{quote: 1'b1, holding: 1'b1},
          set: write_now[lane].id.set,
          way: write_now[lane].id.way,
          record: store_record(write_now[lane].record)
      };
      store_restore[lane] = '{
          valid: restore_valid[lane],
          parts: '{quote: 1'b1, holding: 1'b0},
          set: restore_entry[lane].id.set,
          way: restore_entry[lane].id.way,
          record: store_record(restore_entry[lane].record)
      };
      for (int unsigned way = 0; way < WayCount; way++) begin
        read_data_s2[lane][way] = RecordWidth'(view_record(store_read_s2[lane][way]));
      end
    end
  end

  ptr_slot_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_s1_i    (read_valid_s1),
      .read_set_s1_i      (read_set_s1),
      .read_data_s2_o     (store_read_s2),
      .report_read_valid_i(1'b0),
      .report_read_set_i  ('0),
      .report_read_data_o (store_report_read),
      .write_i            (store_write),
      .report_write_i     ('0),
      .restore_i          (store_restore),
      .store_hold_o       (store_hold),
      .store_low_o        (store_low),
      .store_init_done_o  (store_init_done)
  );

  assign slot_init_done_o = store_init_done && account_init_done;
  assign slot_ing_hold_o  = store_hold || return_hold;

  // Ingest registers
  logic                         valid_s2;
  logic                         first_s2;
  logic                         account_range_ok_s2;
  slot_ingest_t [LaneCount-1:0] ingest_s2;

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
        // Only valid and key of every way take part in the choice
        /* verilator lint_off UNUSEDSIGNAL */
        slot_record_t record;
        /* verilator lint_on UNUSEDSIGNAL */
        record = slot_record_t'(read_data_s2[lane][way]);
        row_tag_s2[lane][way] = '{valid: record.valid, key: record.key};
      end
      row_record_s2[lane] = slot_record_t'(read_data_s2[lane][lookup_s2[lane].id.way]);
    end
  end

  ptr_slot_lookup u_lookup (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .slot_lookup_valid_s2_i     (valid_s2),
      .slot_lookup_configured_s2_i(configured_s2),
      .slot_lookup_ingest_s2_i    (ingest_s2),
      .ref_lookup_instr_valid_s2_i(instr_valid_s2),
      .store_lookup_row_s2_i      (row_tag_s2),
      .lookup_slot_result_s2_o    (lookup_s2),
      .lookup_slot_result_s3_o    (lookup_s3)
  );

  // Lookup registers
  logic                           valid_s3;
  beat_context_t                  context_s3;
  logic          [LimitWidth-1:0] long_limit_s3;
  logic          [LimitWidth-1:0] short_limit_s3;
  logic          [ LaneCount-1:0] order_s3;
  slot_record_t  [ LaneCount-1:0] row_record_s3;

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
      if (row_record_s3[lane].valid && row_record_s3[lane].key == lookup_s3[lane].key) begin
        record = row_record_s3[lane];
      end
      record = lay_over(record, lookup_s3[lane].id, write_prev1_q);
      record = lay_over(record, lookup_s3[lane].id, write_now);
      settled_quantity_s3[lane] = record.quantity;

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
      write_info_s3[lane].settled = record;
    end
  end

  // Lane relations and the long and short checks
  quantity_effect_t [LaneCount-1:0]                quantity_far_s3;
  quantity_effect_t [LaneCount-1:0]                quantity_near_s3;
  slot_relation_t   [LaneCount-1:0]                relation_s4;
  quantity_reasons_t [LaneCount-1:0]                quantity_reason_s4;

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
          write_info_s4[lane].settled.notional : replaced_notional_s4[lane];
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
  loop_value_t                       loop_charge_s7;

  ptr_acct_loop u_acct_loop (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .slot_loop_beat_s4_i      (slot_loop_beat_s4),
      .slot_loop_lane_s4_i      (slot_loop_lane_s4),
      .lane_loop_result_s4_i    (lane_slot_result_s4_i),
      .acct_loop_credit_i       (slot_loop_credit),
      .acct_loop_squash_s5_i    (acct_slot_squash_s5_i),
      .acct_loop_peek_account_i ('0),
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

  // Headroom is not read back here
  logic unused_loop;

  assign unused_loop = ^{loop_peek_headroom, ord_slot_replace_s3_i, xrp_slot_report_i,
      csr_slot_peek_valid_i, csr_slot_peek_i};

  // Reports and peeks have no path here yet
  assign slot_csr_peek_done_o = 1'b0;
  assign slot_csr_peek_o = '0;
  assign slot_stat_report_unknown_o = 1'b0;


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
  // beats ahead, then the lane's own outcome. Only the last lane on a slot
  // writes its quote, and a rejected quote on a slot that nobody has written
  // yet leaves no slot behind.
  logic        [LaneCount-1:0] write_decision_s6;
  logic        [LaneCount-1:0] undo_append_s6;
  undo_entry_t [LaneCount-1:0] undo_entry_s6;

  assign write_decision_s6 = loop_verdict_s6.entry_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_record_t current;
      slot_record_t record;
      logic earlier_write;
      current = lay_over(write_info_s6[lane].settled, write_info_s6[lane].id, write_prev2_q);
      current = lay_over(current, write_info_s6[lane].id, write_prev1_q);
      earlier_write = |(write_info_s6[lane].same_slot & write_decision_s6);
      record = current;
      record.valid = 1'b1;
      record.key = write_info_s6[lane].key;
      write_now[lane] = '0;
      write_now[lane].id = write_info_s6[lane].id;
      undo_entry_s6[lane] = '{id: write_info_s6[lane].id, record: current};
      if (valid_s6 && !squash_s6 && write_info_s6[lane].touch && write_info_s6[lane].last) begin
        if (write_decision_s6[lane]) begin
          record.notional = notional_s6[lane];
          record.quantity.live_bid = write_info_s6[lane].quantity.bid;
          record.quantity.live_ask = write_info_s6[lane].quantity.ask;
          write_now[lane].valid = 1'b1;
        end else if (current.valid || earlier_write) begin
          record.notional = '0;
          record.quantity.live_bid = '0;
          record.quantity.live_ask = '0;
          write_now[lane].valid = 1'b1;
        end
      end else if (valid_s6 && !squash_s6 && write_info_s6[lane].order
          && write_decision_s6[lane]) begin
        if (write_info_s6[lane].quantity.sell) begin
          record.quantity.open_sell = current.quantity.open_sell
              + OpenWidth'(write_info_s6[lane].quantity.ask)
              - OpenWidth'(write_info_s6[lane].quantity.replaced);
        end else begin
          record.quantity.open_buy = current.quantity.open_buy
              + OpenWidth'(write_info_s6[lane].quantity.bid)
              - OpenWidth'(write_info_s6[lane].quantity.replaced);
        end
        write_now[lane].valid = 1'b1;
      end
      write_now[lane].record = record;
      undo_append_s6[lane]   = write_now[lane].valid && write_info_s6[lane].touch;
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

  // Squash and take-back
  logic [LaneCount-1:0] order_s6;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      order_s6[lane] = write_info_s6[lane].order;
    end
  end

  ptr_slot_return #(
      .EntryWidth(UndoEntryWidth)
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
      .slot_return_append_s6_i     (undo_append_s6),
      .slot_return_entry_s6_i      (undo_entry_s6),
      .store_return_low_i          (store_low),
      .account_return_credit_i     (account_credit),
      .return_slot_squash_s6_o     (squash_s6),
      .return_loop_credit_o        (slot_loop_credit),
      .return_store_restore_o      (restore_valid),
      .return_store_entry_o        (restore_entry),
      .return_ing_hold_o           (return_hold)
  );
endmodule

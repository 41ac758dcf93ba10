// Exposure path types shared by the slot table and the headroom loop
package ptr_slot_pkg;

  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned LaneIndexWidth = (LaneCount > 1) ? $clog2(LaneCount) : 1;

  // Headroom arithmetic inside the loop. The extra bits hold four lanes of
  // unsigned 64-bit notional plus corrections without overflow, so the sign
  // of every compare is exact. Proofs may narrow it together with the input
  // values they allow.
`ifdef PTR_LOOP_WIDTH
  localparam int unsigned LoopWidth = `PTR_LOOP_WIDTH;
`else
  localparam int unsigned LoopWidth = HeadroomWidth + 6;
`endif
  typedef logic signed [LoopWidth-1:0] loop_value_t;

  // Beat context at the sum stage
  typedef struct packed {
    logic valid;
    logic first;
    acct_mode_e mode;
    logic [AccountWidth-1:0] account;
  } slot_beat_t;

  // Outcomes of an undecided entry ahead on the same slot, as the long and
  // short checks index them. A squashed entry leaves the slot as it was, where
  // a rejected quote leaves zero quantities behind.
  localparam int unsigned OutcomeRejected = 0;
  localparam int unsigned OutcomeAccepted = 1;
  localparam int unsigned OutcomeSquashed = 2;
  localparam int unsigned OutcomeCount = 3;
  localparam int unsigned OutcomeWidth = 2;

  typedef logic [OutcomeCount-1:0][OutcomeCount-1:0][7:0] quantity_reasons_t;

  // Resolve result of one lane, valid in cycle 4. The prev1 and prev2 fields
  // name the last lane on the same slot in the beat one and two stages ahead.
  // The base is the slot's quote notional settled up to the beat three stages
  // ahead, or the replaced order's notional for an order entry. The quantity
  // reason is indexed by the outcomes of the beats two and one ahead.
  typedef struct packed {
    logic judge;
    logic order;
    logic touch;
    logic capacity;
    logic [LaneCount-1:0] same_slot;
    logic prev1_valid;
    logic [LaneIndexWidth-1:0] prev1_lane;
    logic prev2_valid;
    logic [LaneIndexWidth-1:0] prev2_lane;
    logic [NotionalWidth-1:0] base;
    logic quantity_prev1_valid;
    logic [LaneIndexWidth-1:0] quantity_prev1_lane;
    logic quantity_prev2_valid;
    logic [LaneIndexWidth-1:0] quantity_prev2_lane;
    quantity_reasons_t quantity_reason;
  } slot_lane_t;

  // Quantities a slot holds for the long and short checks
  localparam int unsigned PositionWidth = 32;
  localparam int unsigned OpenWidth = 32;

  typedef struct packed {
    logic signed [PositionWidth-1:0] position;
    logic [OpenWidth-1:0] open_buy;
    logic [OpenWidth-1:0] open_sell;
    logic [QtyWidth-1:0] live_bid;
    logic [QtyWidth-1:0] live_ask;
  } slot_quantity_t;

  // Quantities of one entry. An order puts its quantity on bid (buy) or ask
  // (sell) and a replace names the open quantity it takes over, which is on
  // the order's own side.
  typedef struct packed {
    logic order;
    logic sell;
    logic [QtyWidth-1:0] bid;
    logic [QtyWidth-1:0] ask;
    logic [QtyWidth-1:0] replaced;
  } quantity_entry_t;

  // Entry of an undecided beat that changes the slot
  typedef struct packed {
    logic valid;
    quantity_entry_t entry;
  } quantity_effect_t;

  // Lane relations found at resolve, a subset of slot_lane_t
  typedef struct packed {
    logic [LaneCount-1:0] same_slot;
    logic prev1_valid;
    logic [LaneIndexWidth-1:0] prev1_lane;
    logic prev2_valid;
    logic [LaneIndexWidth-1:0] prev2_lane;
    logic quantity_prev1_valid;
    logic [LaneIndexWidth-1:0] quantity_prev1_lane;
    logic quantity_prev2_valid;
    logic [LaneIndexWidth-1:0] quantity_prev2_lane;
  } slot_relation_t;

  // Slot table shape
  localparam int unsigned SlotWayCount = 4;
  localparam int unsigned SlotWayWidth = $clog2(SlotWayCount);
  localparam int unsigned SlotSetWidth = $clog2(SlotCount / SlotWayCount);

  // Slot key, place and the lane state of the lookup stage
  typedef struct packed {
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
  } slot_key_t;

  typedef struct packed {
    logic [SlotSetWidth-1:0] set;
    logic [SlotWayWidth-1:0] way;
  } slot_id_t;

  // What the lookup needs of one way of a row
  typedef struct packed {
    logic valid;
    logic empty;
    slot_key_t key;
  } slot_tag_t;

  // A candidate reaches the lookup. The entries of the beat that reveals a kill abort are
  // candidates that only touch their slots and are never judged.
  typedef struct packed {
    logic candidate;
    logic touch_only;
    logic order;
    logic instrument_ok;
    slot_key_t key;
    logic [SlotSetWidth-1:0] set;
    quantity_entry_t quantity;
  } slot_ingest_t;

  // A claim holds the way for the lookups behind, judged or not, and slot_ok is a judged claim
  typedef struct packed {
    logic judge;
    logic need;
    logic claim;
    logic slot_ok;
    logic capacity;
    slot_key_t key;
    slot_id_t id;
    quantity_entry_t quantity;
  } slot_lookup_t;

  // Stored slot record. A quote entry writes the quote part, orders and
  // reports move the holding part, and a restore puts back the quote part
  // alone, so positions moved meanwhile stay.
  typedef struct packed {
    logic signed [PriceWidth-1:0] bid_px;
    logic signed [PriceWidth-1:0] ask_px;
    logic [QtyWidth-1:0] live_bid;
    logic [QtyWidth-1:0] live_ask;
    logic [MultiplierWidth-1:0] multiplier;
    logic [NotionalWidth-1:0] notional;
    logic [VersionWidth-1:0] version;
    logic [SessionWidth-1:0] session;
    logic closed;
  } slot_quote_t;

  typedef struct packed {
    logic signed [PositionWidth-1:0] position;
    logic [OpenWidth-1:0] open_buy;
    logic [OpenWidth-1:0] open_sell;
    logic [NotionalWidth-1:0] open_notional;
  } slot_holding_t;

  // What an order write adds to the open quantities and notional of its slot
  typedef struct packed {
    logic [OpenWidth-1:0] open_buy;
    logic [OpenWidth-1:0] open_sell;
    logic [NotionalWidth-1:0] open_notional;
  } slot_open_change_t;

  // An order change before its subtraction: what the entry adds, and what
  // the order that its replace takes over leaves behind
  typedef struct packed {
    slot_open_change_t added;
    slot_open_change_t taken;
  } slot_open_parts_t;

  function automatic slot_open_change_t open_change(input slot_open_parts_t parts);
    slot_open_change_t change;
    change.open_buy = parts.added.open_buy - parts.taken.open_buy;
    change.open_sell = parts.added.open_sell - parts.taken.open_sell;
    change.open_notional = parts.added.open_notional - parts.taken.open_notional;
    return change;
  endfunction

  // Two subtractions on one carry chain. Because ~(~a + b + c) equals
  // a - b - c, the three terms go through one row of full adders and a
  // single add, with no constant to carry in.
  function automatic logic [NotionalWidth-1:0] difference3(input logic [NotionalWidth-1:0] minuend,
                                                           input logic [NotionalWidth-1:0] first,
                                                           input logic [NotionalWidth-1:0] second);
    logic [NotionalWidth-1:0] inverse;
    logic [NotionalWidth-1:0] sum;
    logic [NotionalWidth-1:0] carry;
    inverse = ~minuend;
    sum = inverse ^ first ^ second;
    carry = (inverse & first) | (inverse & second) | (first & second);
    return ~(sum + (carry << 1));
  endfunction

  // The holding part of a lane write in pieces: the slot's holding part with
  // the earlier writes laid over, whether the slot still holds the lane's key,
  // and whether the lane adds the order change it gave a cycle before. A slot
  // without the key starts from nothing, so the write holds the laid-over part
  // when kept, plus the order change when it writes an order.
  typedef struct packed {
    logic kept;
    logic order;
    slot_holding_t laid;
  } slot_lane_holding_t;

  // Key and valid travel with the quote part
  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t quote;
    slot_holding_t holding;
  } slot_record_t;

  // The fields a lane copy keeps: the whole record, so the undo log and the
  // free rule see every quote field
  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t quote;
    slot_holding_t holding;
  } slot_lane_view_t;

  function automatic slot_lane_view_t slot_lane_view(input slot_record_t record);
    slot_lane_view_t view;
    view.valid = record.valid;
    view.account = record.account;
    view.instrument = record.instrument;
    view.quote = record.quote;
    view.holding = record.holding;
    return view;
  endfunction

  // A slot with nothing live, held or open and a closed version, free for a new key
  /* verilator lint_off UNUSEDSIGNAL */
  // Prices, multiplier, notionals and version do not decide emptiness
  function automatic logic slot_empty(input slot_record_t record);
    return record.quote.closed && record.quote.live_bid == '0 && record.quote.live_ask == '0
        && record.holding.position == '0 && record.holding.open_buy == '0
        && record.holding.open_sell == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic quote;
    logic holding;
  } slot_parts_t;

  // A mass quote whose quotes may still be taken back, named as its quotes
  // name it: account, session and the sequence bits above the entry index
  localparam int unsigned VersionSequenceWidth = VersionWidth - EntryIndexWidth;

  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] account;
    logic [SessionWidth-1:0] session;
    logic [VersionSequenceWidth-1:0] sequence_bits;
  } slot_message_t;

  // One write into every copy of the table
  typedef struct packed {
    logic valid;
    slot_parts_t parts;
    logic [SlotSetWidth-1:0] set;
    logic [SlotWayWidth-1:0] way;
    slot_record_t record;
  } slot_write_t;

  // Set of a key: the instrument's low bits XOR the account reversed into the top
  function automatic logic [SlotSetWidth-1:0] slot_set(input slot_key_t key);
    logic [SlotSetWidth-1:0] account_bits;
    account_bits = '0;
    for (int unsigned index = 0; index < AccountWidth && index < SlotSetWidth; index++) begin
      account_bits[SlotSetWidth-1-index] = key.account[index];
    end
    return SlotSetWidth'(key.instrument) ^ account_bits;
  endfunction

  // A write laid over a record of the same slot, part by part
  function automatic slot_record_t slot_write_over(input slot_record_t record, input slot_id_t id,
                                                   input slot_write_t write);
    slot_record_t result;
    result = record;
    if (write.valid && write.set == id.set && write.way == id.way) begin
      if (write.parts.quote) begin
        result.valid = write.record.valid;
        result.account = write.record.account;
        result.instrument = write.record.instrument;
        result.quote = write.record.quote;
      end
      if (write.parts.holding) begin
        result.holding = write.record.holding;
      end
    end
    return result;
  endfunction

  // Writes of one cycle into the table: the lanes', then the report's
  localparam int unsigned SlotWriteCount = LaneCount + 1;

  // Only valid and key take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(input slot_record_t record, input slot_key_t key);
    return record.valid && record.account == key.account && record.instrument == key.instrument;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A way holding a slot of another key, after the writes of one cycle
  function automatic logic other_over(input logic other, input slot_key_t key, input slot_id_t id,
                                      input slot_write_t [SlotWriteCount-1:0] writes);
    logic result;
    result = other;
    for (int unsigned index = 0; index < SlotWriteCount; index++) begin
      if (writes[index].valid && writes[index].parts.quote && writes[index].set == id.set
          && writes[index].way == id.way) begin
        result = !same_key(writes[index].record, key) && writes[index].record.valid;
      end
    end
    return result;
  endfunction

  // The writes of one cycle laid over older data, in port order
  function automatic slot_record_t lay_over(input slot_record_t record, input slot_id_t id,
                                            input slot_write_t [SlotWriteCount-1:0] writes);
    slot_record_t result;
    result = record;
    for (int unsigned index = 0; index < SlotWriteCount; index++) begin
      result = slot_write_over(result, id, writes[index]);
    end
    return result;
  endfunction

  // Quote fields an entry writes besides its quantities
  typedef struct packed {
    logic signed [PriceWidth-1:0] bid_px;
    logic signed [PriceWidth-1:0] ask_px;
    logic [VersionWidth-1:0] version;
    logic [SessionWidth-1:0] session;
  } entry_quote_t;

  // Lane state from resolve to the write stage. The flight flag marks a quote entry on its slot
  // for the in-flight rule of reports, which counts the entries that are not judged too. Last
  // marks the beat's last quote entry on the slot, and other a way that still holds a slot of
  // another key after the writes up to the beat three ahead.
  typedef struct packed {
    logic touch;
    logic flight;
    logic order;
    logic last;
    logic other;
    logic [LaneCount-1:0] same_slot;
    slot_key_t key;
    slot_id_t id;
    quantity_entry_t quantity;
    entry_quote_t quote;
    logic [MultiplierWidth-1:0] multiplier;
    ord_replace_t replace;
    slot_record_t settled;
  } lane_write_t;

  // Message context of a beat from the lookup stage on
  typedef struct packed {
    logic first;
    acct_mode_e mode;
    logic [AccountWidth-1:0] account;
  } beat_context_t;

  // The undo log keeps the quote part alone, because a restore never writes
  // the holding part
  typedef struct packed {
    slot_id_t id;
    logic valid;
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t quote;
  } slot_undo_entry_t;

  // Execution report handed to the slot path, valid in the cycle that ends
  // at edge r + 5 for a report whose last beat was accepted at edge r. For a
  // single-order report the open-order table has already found the order, and
  // quantity and notional are what leaves it.
  typedef struct packed {
    logic valid;
    logic order;
    report_type_e rpt_type;
    logic [AccountWidth-1:0] account;
    logic [InstrumentWidth-1:0] instrument;
    logic sell;
    logic [QtyWidth-1:0] quantity;
    logic [VersionWidth-1:0] version;
    logic [NotionalWidth-1:0] notional;
  } slot_report_t;

  // Host peek at one account's headroom and one slot
  typedef struct packed {
    logic [15:0] account;
    logic [31:0] instrument;
  } peek_request_t;

  typedef struct packed {
    logic found;
    logic signed [HeadroomWidth-1:0] headroom;
    slot_record_t record;
  } peek_result_t;

  // Headroom credit from reports and limit changes
  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] account;
    loop_value_t amount;
  } loop_credit_t;

  // Select result of one beat, valid in cycle 6
  typedef struct packed {
    logic valid;
    logic first;
    acct_mode_e mode;
    logic [AccountWidth-1:0] account;
    logic [LaneCount-1:0] entry_reject;
    logic [LaneCount-1:0][7:0] entry_reason;
    logic [LaneCount-1:0] entry_write;
    logic message_doom;
    logic signed [HeadroomWidth-1:0] headroom;
  } loop_verdict_t;

  // Lane relations the slot stage guarantees to the headroom loop
  /* verilator lint_off UNUSEDSIGNAL */
  // The check reads only the relation fields of each record
  function automatic logic slot_relations_valid(
      input slot_beat_t beat, input slot_beat_t prev1_beat, input slot_beat_t prev2_beat,
      input slot_lane_t [LaneCount-1:0] lanes, input lane_result_t [LaneCount-1:0] results);
    logic valid;
    valid = 1'b1;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      slot_lane_t entry;
      entry = lanes[lane];
      if ((entry.touch || entry.order) && !entry.judge) valid = 1'b0;
      if (entry.touch && entry.order) valid = 1'b0;
      if (entry.judge && !entry.order && !entry.touch && !entry.capacity
          && results[lane].reason != RsnInstrument) begin
        valid = 1'b0;
      end
      if ((entry.prev1_valid || entry.prev2_valid) && !entry.touch) valid = 1'b0;
      if (32'(entry.prev1_lane) >= LaneCount || 32'(entry.prev2_lane) >= LaneCount
          || 32'(entry.quantity_prev1_lane) >= LaneCount
          || 32'(entry.quantity_prev2_lane) >= LaneCount) begin
        valid = 1'b0;
      end
      if ((entry.prev1_valid || entry.quantity_prev1_valid)
          && !(prev1_beat.valid && prev1_beat.account == beat.account)) begin
        valid = 1'b0;
      end
      if ((entry.prev2_valid || entry.quantity_prev2_valid)
          && !(prev2_beat.valid && prev2_beat.account == beat.account)) begin
        valid = 1'b0;
      end
      for (int unsigned earlier = 0; earlier < LaneCount; earlier++) begin
        slot_lane_t other;
        other = lanes[earlier];
        if (entry.same_slot[earlier] && (earlier >= lane || !entry.touch || !other.touch)) begin
          valid = 1'b0;
        end
        for (int unsigned middle = 0; middle < LaneCount; middle++) begin
          if (earlier < middle && middle < lane) begin
            if (entry.same_slot[earlier] && entry.same_slot[middle]
                && !lanes[middle].same_slot[earlier]) begin
              valid = 1'b0;
            end
            if (entry.same_slot[middle] && lanes[middle].same_slot[earlier]
                && !entry.same_slot[earlier]) begin
              valid = 1'b0;
            end
            if (entry.same_slot[earlier] && lanes[middle].same_slot[earlier]
                && !entry.same_slot[middle]) begin
              valid = 1'b0;
            end
          end
        end
        if (earlier < lane && entry.touch && other.touch && entry.same_slot == '0
            && other.same_slot == '0 && entry.prev1_valid && other.prev1_valid
            && entry.prev1_lane == other.prev1_lane) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

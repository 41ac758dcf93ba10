// Report read-modify-write against a model of the rules in Execution reports
module ptr_slot_report_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned InflightBeats = 5;
  localparam int unsigned ReplayDepth = 16;
  localparam int unsigned HotSets = 2;
  localparam int unsigned KeysPerSet = 2 * SlotWayCount;
  localparam int unsigned CycleCount = 40000;

  logic clk;
  logic rst_ni;

  slot_report_t report;
  logic read;
  logic [SlotSetWidth-1:0] read_set;
  slot_record_t [SlotWayCount-1:0] read_row;
  slot_write_t [LaneCount-1:0] lane_write;
  slot_lane_holding_t [LaneCount-1:0] lane_pieces;
  slot_open_parts_t [LaneCount-1:0] change_s5;
  slot_open_change_t [LaneCount-1:0] change_before;
  slot_write_t [2*LaneCount-1:0] restore_write;
  slot_message_t [ReplayDepth:0] undecided;
  logic [InflightBeats-1:0][LaneCount-1:0] touch;
  slot_id_t [InflightBeats-1:0][LaneCount-1:0] touch_id;
  slot_write_t write;
  loop_credit_t credit;
  logic unknown;
  logic saturated;

  ptr_slot_report dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_ni),
      .xrp_report_report_i        (report),
      .report_store_read_r9_o     (read),
      .report_store_set_r9_o      (read_set),
      .store_report_row_r10_i     (read_row),
      .slot_report_lane_write_i   (lane_write),
      .slot_report_lane_holding_i (lane_pieces),
      .slot_report_change_s5_i    (change_s5),
      .slot_report_restore_write_i(restore_write),
      .slot_report_touch_i        (touch),
      .slot_report_touch_id_i     (touch_id),
      .slot_report_undecided_i    (undecided),
      .report_slot_write_o        (write),
      .report_loop_credit_o       (credit),
      .report_stat_unknown_o      (unknown),
      .report_csr_saturated_o     (saturated)
  );

  typedef struct {
    int unsigned arrival;
    slot_report_t report;
    logic [SlotSetWidth-1:0] set;
    logic found_read;
    logic version_read;
    logic [SlotWayWidth-1:0] way_read;
    logic rewritten;
    logic expect_credit;
    logic [NotionalWidth-1:0] credit;
    logic expect_unknown;
    logic expect_saturated;
  } pending_t;

  // Table of the hot sets, as every copy holds it after each edge
  slot_record_t table_q[HotSets][SlotWayCount];
  logic [SlotSetWidth-1:0] hot_set[HotSets];
  slot_key_t hot_key[HotSets][KeysPerSet];
  pending_t pending[$];
  int unsigned error_count;
  int unsigned report_count;
  int unsigned live_count;
  int unsigned credit_count;
  int unsigned release_count;
  int unsigned release_in_flight_count;
  int unsigned unknown_count;
  int unsigned position_only_count;
  int unsigned undecided_count;
  int unsigned saturated_high_count;
  int unsigned saturated_low_count;
  int unsigned saturated_order_count;
  int unsigned saturated_live_count;
  int unsigned saturated_position_only_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int find_hot(logic [SlotSetWidth-1:0] set);
    for (int unsigned index = 0; index < HotSets; index++) begin
      if (hot_set[index] == set) return index;
    end
    return -1;
  endfunction

  function automatic slot_key_t key_for(logic [SlotSetWidth-1:0] set, int unsigned account,
                                        int unsigned high);
    slot_key_t key;
    key.account = AccountWidth'(account);
    key.instrument = '0;
    key.instrument = InstrumentWidth'(set ^ slot_set(key));
    key.instrument = key.instrument | InstrumentWidth'(high << SlotSetWidth);
    return key;
  endfunction

  // A write laid over the model row, part by part
  function automatic void apply(ref slot_record_t row[SlotWayCount], input int hot,
                                input slot_write_t item);
    if (!item.valid || hot < 0 || hot_set[hot] != item.set) return;
    if (item.parts.quote) begin
      row[item.way].valid = item.record.valid;
      row[item.way].account = item.record.account;
      row[item.way].instrument = item.record.instrument;
      row[item.way].quote = item.record.quote;
    end
    if (item.parts.holding) begin
      row[item.way].holding = item.record.holding;
    end
  endfunction

  function automatic int match_way(slot_record_t row[SlotWayCount], slot_report_t item);
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      if (row[way].valid && row[way].account == item.account
          && row[way].instrument == item.instrument) begin
        return way;
      end
    end
    return -1;
  endfunction

  function automatic logic quote_hit(slot_write_t item, logic [SlotSetWidth-1:0] set, int way);
    return item.valid && item.parts.quote && item.set == set && 32'(item.way) == way;
  endfunction

  function automatic logic [NotionalWidth-1:0] side_value(logic signed [PriceWidth-1:0] price,
                                                          logic [MultiplierWidth-1:0] multiplier,
                                                          logic [QtyWidth-1:0] quantity);
    logic [NotionalWidth-1:0] magnitude;
    magnitude = (price < 0) ? NotionalWidth'(-64'(price)) : NotionalWidth'(price);
    return magnitude * NotionalWidth'(multiplier) * NotionalWidth'(quantity);
  endfunction

  // Random stimulus
  // Each key has a way of its own, as the lookup guarantees in the design
  function automatic slot_record_t random_record(int hot, int unsigned way);
    slot_record_t record;
    slot_key_t key;
    key = hot_key[hot][way+SlotWayCount*($urandom%2)];
    record = '0;
    record.valid = ($urandom % 8) != 0;
    record.account = key.account;
    record.instrument = key.instrument;
    record.quote.bid_px = PriceWidth'($urandom);
    record.quote.ask_px = ($urandom % 4 == 0) ? PriceWidth'(-32'sd2147483648) : PriceWidth'($urandom);
    record.quote.live_bid = ($urandom % 2) ? QtyWidth'($urandom % 20) : '0;
    record.quote.live_ask = ($urandom % 2) ? QtyWidth'($urandom % 20) : '0;
    record.quote.multiplier = ($urandom % 8 == 0) ? '0 : (($urandom % 4 == 0) ? '1 : MultiplierWidth'($urandom));
    record.quote.notional = {$urandom, $urandom};
    record.quote.version = VersionWidth'($urandom % 4);
    record.quote.closed = $urandom % 2;
    if ($urandom % 2) begin
      record.holding.position = PositionWidth'($urandom % 5) - PositionWidth'(2);
      // Now and then a position within a fill of either bound
      case ($urandom % 8)
        0: record.holding.position = 32'sh7fff_ffff - PositionWidth'($urandom % 20);
        1: record.holding.position = -32'sh8000_0000 + PositionWidth'($urandom % 20);
        default: ;
      endcase
      record.holding.open_buy = OpenWidth'($urandom % 3);
      record.holding.open_sell = OpenWidth'($urandom % 3);
      record.holding.open_notional = {$urandom, $urandom};
    end
    return record;
  endfunction

  // The write stage hands over a lane's holding part in pieces: the laid-over
  // part when the slot keeps the key, and whether the order change it gave a
  // cycle before is added. Any split that adds up to the written holding part
  // will do. A lane on a new slot writes the change alone or nothing, so its
  // holding part is set to that.
  task automatic split_holding(inout slot_holding_t holding, input slot_open_change_t change,
                               output slot_lane_holding_t parts);
    parts.order = $urandom % 2;
    parts.kept = ($urandom % 4) != 0;
    parts.laid = {$urandom, $urandom, $urandom, $urandom, $urandom};
    if (!parts.order) change = '0;
    if (parts.kept) begin
      parts.laid.position = holding.position;
      parts.laid.open_buy = holding.open_buy - change.open_buy;
      parts.laid.open_sell = holding.open_sell - change.open_sell;
      parts.laid.open_notional = holding.open_notional - change.open_notional;
    end else begin
      holding = '{
          position: '0,
          open_buy: change.open_buy,
          open_sell: change.open_sell,
          open_notional: change.open_notional
      };
    end
  endtask

  function automatic slot_write_t random_write(int unsigned chance);
    slot_write_t item;
    int hot;
    item = '0;
    if ($urandom % 100 >= chance) return item;
    hot = $urandom % HotSets;
    item.valid = 1'b1;
    item.set = hot_set[hot];
    item.way = SlotWayWidth'($urandom);
    item.parts = '{quote: $urandom % 2, holding: 1'b0};
    item.parts.holding = !item.parts.quote || ($urandom % 2);
    item.record = random_record(hot, item.way);
    return item;
  endfunction

  // A quote report acts on the live quote unless a touch is in flight, its
  // mass quote is undecided or its quote was written after the row was read.
  // The first two rules are for quote reports only, so a single-order report
  // frees its slot under a touch.
  task automatic model_apply(inout pending_t item, input slot_write_t [LaneCount-1:0] lanes,
                             input slot_write_t [2*LaneCount-1:0] restores,
                             input slot_message_t [ReplayDepth:0] messages,
                             input logic [InflightBeats-1:0][LaneCount-1:0] touches,
                             input slot_id_t [InflightBeats-1:0][LaneCount-1:0] touch_ids,
                             output slot_write_t result);
    slot_record_t row[SlotWayCount];
    slot_record_t record;
    slot_record_t next;
    slot_report_t rpt;
    int hot;
    int way;
    logic inflight;
    logic undecided_hit;
    logic quote_held;
    logic settled;
    logic lane_holding;
    logic live;
    logic release_slot;
    logic [QtyWidth-1:0] live_side;
    logic [QtyWidth-1:0] removed;
    logic [NotionalWidth-1:0] credit_value;

    rpt = item.report;
    result = '0;
    item.expect_saturated = 1'b0;
    item.expect_credit = 1'b0;
    item.credit = '0;
    hot = find_hot(item.set);
    // The slot as the writes up to the cycle before left it
    row = table_q[hot];
    way = match_way(row, rpt);
    item.expect_unknown = way < 0;
    if (way < 0) return;
    lane_holding = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (lanes[lane].valid && lanes[lane].parts.holding && lanes[lane].set == item.set
          && 32'(lanes[lane].way) == way) begin
        lane_holding = 1'b1;
      end
    end

    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (quote_hit(lanes[lane], item.set, way)) item.rewritten = 1'b1;
    end
    for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
      if (quote_hit(restores[port], item.set, way)) item.rewritten = 1'b1;
    end
    inflight = 1'b0;
    for (int unsigned beat = 0; beat < InflightBeats; beat++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (touches[beat][lane] && touch_ids[beat][lane].set == item.set
            && 32'(touch_ids[beat][lane].way) == way) begin
          inflight = 1'b1;
        end
      end
    end
    record = row[way];
    next = record;
    // A live quote of a mass quote that may still be taken back
    undecided_hit = 1'b0;
    for (int unsigned index = 0; index <= ReplayDepth; index++) begin
      if (messages[index].valid && messages[index].account == record.account
          && messages[index].session == record.quote.session
          && messages[index].sequence_bits == record.quote.version[VersionWidth-1:EntryIndexWidth])
      begin
        undecided_hit = 1'b1;
      end
    end
    if (undecided_hit) undecided_count++;
    settled = item.found_read && 32'(item.way_read) == way && !item.rewritten;
    quote_held = inflight || undecided_hit;
    live = settled && !quote_held && item.version_read;
    live_side = rpt.sell ? record.quote.live_ask : record.quote.live_bid;
    credit_value = '0;

    // A fill leaves the position at a bound of a signed 32-bit value when it would pass it
    if (rpt.rpt_type == RptFill) begin
      longint sum;
      sum = rpt.sell ? longint'(record.holding.position) - longint'(rpt.quantity)
          : longint'(record.holding.position) + longint'(rpt.quantity);
      if (sum > 64'sd2147483647) begin
        sum = 64'sd2147483647;
        item.expect_saturated = 1'b1;
        saturated_high_count++;
      end else if (sum < -64'sd2147483648) begin
        sum = -64'sd2147483648;
        item.expect_saturated = 1'b1;
        saturated_low_count++;
      end
      next.holding.position = PositionWidth'(sum);
      if (item.expect_saturated) begin
        if (rpt.order) saturated_order_count++;
        else if (live) saturated_live_count++;
        else saturated_position_only_count++;
      end
    end
    if (!rpt.order) begin
      if (live) begin
        live_count++;
        if (rpt.rpt_type == RptFill) begin
          removed = (rpt.quantity < live_side) ? rpt.quantity : live_side;
          credit_value = side_value(rpt.sell ? record.quote.ask_px : record.quote.bid_px,
                                    record.quote.multiplier, removed);
          item.expect_credit = 1'b1;
          if (rpt.sell) next.quote.live_ask = live_side - removed;
          else next.quote.live_bid = live_side - removed;
        end else if (rpt.rpt_type == RptCancel || rpt.rpt_type == RptReject) begin
          credit_value = side_value(
              rpt.sell ? record.quote.ask_px : record.quote.bid_px,
              record.quote.multiplier,
              live_side
          );
          item.expect_credit = 1'b1;
          next.quote.closed = 1'b1;
          if (rpt.sell) next.quote.live_ask = '0;
          else next.quote.live_bid = '0;
        end else if (rpt.rpt_type == RptAck) begin
          next.quote.closed = 1'b1;
        end
        next.quote.notional = record.quote.notional - credit_value;
      end else begin
        position_only_count++;
      end
    end else if (rpt.rpt_type != RptAck) begin
      credit_value = rpt.notional;
      item.expect_credit = 1'b1;
      next.holding.open_notional = record.holding.open_notional - rpt.notional;
      if (rpt.sell) next.holding.open_sell = record.holding.open_sell - OpenWidth'(rpt.quantity);
      else next.holding.open_buy = record.holding.open_buy - OpenWidth'(rpt.quantity);
    end
    item.credit = credit_value;

    release_slot = settled && (rpt.order || !quote_held) && !lane_holding && next.quote.closed
        && next.quote.live_bid == '0 && next.quote.live_ask == '0 && next.holding.position == '0
        && next.holding.open_buy == '0 && next.holding.open_sell == '0;

    result.set = item.set;
    result.way = SlotWayWidth'(way);
    result.record = next;
    if (release_slot) begin
      release_count++;
      if (quote_held) release_in_flight_count++;
      result.valid = 1'b1;
      result.parts = '{quote: 1'b1, holding: 1'b1};
      result.record.valid = 1'b0;
      result.record.quote = '0;
      result.record.holding = '0;
    end else begin
      result.valid = live || !lane_holding;
      result.parts = '{quote: live, holding: !lane_holding};
    end
  endtask

  initial begin
    int unsigned last_report;
    slot_write_t expect_write;
    logic read_pending;
    logic [SlotSetWidth-1:0] read_pending_set;

    error_count = 0;
    report_count = 0;
    live_count = 0;
    credit_count = 0;
    release_count = 0;
    release_in_flight_count = 0;
    unknown_count = 0;
    position_only_count = 0;
    undecided_count = 0;
    last_report = 0;
    read_pending = 1'b0;
    read_pending_set = '0;
    for (int unsigned index = 0; index < HotSets; index++) begin
      hot_set[index] = SlotSetWidth'(5 + 3 * index);
      for (int unsigned key = 0; key < KeysPerSet; key++) begin
        hot_key[index][key] = key_for(hot_set[index], key % 4, key / 4);
      end
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        table_q[index][way] = '0;
      end
    end
    report = '0;
    read_row = '0;
    lane_write = '0;
    lane_pieces = '0;
    change_s5 = '0;
    restore_write = '0;
    touch = '0;
    touch_id = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int unsigned cycle = 1; cycle < CycleCount; cycle++) begin
      @(negedge clk);

      // Inputs of this cycle
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        change_before[lane] = '{
            open_buy: change_s5[lane].added.open_buy - change_s5[lane].taken.open_buy,
            open_sell: change_s5[lane].added.open_sell - change_s5[lane].taken.open_sell,
            open_notional:
            change_s5[lane].added.open_notional - change_s5[lane].taken.open_notional
        };
      end
      report = '0;
      if (cycle > last_report + 1 && cycle < CycleCount - 20 && ($urandom % 3 != 0)) begin
        int hot;
        slot_key_t key;
        int way;
        hot = $urandom % HotSets;
        way = $urandom % SlotWayCount;
        key = hot_key[hot][$urandom%KeysPerSet];
        if (table_q[hot][way].valid && ($urandom % 3 != 0)) begin
          key = '{account: table_q[hot][way].account, instrument: table_q[hot][way].instrument};
        end
        report.valid = 1'b1;
        report.order = ($urandom % 4) == 0;
        report.rpt_type = report_type_e'(($urandom % 4) + 1);
        report.account = key.account;
        report.instrument = key.instrument;
        report.sell = $urandom % 2;
        report.quantity = QtyWidth'($urandom % 25);
        report.version = VersionWidth'($urandom % 4);
        report.notional = {$urandom, $urandom};
        way = -1;
        for (int unsigned index = 0; index < SlotWayCount; index++) begin
          if (table_q[hot][index].valid && table_q[hot][index].account == key.account
              && table_q[hot][index].instrument == key.instrument) begin
            way = index;
          end
        end
        if (way >= 0 && ($urandom % 3 != 0)) report.version = table_q[hot][way].quote.version;
        last_report = cycle;
        report_count++;
        pending.push_back(
            '{arrival: cycle, report: report,
            set: slot_set('{account: report.account, instrument: report.instrument}),
            found_read: 1'b0, version_read: 1'b0, way_read: '0, rewritten: 1'b0,
            expect_credit: 1'b0, credit: '0, expect_unknown: 1'b0, expect_saturated: 1'b0});
      end
      for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
        restore_write[port] = random_write(4);
        restore_write[port].parts = '{quote: 1'b1, holding: 1'b0};
      end
      // Now and then a hot slot's quote belongs to a mass quote still undecided
      undecided = '0;
      for (int unsigned index = 0; index <= ReplayDepth; index++) begin
        if (($urandom % 12) == 0) begin
          int hot;
          int way;
          hot = $urandom % HotSets;
          way = $urandom % SlotWayCount;
          undecided[index].valid = 1'b1;
          undecided[index].account = table_q[hot][way].account;
          undecided[index].session = table_q[hot][way].quote.session;
          undecided[index].sequence_bits =
              table_q[hot][way].quote.version[VersionWidth-1:EntryIndexWidth];
        end
      end
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        lane_write[lane] = random_write(25);
        split_holding(lane_write[lane].record.holding, change_before[lane], lane_pieces[lane]);
        change_s5[lane].added = '{
            open_buy: $urandom,
            open_sell: $urandom,
            open_notional: {$urandom, $urandom}
        };
        change_s5[lane].taken = '0;
        if ($urandom % 2) begin
          change_s5[lane].taken = '{
              open_buy: $urandom,
              open_sell: $urandom,
              open_notional: {$urandom, $urandom}
          };
        end
        for (int unsigned beat = 0; beat < InflightBeats; beat++) begin
          int hot;
          hot = $urandom % HotSets;
          touch[beat][lane] = ($urandom % 100) < 6;
          touch_id[beat][lane] = '{set: hot_set[hot], way: SlotWayWidth'($urandom)};
        end
      end
      // Now and then a touch on the slot of a report that applies in this cycle
      foreach (pending[index]) begin
        if (pending[index].arrival + 7 == cycle && ($urandom % 4) == 0) begin
          int hot;
          int way;
          hot = find_hot(pending[index].set);
          way = (hot >= 0) ? match_way(table_q[hot], pending[index].report) : -1;
          if (way >= 0) begin
            int beat;
            beat = $urandom % InflightBeats;
            touch[beat][0] = 1'b1;
            touch_id[beat][0] = '{set: pending[index].set, way: SlotWayWidth'(way)};
          end
        end
      end

      // The report copy answers the read of the cycle before
      if (read_pending) begin
        int hot;
        hot = find_hot(read_pending_set);
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          read_row[way] = (hot >= 0) ? table_q[hot][way] : '0;
        end
      end else begin
        read_row = '0;
      end
      #1;

      // Apply step first, so a report two behind sees its write
      expect_write = '0;
      foreach (pending[index]) begin
        if (pending[index].arrival + 7 == cycle) begin
          model_apply(pending[index], lane_write, restore_write, undecided, touch, touch_id,
                      expect_write);
        end
      end
      foreach (pending[index]) begin
        if (pending[index].arrival + 7 == cycle && !pending[index].expect_unknown
            && (dut.report_slot_pending_o.valid !== 1'b1
            || dut.report_slot_pending_o.record.holding !== expect_write.record.holding)
            && expect_write.valid && expect_write.parts.holding
            && !(expect_write.parts.quote && !expect_write.record.valid)) begin
          error_count++;
          if (error_count < 10) $display("cycle %0d: pending holding differs", cycle);
        end
      end
      if (write.valid !== expect_write.valid || (expect_write.valid && write !== expect_write)) begin
        error_count++;
        if (error_count < 10) begin
          $display("cycle %0d: write %p, expected %p", cycle, write, expect_write);
        end
      end

      // Row read step, after this cycle's writes
      foreach (pending[index]) begin
        if (pending[index].arrival + 5 == cycle) begin
          slot_record_t row[SlotWayCount];
          int hot;
          int way;
          hot = find_hot(pending[index].set);
          // The copy as the writes up to the cycle before left it; a quote
          // written in this cycle counts as rewritten
          row = table_q[hot];
          way = match_way(row, pending[index].report);
          pending[index].found_read = way >= 0;
          pending[index].way_read = (way >= 0) ? SlotWayWidth'(way) : '0;
          pending[index].rewritten = 1'b0;
          pending[index].version_read = (way >= 0)
              && (row[way].quote.version == pending[index].report.version);
          for (int unsigned lane = 0; lane < LaneCount; lane++) begin
            if (way >= 0 && quote_hit(lane_write[lane], pending[index].set, way)) begin
              pending[index].rewritten = 1'b1;
            end
          end
          for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
            if (way >= 0 && quote_hit(restore_write[port], pending[index].set, way)) begin
              pending[index].rewritten = 1'b1;
            end
          end
        end
        if (pending[index].arrival + 6 == cycle && pending[index].found_read) begin
          for (int unsigned lane = 0; lane < LaneCount; lane++) begin
            if (quote_hit(lane_write[lane], pending[index].set, pending[index].way_read)) begin
              pending[index].rewritten = 1'b1;
            end
          end
          for (int unsigned port = 0; port < 2 * LaneCount; port++) begin
            if (quote_hit(restore_write[port], pending[index].set, pending[index].way_read)) begin
              pending[index].rewritten = 1'b1;
            end
          end
        end
      end

      // Registered outputs of the report applied in the cycle before
      if (pending.size() != 0 && pending[0].arrival + 8 == cycle) begin
        pending_t done;
        done = pending.pop_front();
        if (credit.valid !== done.expect_credit
            || (done.expect_credit && (credit.account !== done.report.account
            || credit.amount !== loop_value_t'({1'b0, done.credit})))) begin
          error_count++;
          if (error_count < 10) begin
            $display("cycle %0d: credit %p, expected %0b %0d", cycle, credit, done.expect_credit,
                     done.credit);
          end
        end
        if (unknown !== done.expect_unknown) begin
          error_count++;
          if (error_count < 10) $display("cycle %0d: unknown %0b", cycle, unknown);
        end
        if (saturated !== done.expect_saturated) begin
          error_count++;
          if (error_count < 10) $display("cycle %0d: saturated %0b", cycle, saturated);
        end
        credit_count += done.expect_credit;
        unknown_count += done.expect_unknown;
      end else if (credit.valid || unknown || saturated) begin
        error_count++;
        if (error_count < 10) $display("cycle %0d: credit or unknown with no report", cycle);
      end

      // Reads
      begin
        logic expect_read;
        expect_read = 1'b0;
        foreach (pending[index]) begin
          if (pending[index].arrival + 4 == cycle) expect_read = 1'b1;
        end
        if (read !== expect_read) begin
          error_count++;
          if (error_count < 10) $display("cycle %0d: read %0b out of turn", cycle, read);
        end
      end
      read_pending = read;
      read_pending_set = read_set;

      // Table after the edge: lanes, then the report, then restores
      for (int unsigned index = 0; index < HotSets; index++) begin
        slot_record_t row[SlotWayCount];
        row = table_q[index];
        for (int unsigned lane = 0; lane < LaneCount; lane++) apply(row, index, lane_write[lane]);
        apply(row, index, expect_write);
        for (int unsigned port = 0; port < 2 * LaneCount; port++)
        apply(row, index, restore_write[port]);
        table_q[index] = row;
      end
    end

    @(negedge clk);
    $display("slot_report: %0d reports, %0d live, %0d position only, %0d credits, %0d releases,",
             report_count, live_count, position_only_count, credit_count, release_count);
    $display("  %0d unknown, %0d on an undecided quote, %0d releases under a touch, %0d errors",
             unknown_count, undecided_count, release_in_flight_count, error_count);
    $display("  saturated: %0d high, %0d low, %0d order, %0d live quote, %0d position only",
             saturated_high_count, saturated_low_count, saturated_order_count,
             saturated_live_count, saturated_position_only_count);
    if (error_count != 0 || live_count == 0 || release_count == 0
        || release_in_flight_count == 0 || unknown_count == 0
        || position_only_count == 0 || undecided_count == 0 || saturated_high_count == 0
        || saturated_low_count == 0 || saturated_order_count == 0 || saturated_live_count == 0
        || saturated_position_only_count == 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

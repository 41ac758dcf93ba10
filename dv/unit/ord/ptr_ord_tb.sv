// Open-order table unit testbench

// The model runs with blocking assignments inside the clock process, counters start from a
// declared value, the checks sample the reset, and beats are built whole while the table reads
// only some of their fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_ord_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned Ways = 4;
  localparam int unsigned SetCount = OrderCount / Ways;
  localparam int unsigned SetBits = $clog2(SetCount);
  localparam int unsigned InitLimit = SetCount / OrderBankCount + 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned Stages = StageSelect;
  localparam int unsigned CollisionStep = 1 << (2 * SetBits);
  localparam int unsigned DrainCycles = 64;
  localparam int unsigned ReportDelay = 4;
  localparam int unsigned Horizon = 32;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned HoldLevel = 7;
  localparam int unsigned BaseAge = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test. The testbench plays the framer at cycle 1, the instrument table at cycle
  // 2, the select stage, whose verdict it builds from the model, and the report parser.
  beat_t                           beat_s1;
  instr_rec_t   [   LaneCount-1:0] instr_s2;
  verdict_t                        verdict_s6;
  logic                            rpt_valid;
  report_type_e                    rpt_type;
  logic         [AccountWidth-1:0] rpt_account;
  logic         [            31:0] rpt_client;
  logic         [    QtyWidth-1:0] rpt_quantity;
  reason_e                         reason_s5;
  logic         [   LaneCount-1:0] capacity_s5;
  ord_replace_t [   LaneCount-1:0] replace_s3;
  slot_report_t                    rpt_result;
  logic                            rpt_unknown;
  logic                            hold;
  logic                            init_done;

  ptr_ord u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ing_ord_beat_s1_i     (beat_s1),
      .ref_ord_instr_s2_i    (instr_s2),
      .acct_ord_verdict_s6_i (verdict_s6),
      .xrp_ord_valid_i       (rpt_valid),
      .xrp_ord_type_i        (rpt_type),
      .xrp_ord_account_i     (rpt_account),
      .xrp_ord_client_i      (rpt_client),
      .xrp_ord_quantity_i    (rpt_quantity),
      .ord_acct_reason_s5_o  (reason_s5),
      .ord_acct_capacity_s5_o(capacity_s5),
      .ord_slot_replace_s3_o (replace_s3),
      .ord_xrp_report_o      (rpt_result),
      .ord_xrp_unknown_o     (rpt_unknown),
      .ord_ing_hold_o        (hold),
      .ord_init_done_o       (init_done)
  );

  // Messages. Cycles are those in which a beat or report is presented to the table.
  typedef struct {
    logic [7:0]   kind;
    logic [15:0]  account;
    logic [31:0]  client;
    reason_e      framer_reason;
    bit           entry_reject;
    bit           entry_error;
    int unsigned  gap;
    order_entry_t entry;
    longint       first_cycle;
    longint       last_cycle;
    // Filled by the model at the select stages
    reason_e      header_reason;
    bit           header_capacity;
    bit           ord_ok;
    bit           accepted;
  } message_t;

  typedef struct {
    beat_t beat;
    int    id;
  } item_t;

  typedef struct {
    int unsigned  gap;
    report_type_e rpt_type;
    logic [15:0]  account;
    logic [31:0]  client;
    logic [15:0]  quantity;
    longint       cycle;
  } report_item_t;

  message_t     messages                        [$];
  item_t        stream                          [$];
  report_item_t reports                         [$];
  report_item_t sent_reports                    [$];

  // Run control
  int unsigned  random_messages = 6000;
  int unsigned  error_count = 0;
  longint       cycle = 0;
  bit           ready_q = 1'b0;
  bit           running = 1'b0;
  int unsigned  report_gap = 0;
  bit           report_last = 1'b0;

  int unsigned  seen_duplicate = 0;
  int unsigned  seen_unknown = 0;
  int unsigned  seen_capacity = 0;
  int unsigned  seen_cancel_open = 0;
  int unsigned  seen_replace_open = 0;
  int unsigned  seen_inserted = 0;
  int unsigned  seen_back_to_back_duplicate = 0;
  int unsigned  seen_in_flight = 0;
  int unsigned  seen_hold = 0;
  int unsigned  seen_later_entry = 0;
  int unsigned  seen_handover = 0;
  int unsigned  seen_handover_after_report = 0;
  int unsigned  seen_report_fill = 0;
  int unsigned  seen_report_removed = 0;
  int unsigned  seen_report_missing = 0;
  int unsigned  seen_race = 0;
  int unsigned  seen_report_sell = 0;
  int unsigned  seen_resets = 0;
  int unsigned  max_level = 0;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Reference model. Orders by key under the documented set hash, the low SetBits bits of
  // client id XOR (client id >> SetBits) XOR account. Writes of the last few cycles stay in a
  // list with the cycle stamps that decide who sees them.
  typedef struct {
    logic [InstrumentWidth-1:0] instrument;
    bit sell;
    logic [15:0] quantity;
    longint unsigned unit;
    longint unsigned notional;
  } order_t;

  typedef struct {
    bit from_report;
    longint stamp;
    longint write_cycle;
    longint key;
    int unsigned set;
    bit present;
    order_t order;
  } event_t;

  order_t      base_orders [longint];
  int unsigned base_members[int unsigned];
  event_t      recent      [$];

  function automatic int unsigned model_set(logic [15:0] account, logic [31:0] client);
    longint unsigned mixed;
    mixed = longint'(client) ^ (longint'(client) >> SetBits) ^ longint'(account);
    return int'(mixed % 64'(SetCount));
  endfunction

  function automatic longint model_key(logic [15:0] account, logic [31:0] client);
    return (longint'(account) << 32) | longint'(client);
  endfunction

  function automatic int unsigned key_set(longint key);
    return model_set(16'(key >> 32), 32'(key));
  endfunction

  function automatic logic [15:0] multiplier_of(logic [31:0] instrument);
    return 16'((instrument * 32'd2654435761) >> 16) | 16'd1;
  endfunction

  function automatic longint unsigned magnitude(logic signed [31:0] price);
    return (price < 0) ? longint'(-longint'(price)) : longint'(price);
  endfunction

  function automatic bit is_lookup(logic [7:0] kind);
    return kind == MsgNewOrder || kind == MsgCancel || kind == MsgReplace;
  endfunction

  // View of one key and one set, with message writes up to a last-beat cycle and report writes
  // up to a report cycle
  typedef struct {
    bit found;
    order_t order;
    int unsigned members;
  } view_t;

  function automatic view_t model_view(longint key, int unsigned set, longint message_limit,
                                       longint report_limit);
    view_t view;
    bit    overlay[longint];
    view.found = base_orders.exists(key);
    view.order = '{default: '0};
    if (view.found) view.order = base_orders[key];
    view.members = base_members.exists(set) ? base_members[set] : 0;
    foreach (recent[index]) begin
      event_t write;
      bit     existed;
      write = recent[index];
      if (write.from_report ? write.stamp > report_limit : write.stamp > message_limit) continue;
      if (write.set == set) begin
        existed = overlay.exists(write.key) ? overlay[write.key] : base_orders.exists(write.key);
        if (write.present && !existed) view.members++;
        if (!write.present && existed) view.members--;
        overlay[write.key] = write.present;
      end
      if (write.key == key) begin
        view.found = write.present;
        view.order = write.order;
      end
    end
    return view;
  endfunction

  function automatic void add_write(bit from_report, longint stamp, longint write_cycle,
                                    longint key, bit present, order_t order);
    event_t write;
    int     position;
    write = '{
        from_report: from_report,
        stamp: stamp,
        write_cycle: write_cycle,
        key: key,
        set: key_set(key),
        present: present,
        order: order
    };
    position = recent.size();
    while (position > 0 && recent[position-1].write_cycle > write_cycle) position--;
    recent.insert(position, write);
    queue_push(write_cycle, write.set % OrderBankCount);
  endfunction

  // Writes every later view sees move into the base
  function automatic void age_writes();
    while (recent.size() != 0 && recent[0].stamp + BaseAge <= cycle) begin
      event_t write;
      bit     existed;
      write   = recent.pop_front();
      existed = base_orders.exists(write.key);
      if (write.present) begin
        if (!existed) begin
          base_members[write.set] = (base_members.exists(write.set) ? base_members[write.set] : 0) +
              1;
        end
        base_orders[write.key] = write.order;
      end else if (existed) begin
        base_orders.delete(write.key);
        base_members[write.set]--;
      end
    end
  endfunction

  // Queue levels of each bank and copy, as the specification counts them
  int unsigned level [OrderBankCount][             2];
  int unsigned pushes[longint]       [OrderBankCount];
  bit          reads [OrderBankCount][             2];

  function automatic void queue_push(longint write_cycle, int unsigned bank);
    if (!pushes.exists(write_cycle)) begin
      for (int unsigned index = 0; index < OrderBankCount; index++) begin
        pushes[write_cycle][index] = 0;
      end
    end
    pushes[write_cycle][bank]++;
  endfunction

  function automatic bit model_hold();
    for (int unsigned bank = 0; bank < OrderBankCount; bank++) begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        if (level[bank][copy] >= HoldLevel) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void queue_cycle();
    for (int unsigned bank = 0; bank < OrderBankCount; bank++) begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        if (!reads[bank][copy] && level[bank][copy] != 0) level[bank][copy]--;
        if (pushes.exists(cycle)) level[bank][copy] += pushes[cycle][bank];
        if (level[bank][copy] > max_level) max_level = level[bank][copy];
        if (level[bank][copy] > QueueDepth) fail("model queue past its depth");
        reads[bank][copy] = 1'b0;
      end
    end
    if (pushes.exists(cycle)) pushes.delete(cycle);
  endfunction

  // Beat building
  function automatic order_entry_t random_order_entry();
    order_entry_t entry;
    entry = '0;
    entry.instrument = $urandom_range(InstrumentCount - 1);
    entry.price = $urandom_range(100000) - 50000;
    if ($urandom_range(9) == 0) entry.price = (entry.price < 0) ? 32'sh8000_0000 : 32'sh7fff_ffff;
    entry.qty = 16'($urandom_range(1, 500));
    if ($urandom_range(19) == 0) entry.qty = 16'hffff;
    entry.side = 8'($urandom_range(1));
    return entry;
  endfunction

  function automatic logic [LaneWidth-1:0] random_quote_entry();
    quote_entry_t entry;
    entry.instrument = $urandom_range(InstrumentCount - 1);
    entry.bid_px = $urandom_range(1000);
    entry.ask_px = entry.bid_px + 1;
    entry.bid_qty = 16'($urandom_range(100));
    entry.ask_qty = 16'($urandom_range(100));
    return entry;
  endfunction

  function automatic void idle(int unsigned cycles);
    item_t item;
    item.beat = '0;
    item.id   = -1;
    repeat (cycles) stream.push_back(item);
  endfunction

  // Small-build entries may come a few cycles after their header
  function automatic void add_message(logic [7:0] kind, logic [15:0] account, logic [31:0] client,
                                      reason_e framer_reason, bit entry_reject, bit entry_error,
                                      int unsigned gap, int unsigned entry_delay);
    message_t    message;
    msg_header_t header;
    int unsigned count;
    int unsigned beats;
    int          id;

    message = '{
        kind: kind,
        account: account,
        client: client,
        framer_reason: framer_reason,
        entry_reject: entry_reject,
        entry_error: entry_error,
        gap: gap,
        entry: random_order_entry(),
        first_cycle: -1,
        last_cycle: -1,
        header_reason: RsnNone,
        header_capacity: 1'b0,
        ord_ok: 1'b0,
        accepted: 1'b0
    };
    id = messages.size();
    messages.push_back(message);

    count = (kind == MsgNewOrder || kind == MsgReplace) ? 1
        : (kind == MsgMassQuote) ? $urandom_range(1, 3) : 0;
    beats = count / LaneCount + 1;

    header = '0;
    header.msg_type = kind;
    header.count = 16'(count);
    header.seq_num = 32'(id);
    header.account = account;
    header.client_id = client;

    idle(gap);
    for (int unsigned index = 0; index < beats; index++) begin
      item_t item;
      item.id = id;
      item.beat = '0;
      item.beat.valid = 1'b1;
      item.beat.first = index == 0;
      item.beat.last = index == beats - 1;
      item.beat.msg_reason = framer_reason;
      item.beat.index = BeatIndexWidth'(index);
      item.beat.msg.header = header;
      item.beat.keep = '1;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        int unsigned position;
        position = index * LaneCount + lane;
        if (position == 0) begin
          item.beat.data[lane*LaneWidth+:LaneWidth] = LaneWidth'(header);
        end else if (position <= count) begin
          item.beat.data[lane*LaneWidth+:LaneWidth] = (kind == MsgMassQuote)
              ? random_quote_entry() : LaneWidth'(message.entry);
          item.beat.entry_valid[lane] = !entry_error;
          item.beat.entry_index[lane] = EntryIndexWidth'(position - 1);
        end
      end
      // A framing error on the entry beat clears its entries, as the framer does
      if (entry_error && index == beats - 1) begin
        item.beat.frame_error = 1'b1;
      end
      if (index == 1) begin
        idle(entry_delay);
      end
      stream.push_back(item);
    end
  endfunction

  function automatic void add_order(logic [7:0] kind, logic [15:0] account, logic [31:0] client,
                                    bit entry_reject, int unsigned gap);
    add_message(kind, account, client, RsnNone, entry_reject, 1'b0, gap, 0);
  endfunction

  function automatic void add_report(int unsigned gap, report_type_e kind, logic [15:0] account,
                                     logic [31:0] client, logic [15:0] quantity);
    report_item_t item;
    item = '{
        gap: gap,
        rpt_type: kind,
        account: account,
        client: client,
        quantity: quantity,
        cycle: -1
    };
    reports.push_back(item);
  endfunction

  function automatic report_type_e random_report_type();
    case ($urandom_range(
        9
    ))
      0: return RptAck;
      1, 2: return RptCancel;
      3: return RptReject;
      4: return report_type_e'(8'($urandom_range(5, 255)));
      default: return RptFill;
    endcase
  endfunction

  // Conservative rules for the single orders still undecided when a header is judged
  function automatic bit in_flight(longint key, longint last_cycle, bit replaces_too);
    for (int index = messages.size() - 1; index >= 0; index--) begin
      message_t other;
      other = messages[index];
      if (other.last_cycle == last_cycle && other.ord_ok && other.framer_reason == RsnNone
          && !other.entry_error && model_key(
              other.account, other.client
          ) == key &&
              (other.kind == MsgNewOrder || (replaces_too && other.kind == MsgReplace))) begin
        return 1'b1;
      end
      if (other.last_cycle >= 0 && other.last_cycle < last_cycle - 2) break;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned in_flight_inserts(int unsigned set, longint last_cycle);
    int unsigned count;
    count = 0;
    for (int index = messages.size() - 1; index >= 0; index--) begin
      message_t other;
      other = messages[index];
      if (other.last_cycle == last_cycle && other.ord_ok && other.framer_reason == RsnNone
          && !other.entry_error && other.kind == MsgNewOrder
          && model_set(
              other.account, other.client
          ) == set) begin
        count++;
      end
      if (other.last_cycle >= 0 && other.last_cycle < last_cycle - 2) break;
    end
    return count;
  endfunction

  function automatic bit raced(longint key, longint last_cycle);
    foreach (sent_reports[index]) begin
      report_item_t item;
      item = sent_reports[index];
      if (item.cycle >= last_cycle - 1 && item.cycle <= last_cycle + 2 && model_key(
              item.account, item.client
          ) == key && (item.rpt_type == RptFill || item.rpt_type == RptCancel ||
                       item.rpt_type == RptReject)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Select stage of the beat at cycle 5: check the table's answer and the hand-over the beat
  // carried at cycle 3, then build the verdict and record the outcome
  function automatic verdict_t judge(beat_t beat, int id, ord_replace_t [LaneCount-1:0] handover,
                                     longint beat_cycle);
    verdict_t                    verdict;
    message_t                    message;
    longint                      key;
    int unsigned                 set;
    view_t                       view;
    bit                          pending_new;
    bit                          pending_any;
    reason_e                     expect_reason;
    logic        [LaneCount-1:0] expect_capacity;
    logic        [LaneCount-1:0] rejected;
    bit                          has_entry;

    verdict = '0;
    verdict.valid = 1'b1;
    message = messages[id];
    key = model_key(message.account, message.client);
    set = model_set(message.account, message.client);
    has_entry = beat.entry_valid != '0;
    if (has_entry) message.last_cycle = beat_cycle;

    if (beat.first && is_lookup(message.kind)) begin
      view = model_view(key, set, beat_cycle - 2, beat_cycle - 1);
      pending_new = in_flight(key, beat_cycle - 1, 1'b0);
      pending_any = in_flight(key, beat_cycle - 1, 1'b1) || in_flight(key, beat_cycle - 2, 1'b1);
      view.members += in_flight_inserts(set, beat_cycle - 1);
      message.header_reason   = RsnNone;
      message.header_capacity = 1'b0;
      if (message.kind == MsgNewOrder && (view.found || pending_new)) begin
        message.header_reason = RsnDuplicate;
      end else if (message.kind == MsgCancel && !(view.found || pending_new)) begin
        message.header_reason = RsnUnknownId;
      end else if (message.kind == MsgReplace && (!view.found || pending_any)) begin
        message.header_reason = RsnUnknownId;
      end else if (message.kind == MsgNewOrder && view.members >= Ways) begin
        message.header_capacity = 1'b1;
      end
      if (pending_new || pending_any) seen_in_flight++;
      if (message.header_reason == RsnDuplicate) seen_duplicate++;
      if (message.header_reason == RsnUnknownId) seen_unknown++;
      if (message.kind == MsgCancel && message.header_reason == RsnNone) seen_cancel_open++;
      if (message.kind == MsgReplace && message.header_reason == RsnNone) seen_replace_open++;
    end

    expect_reason = is_lookup(message.kind) ? message.header_reason : RsnNone;
    if (expect_reason == RsnNone && message.kind == MsgReplace && has_entry && raced(
            key, beat_cycle
        )) begin
      expect_reason = RsnUnknownId;
      seen_race++;
    end
    expect_capacity = (expect_reason == RsnNone && message.header_capacity) ? beat.entry_valid : '0;
    if (has_entry) message.ord_ok = expect_reason == RsnNone && expect_capacity == '0;

    if (reason_s5 !== expect_reason) begin
      fail($sformatf(
           "message %0d type %0d account %0d client %08h: reason %02h, expected %02h",
           id,
           message.kind,
           message.account,
           message.client,
           reason_s5,
           expect_reason
           ));
    end
    if (capacity_s5 !== expect_capacity) begin
      fail($sformatf(
           "message %0d client %08h set %0d: full set lanes %b, expected %b",
           id,
           message.client,
           set,
           capacity_s5,
           expect_capacity
           ));
    end

    // Hand-over of the replaced order, checked for a replace the table lets through
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      ord_replace_t expect_handover;
      expect_handover = '0;
      if (message.kind == MsgReplace && beat.entry_valid[lane] && expect_reason == RsnNone) begin
        view = model_view(key, set, beat_cycle - 3, beat_cycle - 2);
        if (view.found) begin
          expect_handover.valid = 1'b1;
          expect_handover.sell = view.order.sell;
          expect_handover.instrument = view.order.instrument;
          expect_handover.quantity = view.order.quantity;
          expect_handover.notional = view.order.notional;
          seen_handover++;
        end
        if (handover[lane] !== expect_handover) begin
          fail($sformatf(
               "message %0d lane %0d: hand-over %p, expected %p",
               id,
               lane,
               handover[lane],
               expect_handover
               ));
        end
      end else if (handover[lane].valid && !(message.kind == MsgReplace
                                             && beat.entry_valid[lane])) begin
        fail($sformatf("message %0d lane %0d: hand-over without a replace entry", id, lane));
      end
    end

    verdict.msg_reason = (message.framer_reason != RsnNone) ? message.framer_reason : expect_reason;
    rejected = (message.entry_reject || expect_capacity != '0) ? beat.entry_valid : '0;
    if (verdict.msg_reason == RsnNone) begin
      verdict.entry_reject = rejected;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (rejected[lane]) begin
          verdict.entry_reason[lane] = (expect_capacity != '0) ? RsnCapacity : RsnNotional;
        end
      end
    end

    if (expect_capacity != '0) seen_capacity++;
    if (!beat.first && has_entry) seen_later_entry++;
    if (beat.first && message.kind == MsgNewOrder && expect_reason == RsnDuplicate && id > 0
        && messages[id-1].accepted && messages[id-1].kind == MsgNewOrder
        && model_key(
            messages[id-1].account, messages[id-1].client
        ) == key) begin
      seen_back_to_back_duplicate++;
    end

    // An order that passes on its entry beat is written in the next cycle
    if (has_entry && verdict.msg_reason == RsnNone && verdict.entry_reject == '0
        && (message.kind == MsgNewOrder || message.kind == MsgReplace)) begin
      order_t order;
      logic [15:0] multiplier;
      message.accepted = 1'b1;
      multiplier = multiplier_of(message.entry.instrument);
      order.instrument = message.entry.instrument[InstrumentWidth-1:0];
      order.sell = message.entry.side == 8'd1;
      // A replace keeps the instrument and side of the order it takes over
      if (message.kind == MsgReplace) begin
        view = model_view(key, set, beat_cycle - 3, beat_cycle - 2);
        if (view.found) begin
          order.instrument = view.order.instrument;
          order.sell = view.order.sell;
        end
      end
      order.quantity = message.entry.qty;
      order.unit = magnitude(message.entry.price) * longint'(multiplier);
      order.notional = order.unit * longint'(message.entry.qty);
      add_write(1'b0, beat_cycle, beat_cycle + 5, key, 1'b1, order);
      if (message.kind == MsgNewOrder) seen_inserted++;
    end

    messages[id] = message;
    return verdict;
  endfunction

  // Report answer, due four cycles after the report was presented
  function automatic void check_report(report_item_t item);
    longint              key;
    view_t               view;
    slot_report_t        expect_result;
    bit                  expect_unknown;
    logic         [15:0] leave;
    logic         [15:0] stay;
    key = model_key(item.account, item.client);
    view = model_view(key, key_set(key), item.cycle - 3, item.cycle - 1);
    expect_result = '0;
    expect_unknown = !view.found;
    leave = '0;
    if (view.found) begin
      if (item.rpt_type == RptFill) begin
        leave = (item.quantity < view.order.quantity) ? item.quantity : view.order.quantity;
      end else if (item.rpt_type == RptCancel || item.rpt_type == RptReject) begin
        leave = view.order.quantity;
      end
      stay = view.order.quantity - leave;
      expect_result.valid = 1'b1;
      expect_result.order = 1'b1;
      expect_result.rpt_type = item.rpt_type;
      expect_result.account = item.account[AccountWidth-1:0];
      expect_result.instrument = view.order.instrument;
      expect_result.sell = view.order.sell;
      expect_result.quantity = leave;
      expect_result.version = item.client;
      expect_result.notional = view.order.unit * longint'(leave);
      if (view.order.sell) seen_report_sell++;
      if (item.rpt_type == RptFill && stay != 0) begin
        order_t order;
        order = view.order;
        order.quantity = stay;
        order.notional = order.unit * longint'(stay);
        add_write(1'b1, item.cycle, item.cycle + ReportDelay, key, 1'b1, order);
        seen_report_fill++;
      end else if (item.rpt_type == RptFill || item.rpt_type == RptCancel
                   || item.rpt_type == RptReject) begin
        add_write(1'b1, item.cycle, item.cycle + ReportDelay, key, 1'b0, view.order);
        seen_report_removed++;
      end
    end else begin
      seen_report_missing++;
    end
    if (rpt_result !== expect_result || rpt_unknown !== expect_unknown) begin
      fail($sformatf(
           "report client %08h type %0d: result %p unknown %b, expected %p unknown %b",
           item.client,
           item.rpt_type,
           rpt_result,
           rpt_unknown,
           expect_result,
           expect_unknown
           ));
    end
  endfunction

  // Pipeline of the testbench, cycle 1 to 5
  int                           pipe_id      [Stages+1];
  beat_t                        pipe_beat    [Stages+1];
  longint                       pipe_cycle   [Stages+1];
  ord_replace_t [LaneCount-1:0] pipe_handover[Stages+1];

  function automatic void reset_model();
    base_orders.delete();
    base_members.delete();
    recent.delete();
    pushes.delete();
    sent_reports.delete();
    for (int unsigned bank = 0; bank < OrderBankCount; bank++) begin
      level[bank][0] = 0;
      level[bank][1] = 0;
      reads[bank][0] = 1'b0;
      reads[bank][1] = 1'b0;
    end
    for (int stage = 1; stage <= Stages; stage++) begin
      pipe_beat[stage] = '0;
      pipe_id[stage] = -1;
      pipe_cycle[stage] = -1;
      pipe_handover[stage] = '0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1      <= '0;
      verdict_s6   <= '0;
      rpt_valid    <= 1'b0;
      rpt_type     <= RptNone;
      rpt_account  <= '0;
      rpt_client   <= '0;
      rpt_quantity <= '0;
      ready_q = 1'b0;
      report_last = 1'b0;
      reset_model();
    end else begin
      item_t item;
      bit    expect_hold;
      bit    report_due;
      cycle++;
      if (hold) seen_hold++;

      // Hold, from the levels after the edge existed this cycle
      expect_hold = model_hold();
      if (hold !== expect_hold) fail($sformatf("hold %b, expected %b", hold, expect_hold));

      // Report answers of this cycle, ahead of the views that may see them
      while (sent_reports.size() != 0 && sent_reports[0].cycle + 2 * ReportDelay < cycle) begin
        void'(sent_reports.pop_front());
      end
      report_due = 1'b0;
      foreach (sent_reports[index]) begin
        if (sent_reports[index].cycle + ReportDelay == cycle) begin
          check_report(sent_reports[index]);
          report_due = 1'b1;
        end
      end
      if (!report_due && (rpt_result.valid || rpt_unknown)) begin
        fail("report answer without a report due");
      end

      // Hand-over of the beat at cycle 3
      pipe_handover[3] = replace_s3;

      // Select stage
      if (pipe_beat[Stages].valid) begin
        verdict_s6 <=
            judge(pipe_beat[Stages], pipe_id[Stages], pipe_handover[Stages], pipe_cycle[Stages]);
      end else begin
        verdict_s6 <= '0;
        if (reason_s5 !== RsnNone || capacity_s5 !== '0) begin
          fail("order reasons without a beat at the select stage");
        end
      end

      // Queue levels after this edge
      if (pipe_beat[1].valid && pipe_beat[1].first && is_lookup(
              pipe_beat[1].msg.header.msg_type
          )) begin
        reads[model_set(pipe_beat[1].msg.header.account, pipe_beat[1].msg.header.client_id)%
              OrderBankCount][0] = 1'b1;
      end
      if (rpt_valid) begin
        reads[model_set(16'(rpt_account), rpt_client)%OrderBankCount][1] = 1'b1;
      end
      queue_cycle();
      age_writes();

      for (int stage = Stages; stage > 1; stage--) begin
        pipe_beat[stage] = pipe_beat[stage-1];
        pipe_id[stage] = pipe_id[stage-1];
        pipe_cycle[stage] = pipe_cycle[stage-1];
        pipe_handover[stage] = pipe_handover[stage-1];
      end

      // Ingress, the ready follows the hold one edge late as in the framer
      item.beat = '0;
      item.id   = -1;
      if (running && ready_q && stream.size() != 0) begin
        item = stream.pop_front();
      end
      beat_s1 <= item.beat;
      pipe_beat[1] = item.beat;
      pipe_id[1] = item.id;
      pipe_cycle[1] = cycle + 1;
      pipe_handover[1] = '0;
      if (item.id >= 0 && item.beat.first) messages[item.id].first_cycle = cycle + 1;
      ready_q = init_done && !hold;

      // Reports never wait, at most one every two cycles
      rpt_valid <= 1'b0;
      if (running && !report_last && reports.size() != 0) begin
        if (reports[0].gap != 0) begin
          reports[0].gap--;
          report_last = 1'b0;
        end else begin
          report_item_t report;
          report = reports.pop_front();
          report.cycle = cycle + 1;
          sent_reports.push_back(report);
          rpt_valid    <= 1'b1;
          rpt_type     <= report.rpt_type;
          rpt_account  <= report.account[AccountWidth-1:0];
          rpt_client   <= report.client;
          rpt_quantity <= report.quantity;
          report_last = 1'b1;
        end
      end else begin
        report_last = 1'b0;
      end
    end
  end

  // Instrument records at cycle 2, only the multiplier is stored
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      instr_s2[lane] = '0;
      instr_s2[lane].valid = 1'b1;
      instr_s2[lane].multiplier = multiplier_of(pipe_beat[2].data[lane*LaneWidth+:32]);
    end
  end

  // Traffic
  logic [15:0] accounts[3];

  function automatic logic [31:0] collision_client(int unsigned group, int unsigned member);
    return 32'(group * 977 + 5) + 32'(member * CollisionStep);
  endfunction

  task automatic wait_drained();
    while (stream.size() != 0 || reports.size() != 0) @(posedge clk);
    repeat (Stages + 8) @(posedge clk);
  endtask

  // Reset in the middle of traffic, the table starts empty again
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    stream.delete();
    reports.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    seen_resets++;
    wait_init();
  endtask

  task automatic wait_init();
    int unsigned init_cycles;
    init_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      init_cycles++;
      if (init_cycles > InitLimit) begin
        $fatal(1, "init not done after %0d cycles", init_cycles);
      end
    end
  endtask

  function automatic void random_report(int unsigned gap, logic [15:0] account,
                                        logic [31:0] client);
    add_report(gap, random_report_type(), account, client, ($urandom_range(3
               ) == 0) ? 16'($urandom()) : 16'($urandom_range(1, 200)));
  endfunction

  initial begin
    int unsigned sent;
    int unsigned length;
    logic [31:0] base;

    void'($value$plusargs("messages=%d", random_messages));
    accounts[0] = 16'd1;
    accounts[1] = 16'(AccountCount - 1);
    accounts[2] = 16'(AccountCount / 2 + 3);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait_init();
    running = 1'b1;

    // Fill one set, then overflow it, back to back
    for (int unsigned member = 0; member < Ways + 2; member++) begin
      add_order(MsgNewOrder, accounts[0], collision_client(0, member), 1'b0, 0);
    end
    // A cancel leaves its order open
    add_order(MsgCancel, accounts[0], collision_client(0, 1), 1'b0, 0);
    add_order(MsgNewOrder, accounts[0], collision_client(0, 1), 1'b0, 0);
    add_order(MsgCancel, accounts[0], collision_client(0, Ways), 1'b0, 0);
    add_order(MsgReplace, accounts[0], collision_client(0, 2), 1'b0, 0);
    add_order(MsgReplace, accounts[0], collision_client(0, Ways + 1), 1'b0, 0);
    add_order(MsgNewOrder, accounts[0], collision_client(0, 3), 1'b0, 0);
    wait_drained();

    // Fills take the set apart, then the set fills again
    for (int unsigned member = 0; member < Ways; member++) begin
      add_report(1, RptFill, accounts[0], collision_client(0, member), 16'd1);
      add_report(1, RptCancel, accounts[0], collision_client(0, member), 16'd0);
    end
    wait_drained();
    for (int unsigned member = 0; member < Ways + 1; member++) begin
      add_order(MsgNewOrder, accounts[0], collision_client(0, member + 8), 1'b0, 0);
    end
    wait_drained();

    // Same key back to back, the first one accepted or not
    for (int unsigned train = 0; train < 300; train++) begin
      logic [15:0] account;
      account = accounts[$urandom_range(2)];
      base = $urandom();
      length = $urandom_range(2, 6);
      for (int unsigned copy = 0; copy < length; copy++) begin
        add_message(($urandom_range(3) == 0) ? MsgReplace : MsgNewOrder, account, base,
                    ($urandom_range(9) == 0) ? RsnSequence : RsnNone, $urandom_range(1) == 0, 1'b0,
                    $urandom_range(1) == 0 ? 0 : $urandom_range(1, 2), 0);
      end
      if ($urandom_range(3) == 0) add_order(MsgCancel, account, base, 1'b0, 0);
    end
    wait_drained();

    // An order, then zero to five one-beat messages, then an order on the same key or set, so
    // that the second one meets the first at every stage between lookup and select
    for (int unsigned trial = 0; trial < 600; trial++) begin
      logic [15:0] account;
      int unsigned spacing;
      account = accounts[$urandom_range(2)];
      base = $urandom() & (CollisionStep - 1);
      spacing = trial % 6;
      for (int unsigned member = 0; member < Ways - 1; member++) begin
        add_order(MsgNewOrder, account, base + 32'(member * CollisionStep), 1'b0, 0);
      end
      idle(Stages);
      add_order(MsgNewOrder, account, base + 32'((Ways - 1) * CollisionStep), $urandom_range(1
                ) == 0, 0);
      for (int unsigned filler = 0; filler < spacing; filler++) begin
        add_order(($urandom_range(1) == 0) ? MsgCancel : MsgMassCancel, accounts[0], $urandom(),
                  1'b0, 0);
      end
      case ($urandom_range(
          2
      ))
        0: add_order(MsgNewOrder, account, base + 32'((Ways - 1) * CollisionStep), 1'b0, 0);
        1: add_order(MsgReplace, account, base + 32'((Ways - 1) * CollisionStep), 1'b0, 0);
        default: add_order(MsgNewOrder, account, base + 32'(Ways * CollisionStep), 1'b0, 0);
      endcase
    end
    wait_drained();

    // A report meets an order message of its key at every offset
    for (int unsigned trial = 0; trial < 1200; trial++) begin
      logic [15:0] account;
      logic [7:0] kind;
      int unsigned offset;
      account = accounts[$urandom_range(2)];
      base = $urandom();
      add_order(MsgNewOrder, account, base, 1'b0, 0);
      idle(Stages + 3);
      wait_drained();
      kind = ($urandom_range(2) == 0) ?
          MsgNewOrder : ($urandom_range(1) == 0) ? MsgCancel : MsgReplace;
      offset = $urandom_range(12);
      add_order(kind, account, base, 1'b0, 6);
      random_report(offset, account, base);
      if ($urandom_range(1) == 0) random_report(1, account, base);
      if ($urandom_range(1) == 0) add_order(MsgReplace, account, base, 1'b0, $urandom_range(4));
    end
    wait_drained();

    // Random mix on keys that crowd a few sets, with reports on the same keys
    for (int unsigned index = 0; index < random_messages; index++) begin
      logic        [ 7:0] kind;
      logic        [15:0] account;
      logic        [31:0] client;
      int unsigned        pick;
      reason_e            framer_reason;
      bit                 entry_error;

      pick = $urandom_range(99);
      kind = (pick < 45) ? MsgNewOrder : (pick < 65) ? MsgCancel : (pick < 85) ? MsgReplace
          : (pick < 93) ? MsgMassQuote : MsgMassCancel;
      account = accounts[$urandom_range(2)];
      if ($urandom_range(9) == 0) begin
        client = $urandom();
      end else begin
        client = collision_client($urandom_range(1, 8), $urandom_range(6));
      end
      framer_reason = ($urandom_range(19) == 0) ? RsnSequence : RsnNone;
      // In the large build the entry shares the header's beat, so its framing error is the
      // header's LENGTH
      entry_error   = (kind == MsgNewOrder || kind == MsgReplace) && ($urandom_range(29) == 0);
      if (entry_error && LaneCount > 1) begin
        framer_reason = RsnLength;
      end
      add_message(kind, account, client, framer_reason, $urandom_range(6) == 0, entry_error,
                  ($urandom_range(3) == 0) ? $urandom_range(1, 3) : 0, ($urandom_range(4
                  ) == 0) ? $urandom_range(1, 3) : 0);
      if ($urandom_range(2) == 0) begin
        random_report($urandom_range(3), accounts[$urandom_range(2)], collision_client(
                      $urandom_range(1, 8), $urandom_range(6)));
      end
      if (reports.size() > 8) wait_drained();
    end
    wait_drained();

    // Every order into bank 0, back to back, with fills of the same bank, so its queues fill
    // while the bank is read. We start from an empty table, because orders left by the random
    // mix can fill bank 0's sets, and the cancels of orders that were never taken write nothing.
    reset_dut();
    sent = 0;
    for (int unsigned index = 0; sent < SetCount / (2 * OrderBankCount); index++) begin
      logic [31:0] client;
      client = 32'h4000_0000 + 32'(index);
      if (model_set(accounts[1], client) % OrderBankCount == 0) begin
        add_order(MsgNewOrder, accounts[1], client, 1'b0, 0);
        if (sent > 8) begin
          add_report(0, RptFill, accounts[1], client - 32'd8, 16'd1);
        end
        sent++;
      end
    end
    wait_drained();

    // Cancels of bank-0 orders read the bank in every cycle while fills of the same orders
    // write it, so only the hold lets the queues drain
    for (int unsigned round = 0; round < 4; round++) begin
      sent = 0;
      for (int unsigned index = 0; sent < 96; index++) begin
        logic [31:0] client;
        client = 32'h4000_0000 + 32'(index);
        if (model_set(accounts[1], client) % OrderBankCount == 0) begin
          add_order(MsgCancel, accounts[1], client, 1'b0, 0);
          if (sent % 2 == 0) add_report(0, RptFill, accounts[1], client, 16'd1);
          sent++;
        end
      end
      wait_drained();
    end

    // Reset in the middle of messages and reports, then the table starts empty again
    for (int unsigned trial = 0; trial < 6; trial++) begin
      for (int unsigned index = 0; index < 40; index++) begin
        logic [31:0] client;
        client = collision_client($urandom_range(1, 8), $urandom_range(6));
        add_order(($urandom_range(2) == 0) ? MsgReplace : MsgNewOrder, accounts[0], client, 1'b0,
                  0);
        random_report(0, accounts[0], client);
      end
      repeat ($urandom_range(20, 60)) @(posedge clk);
      reset_dut();
      add_order(MsgCancel, accounts[0], collision_client(1, 0), 1'b0, 0);
      add_order(MsgNewOrder, accounts[0], collision_client(1, 0), 1'b0, 0);
      wait_drained();
    end
    repeat (DrainCycles) @(posedge clk);

    $display("messages %0d, orders inserted %0d, orders in the model %0d", messages.size(),
             seen_inserted, base_orders.size());
    $display("duplicate %0d, unknown id %0d, full set %0d, cancel open %0d, replace open %0d",
             seen_duplicate, seen_unknown, seen_capacity, seen_cancel_open, seen_replace_open);
    $display("back-to-back duplicate %0d, in flight %0d, later entry beats %0d",
             seen_back_to_back_duplicate, seen_in_flight, seen_later_entry);
    $display("hand-overs %0d, report fills %0d, removals %0d, missing %0d, races %0d, sells %0d",
             seen_handover, seen_report_fill, seen_report_removed, seen_report_missing, seen_race,
             seen_report_sell);
    $display("hold cycles %0d, deepest queue %0d, resets %0d", seen_hold, max_level, seen_resets);

    if (seen_duplicate == 0 || seen_unknown == 0 || seen_capacity == 0 || seen_cancel_open == 0
        || seen_replace_open == 0 || seen_handover == 0) begin
      fail("a table case was never produced");
    end
    if (seen_back_to_back_duplicate == 0 || seen_in_flight == 0) begin
      fail("a back-to-back case was never produced");
    end
    if (seen_report_fill == 0 || seen_report_removed == 0 || seen_report_missing == 0
        || seen_race == 0 || seen_report_sell == 0) begin
      fail("a report case was never produced");
    end
    if (LaneCount == 1 && seen_later_entry == 0) fail("no entry beat after its header");
    if (seen_hold == 0) fail("bank queue never raised the hold");

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

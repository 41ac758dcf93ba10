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

  localparam int unsigned Ways = 4;
  localparam int unsigned SetCount = OrderCount / Ways;
  localparam int unsigned SetBits = $clog2(SetCount);
  localparam int unsigned InitLimit = SetCount / OrderBankCount + 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned Stages = StageSelect;
  localparam int unsigned CollisionStep = 1 << (2 * SetBits);
  localparam int unsigned DrainCycles = 64;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test. The testbench plays the framer at cycle 1, the instrument table at cycle
  // 2 and the select stage, whose verdict it builds from the model.
  beat_t                      beat_s1;
  instr_rec_t [LaneCount-1:0] instr_s2;
  verdict_t                   verdict_s6;
  reason_e                    reason_s5;
  logic       [LaneCount-1:0] capacity_s5;
  logic                       hold;
  logic                       init_done;

  ptr_ord u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ing_ord_beat_s1_i     (beat_s1),
      .ref_ord_instr_s2_i    (instr_s2),
      .acct_ord_verdict_s6_i (verdict_s6),
      .ord_acct_reason_s5_o  (reason_s5),
      .ord_acct_capacity_s5_o(capacity_s5),
      .ord_slot_replace_s3_o (),
      .ord_ing_hold_o        (hold),
      .ord_init_done_o       (init_done)
  );

  // Messages
  typedef struct {
    logic [7:0]  kind;
    logic [15:0] account;
    logic [31:0] client;
    reason_e     framer_reason;
    bit          entry_reject;
    bit          entry_error;
    int unsigned gap;
    // Filled by the model at the header's select stage
    reason_e     expect_reason;
    bit          expect_capacity;
    bit          accepted;
  } message_t;

  typedef struct {
    beat_t beat;
    int    id;
  } item_t;

  message_t    messages                           [$];
  item_t       stream                             [$];

  // Run control
  int unsigned random_messages = 6000;
  int unsigned error_count = 0;
  int unsigned cycle = 0;
  bit          ready_q = 1'b0;
  bit          running = 1'b0;

  int unsigned seen_duplicate = 0;
  int unsigned seen_unknown = 0;
  int unsigned seen_capacity = 0;
  int unsigned seen_cancel_open = 0;
  int unsigned seen_replace_open = 0;
  int unsigned seen_inserted = 0;
  int unsigned seen_back_to_back_duplicate = 0;
  int unsigned seen_back_to_back_after_reject = 0;
  int unsigned seen_hold = 0;
  int unsigned seen_later_entry = 0;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Reference model: the open keys and the occupancy of each set under the documented hash,
  // the low SetBits bits of client id XOR (client id >> SetBits) XOR account
  bit          open_keys  [longint];
  int unsigned set_members[int unsigned];

  function automatic int unsigned model_set(logic [15:0] account, logic [31:0] client);
    longint unsigned mixed;
    mixed = longint'(client) ^ (longint'(client) >> SetBits) ^ longint'(account);
    return int'(mixed % 64'(SetCount));
  endfunction

  function automatic longint model_key(logic [15:0] account, logic [31:0] client);
    return (longint'(account) << 32) | longint'(client);
  endfunction

  function automatic int unsigned occupancy(int unsigned set);
    if (!set_members.exists(set)) return 0;
    return set_members[set];
  endfunction

  function automatic bit is_lookup(logic [7:0] kind);
    return kind == MsgNewOrder || kind == MsgCancel || kind == MsgReplace;
  endfunction

  // Beat building
  function automatic logic [LaneWidth-1:0] random_order_entry();
    order_entry_t entry;
    entry = '0;
    entry.instrument = $urandom_range(InstrumentCount - 1);
    entry.price = $urandom_range(100000) - 50000;
    entry.qty = 16'($urandom_range(1, 500));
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
        expect_reason: RsnNone,
        expect_capacity: 1'b0,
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
              ? random_quote_entry() : random_order_entry();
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

  // Select stage of the beat at cycle 5: check the table's answer, then build the verdict and
  // apply the outcome to the model
  function automatic verdict_t judge(beat_t beat, int id);
    verdict_t                    verdict;
    message_t                    message;
    longint                      key;
    int unsigned                 set;
    bit                          open;
    logic        [LaneCount-1:0] expect_capacity;
    logic        [LaneCount-1:0] rejected;

    verdict = '0;
    verdict.valid = 1'b1;
    message = messages[id];
    key = model_key(message.account, message.client);
    set = model_set(message.account, message.client);

    if (beat.first) begin
      open = open_keys.exists(key);
      message.expect_reason = RsnNone;
      if (message.kind == MsgNewOrder && open) begin
        message.expect_reason = RsnDuplicate;
      end else if ((message.kind == MsgCancel || message.kind == MsgReplace) && !open) begin
        message.expect_reason = RsnUnknownId;
      end
      message.expect_capacity = message.kind == MsgNewOrder && !open && occupancy(set) >= Ways;
    end

    if (reason_s5 !== message.expect_reason) begin
      fail($sformatf(
           "message %0d type %0d account %0d client %08h: reason %02h, expected %02h",
           id,
           message.kind,
           message.account,
           message.client,
           reason_s5,
           message.expect_reason
           ));
    end

    expect_capacity = message.expect_capacity ? beat.entry_valid : '0;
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

    verdict.msg_reason = (message.framer_reason != RsnNone) ? message.framer_reason
        : message.expect_reason;
    rejected = (message.entry_reject || message.expect_capacity) ? beat.entry_valid : '0;
    if (verdict.msg_reason == RsnNone) begin
      verdict.entry_reject = rejected;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (rejected[lane]) begin
          verdict.entry_reason[lane] = message.expect_capacity ? RsnCapacity : RsnNotional;
        end
      end
    end

    // Coverage
    if (beat.first && is_lookup(message.kind)) begin
      if (message.expect_reason == RsnDuplicate) seen_duplicate++;
      if (message.expect_reason == RsnUnknownId) seen_unknown++;
      if (message.kind == MsgCancel && message.expect_reason == RsnNone) seen_cancel_open++;
      if (message.kind == MsgReplace && message.expect_reason == RsnNone) seen_replace_open++;
      if (message.kind == MsgNewOrder && id > 0 && message.gap == 0
          && messages[id-1].kind == MsgNewOrder
          && model_key(
              messages[id-1].account, messages[id-1].client
          ) == key) begin
        if (messages[id-1].accepted && message.expect_reason == RsnDuplicate) begin
          seen_back_to_back_duplicate++;
        end
        if (!messages[id-1].accepted && message.expect_reason == RsnNone) begin
          seen_back_to_back_after_reject++;
        end
      end
    end
    if (message.expect_capacity && beat.entry_valid != '0) seen_capacity++;
    if (!beat.first && beat.entry_valid != '0) seen_later_entry++;

    // An order that passes on its entry beat is open from now on
    if (beat.entry_valid != '0 && verdict.msg_reason == RsnNone && verdict.entry_reject == '0
        && (message.kind == MsgNewOrder || message.kind == MsgReplace)) begin
      message.accepted = 1'b1;
      if (message.kind == MsgNewOrder) begin
        open_keys[key]   = 1'b1;
        set_members[set] = occupancy(set) + 1;
        seen_inserted++;
      end
    end

    messages[id] = message;
    return verdict;
  endfunction

  // Pipeline of the testbench, cycle 1 to 5
  int    pipe_id  [Stages+1];
  beat_t pipe_beat[Stages+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1    <= '0;
      verdict_s6 <= '0;
      ready_q = 1'b0;
      for (int stage = 1; stage <= Stages; stage++) begin
        pipe_beat[stage] = '0;
        pipe_id[stage]   = -1;
      end
    end else begin
      item_t item;
      cycle++;
      if (hold) seen_hold++;

      // Select stage
      if (pipe_beat[Stages].valid) begin
        verdict_s6 <= judge(pipe_beat[Stages], pipe_id[Stages]);
      end else begin
        verdict_s6 <= '0;
        if (reason_s5 !== RsnNone || capacity_s5 !== '0) begin
          fail("order reasons without a beat at the select stage");
        end
      end

      for (int stage = Stages; stage > 1; stage--) begin
        pipe_beat[stage] = pipe_beat[stage-1];
        pipe_id[stage]   = pipe_id[stage-1];
      end

      // Ingress, the ready follows the hold one edge late as in the framer
      item.beat = '0;
      item.id   = -1;
      if (running && ready_q && stream.size() != 0) begin
        item = stream.pop_front();
      end
      beat_s1 <= item.beat;
      pipe_beat[1] = item.beat;
      pipe_id[1]   = item.id;
      ready_q      = init_done && !hold;
    end
  end

  // Instrument records at cycle 2, only the multiplier is stored
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      instr_s2[lane] = '0;
      instr_s2[lane].valid = 1'b1;
      instr_s2[lane].multiplier = 16'(cycle * 7 + lane);
    end
  end

  // Traffic
  logic [15:0] accounts[3];

  function automatic logic [31:0] collision_client(int unsigned group, int unsigned member);
    return 32'(group * 977 + 5) + 32'(member * CollisionStep);
  endfunction

  task automatic wait_drained();
    while (stream.size() != 0) @(posedge clk);
    repeat (Stages + 4) @(posedge clk);
  endtask

  initial begin
    int unsigned init_cycles;
    int unsigned sent;
    int unsigned length;
    logic [31:0] base;

    void'($value$plusargs("messages=%d", random_messages));
    accounts[0] = 16'd1;
    accounts[1] = 16'(AccountCount - 1);
    accounts[2] = 16'(AccountCount / 2 + 3);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      init_cycles++;
      if (init_cycles > InitLimit) begin
        $fatal(1, "init not done after %0d cycles", init_cycles);
      end
    end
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

    // Same key back to back, the first one accepted or not
    for (int unsigned train = 0; train < 300; train++) begin
      logic [15:0] account;
      account = accounts[$urandom_range(2)];
      base = $urandom();
      length = $urandom_range(2, 6);
      for (int unsigned copy = 0; copy < length; copy++) begin
        add_message(MsgNewOrder, account, base, ($urandom_range(9) == 0) ? RsnSequence : RsnNone,
                    $urandom_range(1) == 0, 1'b0, 0, 0);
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
      if ($urandom_range(1) == 0) begin
        add_order(MsgNewOrder, account, base + 32'((Ways - 1) * CollisionStep), 1'b0, 0);
      end else begin
        add_order(MsgNewOrder, account, base + 32'(Ways * CollisionStep), 1'b0, 0);
      end
    end
    wait_drained();

    // Random mix on keys that crowd a few sets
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
    end
    wait_drained();

    // Every order into bank 0, back to back, so its queue fills while the bank is read
    sent = 0;
    for (int unsigned index = 0; sent < SetCount / (2 * OrderBankCount); index++) begin
      logic [31:0] client;
      client = 32'h4000_0000 + 32'(index);
      if (model_set(
              accounts[1], client
          ) % OrderBankCount == 0 && occupancy(
              model_set(accounts[1], client)
          ) < Ways) begin
        add_order(MsgNewOrder, accounts[1], client, 1'b0, 0);
        sent++;
      end
    end
    wait_drained();
    repeat (DrainCycles) @(posedge clk);

    $display("messages %0d, orders inserted %0d, orders in the model %0d", messages.size(),
             seen_inserted, open_keys.size());
    $display("duplicate %0d, unknown id %0d, full set %0d, cancel open %0d, replace open %0d",
             seen_duplicate, seen_unknown, seen_capacity, seen_cancel_open, seen_replace_open);
    $display("back to back: duplicate after accept %0d, passed after reject %0d",
             seen_back_to_back_duplicate, seen_back_to_back_after_reject);
    $display("hold cycles %0d, later entry beats %0d", seen_hold, seen_later_entry);

    if (seen_duplicate == 0 || seen_unknown == 0 || seen_capacity == 0 || seen_cancel_open == 0
        || seen_replace_open == 0) begin
      fail("a table case was never produced");
    end
    if (seen_back_to_back_duplicate == 0 || seen_back_to_back_after_reject == 0) begin
      fail("a back-to-back case was never produced");
    end
    if (LaneCount == 1 && seen_later_entry == 0) fail("no entry beat after its header");
    if (LaneCount > 1 && seen_hold == 0) fail("bank queue never raised the hold");

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

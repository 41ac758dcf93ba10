// Design-review cases, audit error responses and kill edges

localparam int HotPoolEntries = (LaneCount > 1) ? 80 : 32;
localparam int HotPoolMark = 9 * LaneCount + 8;
localparam int AuditRingBytes = 4096;
localparam longint unsigned AuditRingBase = 64'h0000_0001_0000_0000;

// Edges at which the ingress took a beat, kept while a test asks for them
bit review_ingress_on;
longint review_ingress_edges[$];

// Audit responses: write addresses in order, responses taken, and the one to answer with an error
bit review_audit_on;
longint unsigned review_audit_addresses[$];
int review_audit_responses;
int review_audit_fail_at;
bit [1:0] review_audit_fail_resp;

// Cycles in which the model's write-pool check was paused, inside a window
bit review_pause_on;
longint review_pause_from;
longint review_pause_to;
int review_pause_cycles;

task automatic review_monitor(ptr_env env);
  forever begin
    bit ingress_taken;
    bit address_taken;
    bit response_taken;
    longint unsigned address;
    @(posedge env.ctrl.clk);
    ingress_taken = env.engine.vif.tvalid === 1'b1 && env.engine.vif.tready === 1'b1;
    address_taken = env.dma.vif.awvalid === 1'b1 && env.dma.vif.awready === 1'b1;
    response_taken = env.dma.vif.bvalid === 1'b1 && env.dma.vif.bready === 1'b1;
    address = env.dma.vif.awaddr;

    // The edge count moves at the edge itself, so it is read just after
    #1;
    if (review_ingress_on && ingress_taken) review_ingress_edges.push_back(env.edge_now());
    if (review_audit_on && address_taken) review_audit_addresses.push_back(address);
    if (review_audit_on && response_taken) review_audit_responses++;
    #(DriveDelay);

    // The memory model drives OKAY at DriveDelay, so this comes after it
    if (review_audit_on && env.dma.vif.bvalid === 1'b1 &&
        review_audit_responses + 1 == review_audit_fail_at)
      env.dma.vif.bresp = review_audit_fail_resp;
    if (review_pause_on && env.model.stepped_edge >= review_pause_from &&
        env.model.stepped_edge <= review_pause_to &&
        env.model.stepped_edge <= env.model.pool_inexact_until)
      review_pause_cycles++;
  end
endtask

bit review_started;

task automatic start_review(ptr_env env);
  if (review_started) return;
  review_started = 1'b1;
  fork
    review_monitor(env);
  join_none
endtask

function automatic void beats_taken(ptr_msg msg, ref longint edges[$]);
  edges.delete();
  foreach (review_ingress_edges[i]) begin
    if (review_ingress_edges[i] >= msg.first_edge && review_ingress_edges[i] <= msg.last_edge)
      edges.push_back(review_ingress_edges[i]);
  end
endfunction

// Row 16: one-beat messages

// A fill of a live quote of the account from the exchange's book, 0 when it has none
function automatic bit push_fill(ptr_env env, int unsigned account);
  longint keys[$];
  foreach (env.exchange.book[key]) begin
    live_quote_t quote = env.exchange.book[key];
    if (quote.account == account && quote.bid_qty + quote.ask_qty > 0) keys.push_back(key);
  end
  if (keys.size() == 0) return 1'b0;
  begin
    longint key = keys[$urandom_range(keys.size()-1)];
    live_quote_t quote = env.exchange.book[key];
    int unsigned side = (quote.bid_qty == 0) ? 1 : (quote.ask_qty == 0) ? 0 : $urandom_range(1);
    int unsigned live = side ? quote.ask_qty : quote.bid_qty;
    int unsigned qty = $urandom_range((live < 8) ? live : 8, 1);
    report_t report = env.exchange.build(
        2,
        quote.session,
        account,
        quote.instrument,
        side,
        0,
        qty,
        side ? quote.ask_price : quote.bid_price,
        quote.version
    );
    report.delay = 0;
    env.exchange.push(report);
    if (side) quote.ask_qty -= qty;
    else quote.bid_qty -= qty;
    env.exchange.book[key] = quote;
  end
  return 1'b1;
endfunction

// Two accounts take turns message by message at full load, near their gross limits, while the
// exchange fills their quotes at the full report rate, account by account in turn. In the large
// build every message is one beat. The small build has no one-beat quote, so its messages are
// one-entry quotes of two beats.
task automatic test_alternating_accounts_credits(ptr_env env);
  int unsigned accounts[2] = '{8, 9};
  int entries_max = (LaneCount > 1) ? LaneCount - 1 : 1;
  int observed = 0;
  int fills = 0;
  int gross_rejects = 0;
  int accepted = 0;
  probe_setup(env);
  foreach (accounts[a])
    env.cfg_acct(accounts[a], 2000, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  env.exchange.delay_max = 0;
  for (int round = 0; round < 3; round++) begin
    bit traffic_done = 1'b0;
    int turn = 0;
    int sent_before = env.exchange.sent;
    env.engine.set_full_load();
    for (int m = 0; m < 200; m++) begin
      ptr_msg msg = env.engine.mass_quote(0, accounts[m%2]);
      repeat ($urandom_range(
          entries_max, 1
      )) begin
        msg.add_quote(30 + $urandom_range(3), 9, 11, $urandom_range(60), $urandom_range(60));
      end
      env.engine.send(msg);
    end
    fork
      begin
        env.engine.wait_idle();
        traffic_done = 1'b1;
      end
      while (!traffic_done) begin
        @(posedge env.ctrl.clk);
        while (observed < env.egress.kept.size()) env.exchange.observe(env.egress.kept[observed++]);
        if (env.exchange.queue.size() < 2) begin
          if (push_fill(env, accounts[turn])) fills++;
          turn = 1 - turn;
        end
      end
    join
    settle(env);
    $display("round %0d: %0d fills taken", round, env.exchange.sent - sent_before);
  end

  foreach (env.notices.kept[n]) begin
    word_t word0 = env.notices.kept[n].header();
    for (int j = 0; j < 32'(word0[31:16]); j++) begin
      if (env.notices.kept[n].entry_reason(j) == ReasonGross) gross_rejects++;
    end
  end
  foreach (env.egress.kept[n]) begin
    word_t word0 = env.egress.kept[n].header();
    accepted += 32'(word0[31:16]);
  end
  accepted -= gross_rejects;
  $display("%0d fills, %0d entries accepted, %0d rejected with GROSS", fills, accepted,
           gross_rejects);
  env.check(fills > 150, $sformatf("only %0d fills sent", fills));
  env.check(gross_rejects > 20 && accepted > 100, "the run stayed away from the gross limits");
  env.check(env.stall_cycles == 0, $sformatf("%0d ingress stall cycles", env.stall_cycles));
  env.check(env.l_wrong == 0, "L wrong");
  foreach (accounts[a]) probe_headroom(env, accounts[a]);
endtask

// W-2: a freed way and beats r + 12 to r + 15

// One quote of quantity 1 on each side, for a key of the set
function automatic ptr_msg key_quote(ptr_env env, int unsigned account, int unsigned instrument,
                                     int price);
  ptr_msg msg = env.engine.mass_quote(account % SessionCount, account);
  msg.add_quote(instrument, price, price + 10, 1, 1);
  return msg;
endfunction

function automatic void expect_capacity(ptr_msg msg);
  ptr_expect item = expect_msg(msg, OutNeutralized, ReasonNone);
  item.entry_reasons.push_back(ReasonCapacity);
endfunction

// Live versions of the keys of the set
int unsigned requote_versions[6];

// Slot S holds the fourth key of a full set. A cancel of its last live side, last beat at r,
// frees it unless the beat at r + 6 requotes S. A new key's entry at r + offset then takes the
// freed way, or finds the set full, and a second new key right behind it finds the set full.
task automatic release_requote_case(ptr_env env, int unsigned accounts[6],
                                    int unsigned instruments[6], int offset, bit requote);
  int shift = (LaneCount > 1) ? 0 : 1;
  longint taken;
  longint r;
  ptr_msg again = key_quote(env, accounts[3], instruments[3], 995);
  ptr_msg first_key = key_quote(env, accounts[4], instruments[4], 990);
  ptr_msg second_key = key_quote(env, accounts[5], instruments[5], 990);
  $display("cancel at r, %s new key at r + %0d", requote ? "requote at r + 6," : "no requote,",
           offset);
  report_now(env, quote_report(env, 3, accounts[3], instruments[3], 0, 0, 990, requote_versions[3]),
             taken);
  settle(env);

  env.engine.wait_idle();
  @(posedge env.ctrl.clk);
  env.exchange.push(quote_report(
                    env, 3, accounts[3], instruments[3], 1, 0, 1000, requote_versions[3]));
  again.gap_inside = 0;
  first_key.gap_inside = 0;
  second_key.gap_inside = 0;
  second_key.gap_before = 0;
  if (requote) begin
    again.gap_before = int'(ReportBeats) + 5 - shift;
    first_key.gap_before = offset - 7 - shift;
    env.engine.send(again, 1);
    void'(expect_msg(again, OutPass));
  end else begin
    first_key.gap_before = int'(ReportBeats) + offset - shift - 1;
  end
  env.engine.send(first_key, 1);
  env.engine.send(second_key, 1);
  if (requote) expect_capacity(first_key);
  else void'(expect_msg(first_key, OutPass));
  expect_capacity(second_key);
  env.engine.wait_accepted(second_key, second_key.beat_count());
  r = env.exchange.taken_edges[$];
  env.check(first_key.last_edge == r + offset, $sformatf(
            "new key's entry at r + %0d, wanted r + %0d", first_key.last_edge - r, offset));
  if (requote)
    env.check(again.last_edge == r + 6, $sformatf(
              "requote's entry at r + %0d, wanted r + 6", again.last_edge - r));
  settle(env);
  finish_checks(env);

  if (requote) begin
    requote_versions[3] = version_of(again, 0);
    check_slot(env, accounts[3], instruments[3], slot_want(1, 1, 1, 0, requote_versions[3], 0, 2000
               ), "requoted slot");
    check_slot(env, accounts[4], instruments[4], slot_want(0, 0, 0, 0, 0, 0, 0), "first new key");
  end else begin
    check_slot(env, accounts[3], instruments[3], slot_want(0, 0, 0, 0, 0, 0, 0), "freed slot");
    check_slot(env, accounts[4], instruments[4], slot_want(
               1, 1, 1, 0, version_of(first_key, 0), 0, 1990), "first new key");

    // The new key leaves by its cancels and S comes back for the next case
    report_now(env, quote_report(
               env, 3, accounts[4], instruments[4], 0, 0, 990, version_of(first_key, 0)), taken);
    report_now(env, quote_report(
               env, 3, accounts[4], instruments[4], 1, 0, 1000, version_of(first_key, 0)), taken);
    settle(env);
    again = key_quote(env, accounts[3], instruments[3], 990);
    env.engine.send(again);
    void'(expect_msg(again, OutPass));
    requote_versions[3] = version_of(again, 0);
    settle(env);
    finish_checks(env);
  end
  check_slot(env, accounts[5], instruments[5], slot_want(0, 0, 0, 0, 0, 0, 0), "second new key");
endtask

task automatic test_slot_release_requote(ptr_env env);
  int unsigned accounts[6] = '{5, 6, 17, 40, 63, 21};
  int unsigned set_index = $urandom_range((1 << SlotSetBits) - 1);
  int unsigned instruments[6];
  env.bring_up();
  foreach (accounts[k]) begin
    instruments[k] = instrument_in_set(accounts[k], set_index);
    env.host.cfg_instr(instruments[k], 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
    env.cfg_acct(accounts[k], 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  end
  env.cycles(16);
  env.engine.set_gaps(0, 4);
  for (int k = 0; k < 4; k++) begin
    ptr_msg msg = key_quote(env, accounts[k], instruments[k], 990);
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
    requote_versions[k] = version_of(msg, 0);
  end
  settle(env);
  finish_checks(env);
  for (int offset = 12; offset <= 15; offset++) begin
    release_requote_case(env, accounts, instruments, offset, 1'b1);
    release_requote_case(env, accounts, instruments, offset, 1'b0);
  end
endtask

// W-3: a restore into one bank with reports and peeks reading it

// A reject-mode 256-entry message dropped on its last entry restores into one bank, while the
// exchange sends fills and acks of that bank's quotes at the full report rate and the host peeks
// keys of the bank. The model counts the write pool through all of it, and the test fails when
// its check of ingress ready pauses in any cycle of the window.
task automatic test_restore_bank_reports(ptr_env env);
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  int unsigned account = 2;
  int count = 256;
  int fence = 16 + (count + LaneCount - 1) / LaneCount;
  int unsigned versions[64];
  bit traffic_done;
  int peeks = 0;
  ptr_msg doomed;
  ptr_expect item;
  env.bring_up();
  start_review(env);
  cfg_bank_instruments(env, bank, 64);
  env.cfg_acct(4, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  for (int k = 0; k < 64; k += 8) begin
    ptr_msg msg = env.engine.mass_quote(0, account);
    for (int i = k; i < k + 8; i++) begin
      msg.add_quote(bank_instrument(bank, i), 990, 1010, 5, 5);
      versions[i] = version_of(msg, i - k);
    end
    env.engine.send(msg);
    void'(expect_msg(msg, OutPass));
  end
  settle(env);
  env.cycles(64);

  env.engine.set_full_load();
  env.exchange.delay_max = 0;
  doomed = env.engine.mass_quote(0, account);
  for (int j = 0; j < count - 1; j++) begin
    doomed.add_quote(bank_instrument(bank, j % 64), 950 + $urandom_range(50), 1010, 10, 10);
  end
  doomed.add_quote(bank_instrument(bank, 3), 850, 1010, 10, 10);
  env.engine.send(doomed);
  item = expect_msg(doomed, OutDropped, ReasonEntry);
  expect_entry_drop(item, count, count - 1, ReasonCollar);
  for (int m = 0; m < 60; m++) begin
    ptr_msg msg = env.engine.mass_quote(m % SessionCount, (m % 3 == 2) ? 4 : m % 2);
    repeat (1 + $urandom_range(
        6
    )) begin
      int unsigned instrument;
      do instrument = $urandom_range(15); while (instrument % SlotBankCount == bank);
      msg.add_quote(instrument, 990, 1010, $urandom_range(9, 1), $urandom_range(9, 1));
    end
    env.engine.send(msg);
  end

  env.engine.wait_accepted(doomed, 1);
  review_pause_cycles = 0;
  review_pause_from = doomed.first_edge;
  review_pause_to = longint'(1) << 60;
  review_pause_on = 1'b1;
  fork
    begin
      env.engine.wait_accepted(doomed, doomed.beat_count());
      review_pause_to = doomed.last_edge + 5 + fence + 40;
      while (env.edge_now() < review_pause_to) @(posedge env.ctrl.clk);
      traffic_done = 1'b1;
    end
    while (!traffic_done) begin
      @(posedge env.ctrl.clk);
      if (env.exchange.queue.size() < 2) begin
        int unsigned i = $urandom_range(63);
        int unsigned side = $urandom_range(1);
        report_t report = env.exchange.build(
            ($urandom_range(
                3
            ) == 0) ? 1 : 2,
            0,
            account,
            bank_instrument(
                bank, i
            ),
            side,
            0,
            1,
            side ? 1010 : 990,
            versions[i]
        );
        report.delay = 0;
        env.exchange.push(report);
      end
    end
    while (!traffic_done) begin
      peek_t result;
      env.host.peek(account, bank_instrument(bank, $urandom_range(63)), result, 1'b0);
      peeks++;
      env.cycles($urandom_range(20));
    end
  join
  review_pause_on = 1'b0;
  settle(env);
  finish_checks(env);
  $display("doomed message at edges %0d to %0d, %0d reports and %0d peeks beside it",
           doomed.first_edge, doomed.last_edge, env.exchange.sent, peeks);
  env.check(review_pause_cycles == 0, $sformatf(
            "ingress ready not checked against the write-pool count in %0d cycles of edges %0d to %0d",
            review_pause_cycles,
            review_pause_from,
            review_pause_to
            ));
  env.check(env.exchange.sent > 100 && peeks > 4, "too few reports or peeks beside the restore");
endtask

// W-4: one slot bank that the lanes read in every cycle

// Ingress ready during one message whose entries all lie in one slot bank, worked out from the
// write-pool rule of the specification's section "Ingress ready" and the beats the gate took.
// Nothing else reads or writes the pool, the pool is empty before the message, and pointer is
// the bank's drain pointer when it starts. Returns the edges at which ready differs.
function automatic int hand_pool_mismatches(ptr_env env, ptr_msg msg, ref int pointer,
                                            ref longint stalls[$]);
  longint beats[$];
  longint beat_at[longint];
  int entry_slot[HotPoolEntries];
  bit pending[HotPoolEntries][LaneCount+1];
  int count_after[longint];
  int mismatches = 0;
  beats_taken(msg, beats);
  foreach (beats[b]) beat_at[beats[b]] = b;
  stalls.delete();
  foreach (pending[i, c]) pending[i][c] = 1'b0;

  for (longint x = msg.first_edge; x <= msg.last_edge; x++) begin
    bit lane_reads[LaneCount];
    bit written[HotPoolEntries];
    int drained = -1;
    int live = 0;
    int reads = 0;

    // Lanes that read the bank in the cycle that ends at x
    foreach (lane_reads[l]) begin
      int p = (beat_at.exists(x - 1) ? beat_at[x-1] : -1) * LaneCount + l;
      lane_reads[l] = beat_at.exists(x - 1) && p >= 1 && p <= msg.entries.size();
    end

    // The bank drains the first live entry from its pointer that a free copy holds
    for (int n = 0; n < HotPoolEntries && drained < 0; n++) begin
      int i = (pointer + n) % HotPoolEntries;
      if (pending[i][LaneCount]) drained = i;
      foreach (lane_reads[l]) if (pending[i][l] && !lane_reads[l]) drained = i;
    end

    // Writes of the beat taken at x - 6, in lane order
    foreach (written[i]) written[i] = 1'b0;
    if (beat_at.exists(x - 6)) begin
      for (int l = 0; l < LaneCount; l++) begin
        int p = beat_at[x-6] * LaneCount + l;
        int slot;
        int target = -1;
        if (p < 1 || p > msg.entries.size()) continue;
        slot = int'(msg.entries[p-1][31:0]);
        for (int i = 0; i < HotPoolEntries; i++) begin
          bit is_live = written[i];
          for (int c = 0; c <= LaneCount; c++) is_live |= pending[i][c];
          if (is_live && entry_slot[i] == slot && target < 0) target = i;
        end
        for (int i = 0; i < HotPoolEntries && target < 0; i++) begin
          bit is_live = written[i];
          for (int c = 0; c <= LaneCount; c++) is_live |= pending[i][c];
          if (!is_live) target = i;
        end
        entry_slot[target] = slot;
        written[target] = 1'b1;
      end
    end
    if (drained >= 0 && !written[drained]) begin
      pending[drained][LaneCount] = 1'b0;
      foreach (lane_reads[l]) if (!lane_reads[l]) pending[drained][l] = 1'b0;
    end
    if (drained >= 0) pointer = (drained + 1) % HotPoolEntries;
    foreach (written[i]) if (written[i]) for (int c = 0; c <= LaneCount; c++) pending[i][c] = 1'b1;

    foreach (pending[i]) begin
      bit is_live = 1'b0;
      for (int c = 0; c <= LaneCount; c++) is_live |= pending[i][c];
      if (is_live) live++;
    end
    for (longint t = x - 5; t <= x - 1; t++) begin
      if (!beat_at.exists(t)) continue;
      for (int l = 0; l < LaneCount; l++) begin
        int p = beat_at[t] * LaneCount + l;
        if (p >= 1 && p <= msg.entries.size()) reads++;
      end
    end
    count_after[x] = live + reads;
  end

  // Ready sampled at edge s belongs to the cycle from s - 1, held when the count after s - 2 is
  // above the mark
  for (longint s = msg.first_edge + 1; s <= msg.last_edge; s++) begin
    bit want = !(count_after.exists(s - 2) && count_after[s-2] > HotPoolMark);
    bit seen = beat_at.exists(s);
    if (!want) stalls.push_back(s);
    if (want != seen) begin
      if (mismatches < 6)
        $display(
            "edge %0d: ingress %s, the pool count after edge %0d is %0d",
            s,
            seen ? "took a beat" : "held",
            s - 2,
            count_after.exists(
                s - 2
            ) ? count_after[s-2] : 0
        );
      mismatches++;
    end
  end
  return mismatches;
endfunction

// 4 x LaneCount + 9 distinct slots first (13 small, 25 large), whose hold starts at beat edge 21
// small and 14 large and then recurs, every edge compared with the rule, then 4 x LaneCount + 8
// (12 and 24), which never hold
task automatic test_slot_bank_hot(ptr_env env);
  int unsigned account = 0;
  int unsigned bank = $urandom_range(SlotBankCount - 1);
  longint first_stall = (LaneCount > 1) ? 14 : 21;
  int pointer = 0;
  env.bring_up();
  start_review(env);
  cfg_bank_instruments(env, bank, 4 * LaneCount + 9);
  env.cycles(16);
  review_ingress_on = 1'b1;
  for (int extra = 9; extra >= 8; extra--) begin
    int slots = 4 * LaneCount + extra;
    longint stalls[$];
    longint seen[$];
    int mismatches;
    ptr_msg msg = env.engine.mass_quote(0, account);
    for (int j = 0; j < 256; j++) begin
      int unsigned instrument = bank_instrument(bank, j % slots);
      env.check(slot_bank(account, instrument) == bank, "entry outside the bank");
      msg.add_quote(instrument, 990, 1010, 1, 1);
    end
    msg.gap_before = 0;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
    env.engine.wait_accepted(msg, msg.beat_count());
    mismatches = hand_pool_mismatches(env, msg, pointer, stalls);
    stalls_between(env, msg.first_edge, msg.last_edge, seen);
    $display("%0d slots in bank %0d: %0d stall cycles, %0d by the rule, first at beat edge %0d",
             slots, bank, seen.size(), stalls.size(),
             (seen.size() > 0) ? seen[0] - msg.first_edge : -1);
    env.check(
        mismatches == 0, $sformatf(
        "%0d slots: ingress ready differs from the write-pool rule at %0d edges", slots, mismatches
        ));
    if (extra == 8) env.check(seen.size() == 0, $sformatf("%0d slots stalled", slots));
    else
      env.check(seen.size() > 0 && seen[0] == msg.first_edge + first_stall, $sformatf(
                "%0d slots: first stall at beat edge %0d, expected %0d",
                slots,
                (seen.size() > 0) ? seen[0] - msg.first_edge : -1,
                first_stall
                ));
    settle(env);
  end
  review_ingress_on = 1'b0;
  finish_checks(env);
endtask

// Audit error responses

task automatic read_audit(ptr_env env, output bit [31:0] control, output bit [31:0] head,
                          output bit [31:0] drops);
  env.host.read(RegAuditControl, control);
  env.host.read(RegAuditHead, head);
  env.host.read(RegAuditDrops, drops);
endtask

// Short messages whose records go to the ring one after another
task automatic audit_messages(ptr_env env, int count, int gap);
  env.engine.set_gaps(0, gap);
  repeat (count) void'(send_expect(env, short_quote(env, 0, 0, 1), OutPass));
endtask

// An error response to one record's burst halts the writer. The head stays at that record,
// the records in flight and those made while halted are dropped, and a write of AUDIT_CONTROL
// clears the error so that the writer goes on from the head. Every record is 32 bytes and the
// ring never wraps, so each burst is one record.
task automatic test_audit_error_response(ptr_env env);
  bit [31:0] control;
  bit [31:0] head;
  bit [31:0] drops;
  bit [31:0] failed_offset;
  int made = 0;
  env.bring_up();
  start_review(env);
  env.audit_ring(AuditRingBase, AuditRingBytes);
  review_audit_on = 1'b1;
  review_audit_fail_resp = 2'b10;
  review_audit_fail_at = 6;

  // SLVERR on the sixth burst while records stream at full load
  audit_messages(env, 20, 0);
  made += 20;
  finish_checks(env);
  env.check(
      review_audit_responses >= review_audit_fail_at && review_audit_addresses.size() >=
            review_audit_fail_at,
      "the failing response was never sent");
  failed_offset = 32'(review_audit_addresses[review_audit_fail_at-1] - AuditRingBase);
  read_audit(env, control, head, drops);
  env.check(control[1:0] == 2'b11, $sformatf(
            "AUDIT_CONTROL 0x%0h after SLVERR, expected 0x3", control));
  env.check(head == failed_offset, $sformatf(
            "AUDIT_HEAD %0d after the error, the failed record starts at %0d", head, failed_offset
            ));
  env.check(
      drops == made - failed_offset / 32, $sformatf(
      "AUDIT_DROPS %0d, %0d records made and %0d behind the head", drops, made, failed_offset / 32
      ));

  // Records made while halted are dropped
  audit_messages(env, 6, 12);
  made += 6;
  finish_checks(env);
  read_audit(env, control, head, drops);
  env.check(control[1] && head == failed_offset && drops == made - failed_offset / 32, $sformatf(
            "while halted: AUDIT_CONTROL 0x%0h, AUDIT_HEAD %0d, AUDIT_DROPS %0d, expected error, %0d and %0d",
            control,
            head,
            drops,
            failed_offset,
            made - failed_offset / 32
            ));

  // Cleared, the writer starts again at the head
  env.host.write(RegAuditControl, 1);
  env.host.read(RegAuditControl, control);
  env.check(control[1:0] == 2'b01, $sformatf("AUDIT_CONTROL 0x%0h after the clear", control));
  audit_messages(env, 10, 6);
  made += 10;
  finish_checks(env);
  read_audit(env, control, head, drops);
  env.check(
      control[1:0] == 2'b01 && head == failed_offset + 320 &&
            drops == made - 10 - failed_offset / 32,
      $sformatf(
      "after the restart: AUDIT_CONTROL 0x%0h, AUDIT_HEAD %0d, AUDIT_DROPS %0d, expected 0x1, %0d and %0d",
      control,
      head,
      drops,
      failed_offset + 320,
      made - 10 - failed_offset / 32
      ));

  // DECERR with the master backpressured, and the clear written while traffic goes on
  review_audit_fail_resp = 2'b11;
  review_audit_fail_at   = review_audit_responses + 3;
  env.dma.ready_percent  = 40;
  fork
    audit_messages(env, 30, 0);
    begin
      do begin
        env.cycles(4);
        env.host.read(RegAuditControl, control);
      end while (!control[1] && !env.engine.idle());
      env.check(control[1], "no error after DECERR");
      env.cycles(20);
      env.host.write(RegAuditControl, 1);
    end
  join
  finish_checks(env);
  env.dma.ready_percent = 100;
  read_audit(env, control, head, drops);
  env.check(control[1:0] == 2'b01, $sformatf("AUDIT_CONTROL 0x%0h at the end", control));
  review_audit_on = 1'b0;
  audit_messages(env, 4, 6);
  finish_checks(env);
endtask

// Kill edges

// First beats of messages are placed relative to the kill write's W handshake, which comes a
// fixed number of edges after the write starts on an idle bus
task automatic write_delay(ptr_env env, output longint delay);
  longint start;
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  env.host.set_control(1'b0);
  delay = env.model.reg_write_edge[int'(RegControl)] - start;
  $display("a register write started after edge %0d is taken at edge %0d", start, start + delay);
  env.cycles(4);
endtask

// A message of three beats of the victim starts at k + first and takes its second beat at
// k + second. The kill is an account kill of another account, which aborts the open message all
// the same at k + 8. Afterwards the kill is lifted.
task automatic kill_edge_case(ptr_env env, longint delay, int first, int second, bit reject);
  int unsigned victim = reject ? 2 : 0;
  int unsigned bystander = reject ? 3 : 1;
  int entries = 3 * LaneCount - 1;
  int judged = ((second == 8) ? 1 : 2) * LaneCount - 1;
  int words = 1 + (judged + (judged + 7) / 8 + 15) / 16;
  longint start;
  longint k;
  longint beats[$];
  bit dropped_whole = reject || 8 - first <= LatencyL - 6;
  ptr_msg msg = short_quote(env, 0, victim, entries);
  ptr_rx_msg out;
  ptr_rx_msg notice;
  $display("kill at k, %s message with beats at k + %0d and k + %0d",
           reject ? "reject-mode" : "neutralize", first, second);
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  msg.gap_before = int'(delay) + first - 1;
  msg.gap_inside = second - first - 1;
  env.engine.send(msg, 1);
  fork
    env.host.kill(ScopeAccount, 0, bystander);
  join_none
  void'(expect_msg(msg, dropped_whole ? OutDropped : OutAborted, ReasonKill));
  finish_checks(env);
  k = env.model.kill_change_edge;
  beats_taken(msg, beats);
  env.check(
      k == start + delay && beats.size() == 3 && beats[0] == k + first &&
            beats[1] == k + second && beats[2] > k + 8,
      $sformatf(
      "kill at edge %0d and beats at k + %0d, k + %0d and k + %0d, wanted k + %0d and k + %0d",
      k,
      (beats.size() > 0) ? beats[0] - k : -1,
      (beats.size() > 1) ? beats[1] - k : -1,
      (beats.size() > 2) ? beats[2] - k : -1,
      first,
      second
      ));

  // The beat at k + 8 carries the abort, or else the framer's own beat with tkeep all zero
  out = (env.egress.aborted.size() > 0) ? env.egress.aborted[$] : null;
  if (!dropped_whole && out != null && same_message(out.header(), msg.header())) begin
    int revealing = (second == 8) ? 1 : 2;
    env.check(out.beats.size() == revealing + 1, $sformatf(
              "aborted message left with %0d beats, expected %0d", out.beats.size(), revealing + 1
              ));
    env.check(out.last_edge == k + 8 + LatencyL, $sformatf(
              "abort beat left at k + %0d, expected k + %0d", out.last_edge - k, 8 + LatencyL));
    if (out.beats.size() == revealing + 1) begin
      beat_t flagged = out.beats[revealing];
      env.check(flagged.user && flagged.last, "the revealing beat lacks tlast or the abort flag");
      if (second == 8)
        env.check(flagged.keep == '1 && out.word(LaneCount) == msg.entries[LaneCount-1],
                  "the beat taken at k + 8 changed on its way out");
      else
        env.check(flagged.keep == '0, $sformatf(
                  "the framer's closing beat has tkeep %h", flagged.keep));
      env.check(!out.beats[revealing-1].user && !out.beats[revealing-1].last,
                "the beat before the revealing beat carries tlast or the abort flag");
    end
  end
  notice = null;
  foreach (env.notices.kept[n]) begin
    if (same_message(env.notices.kept[n].header(), msg.header())) notice = env.notices.kept[n];
  end
  env.check(notice != null && notice.first_edge == k + 8 + NoticeDelay, $sformatf(
            "notice at k + %0d, expected k + %0d",
            (notice != null) ? notice.first_edge - k : -1,
            8 + NoticeDelay
            ));
  if (notice != null)
    env.check(notice.word_count() == words, $sformatf(
              "notice of %0d words, expected %0d for %0d judged entries",
              notice.word_count(),
              words,
              judged
              ));
  env.host.unkill(ScopeAccount, 0, bystander);
  env.cycles(8);
  finish_checks(env);
  env.check_exposure();
endtask

// Beats at k + 7 and k + 8 of a message open at the kill, in both modes, and a start at k + 2
// whose beat at k + 8 comes too early for an abort, so the message is dropped whole
task automatic test_kill_abort_edges(ptr_env env);
  longint delay;
  env.bring_up();
  start_review(env);
  review_ingress_on = 1'b1;
  write_delay(env, delay);
  for (int mode = 0; mode < 2; mode++) begin
    kill_edge_case(env, delay, 1, 7, mode[0]);
    kill_edge_case(env, delay, 1, 8, mode[0]);
  end
  kill_edge_case(env, delay, 2, 8, 1'b0);
  kill_edge_case(env, delay, 2, 7, 1'b0);
  review_ingress_on = 1'b0;
endtask

// An unkill at u: a message of the killed scope starting at u + 3 is still killed, the one right
// behind it at u + 4 is not
task automatic unkill_edge_case(ptr_env env, longint delay, int unsigned scope);
  int unsigned account = 1;
  longint start;
  longint u;
  ptr_msg early = env.engine.mass_cancel(0, account);
  ptr_msg late = env.engine.mass_cancel(0, account);
  env.host.kill(scope, 0, account);
  env.cycles(8);
  env.drain();
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  early.gap_before = int'(delay) + 2;
  early.gap_inside = 0;
  late.gap_before = 0;
  late.gap_inside = 0;
  env.engine.send(early, 1);
  env.engine.send(late, 1);
  fork
    env.host.unkill(scope, 0, account);
  join_none
  void'(expect_msg(early, OutDropped, ReasonKill));
  void'(expect_msg(late, OutPass));
  finish_checks(env);
  u = env.model.kill_change_edge;
  env.check(u == start + delay && early.first_edge == u + 3 && late.first_edge == u + 4, $sformatf(
            "unkill at edge %0d, messages at u + %0d and u + %0d, wanted u + 3 and u + 4",
            u,
            early.first_edge - u,
            late.first_edge - u
            ));
endtask

// The pin falls inside the cycle after edge E + 1, so the second synchronizer flop falls at
// u = E + 3
task automatic unkill_pin_case(ptr_env env);
  longint start;
  longint u;
  ptr_msg early = env.engine.mass_cancel(0, 1);
  ptr_msg late = env.engine.mass_cancel(0, 1);
  drive_pin(env, env.edge_now() + 1, 1'b1);
  env.cycles(8);
  env.drain();
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  early.gap_before = 5;
  early.gap_inside = 0;
  late.gap_before = 0;
  late.gap_inside = 0;
  env.engine.send(early, 1);
  env.engine.send(late, 1);
  drive_pin(env, start + 1, 1'b0);
  void'(expect_msg(early, OutDropped, ReasonKill));
  void'(expect_msg(late, OutPass));
  finish_checks(env);
  u = env.model.kill_change_edge;
  env.check(u == start + 3 && early.first_edge == u + 3 && late.first_edge == u + 4, $sformatf(
            "pin unkill at edge %0d, messages at u + %0d and u + %0d, wanted u + 3 and u + 4", u,
            early.first_edge - u, late.first_edge - u));
endtask

task automatic test_unkill_edges(ptr_env env);
  longint delay;
  env.bring_up();
  start_review(env);
  write_delay(env, delay);
  for (int unsigned scope = 0; scope < 3; scope++) unkill_edge_case(env, delay, scope);
  unkill_pin_case(env);
endtask

// Kills while the framer discards the rest of a message rejected at its header

// A mass quote with a bad type byte runs over many edges, and a session kill of another session
// at k, and with second set an all-scope kill at k + 8, inject mass cancels while its beats are
// being discarded. Its notice still comes at t_last + 7.
task automatic discard_kill_case(ptr_env env, longint delay, bit second);
  ptr_msg msg = short_quote(env, 0, 0, 12 * LaneCount);
  longint k;
  msg.msg_type = 0;
  msg.gap_before = 0;
  msg.gap_inside = 3;
  env.engine.send(msg, 1);
  env.engine.next_sequence[0] = msg.seq_num;
  void'(expect_msg(msg, OutDropped, ReasonType));
  env.engine.wait_accepted(msg, 6);
  env.host.kill(ScopeSession, OtherSession);
  k = env.model.kill_change_edge;
  if (second) begin
    wait_edge(env, k + 8 - delay);
    env.host.kill(ScopeAll);
    env.check(env.model.kill_change_edge == k + 8, $sformatf(
              "second kill at k + %0d, wanted k + 8", env.model.kill_change_edge - k));
  end
  finish_checks(env);
  $display("discarded message at edges %0d to %0d, kill at %0d%s", msg.first_edge, msg.last_edge,
           k, second ? " and k + 8" : "");
  env.check(msg.first_edge < k && msg.last_edge > k + 8, "the message was not open across the kills");
  if (second) env.host.unkill(ScopeAll);
  env.host.unkill(ScopeSession, OtherSession);
  env.cycles(8);
  void'(send_expect(env, short_quote(env, 0, 0), OutPass));
  finish_checks(env);
endtask

task automatic test_kill_during_discard(ptr_env env);
  longint delay;
  env.bring_up();
  write_delay(env, delay);
  discard_kill_case(env, delay, 1'b0);
  discard_kill_case(env, delay, 1'b1);
endtask

// The revealing beat of a kill abort carries an entry on a live quote's slot, at k + 8, and a fill
// of that quote has r = k + 2, so the beat falls in the report's in-flight window r + 4 to r + 8.
// The entry is not judged, but its message passed the framer's checks with its account and
// instrument configured, so it touches the slot and the fill moves only the position.
task automatic test_kill_reveal_touch(ptr_env env);
  int unsigned victim = 0;
  int unsigned bystander = 1;
  int unsigned hot = 5;
  int unsigned other = 6;
  int hot_beat = (LaneCount > 1) ? 1 : 2;
  int first = 2;
  int spacing = (8 - first) / hot_beat;
  longint delay;
  longint start;
  longint k;
  longint r;
  longint beats[$];
  int unsigned version;
  report_t report;
  ptr_msg msg;
  env.bring_up();
  start_review(env);
  review_ingress_on = 1'b1;
  write_delay(env, delay);

  // The live quote on the slot
  msg = env.engine.mass_quote(0, victim);
  msg.add_quote(hot, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  settle(env);

  // Entries on another instrument up to the beat before, the hot one first in its beat, and one
  // more beat so that the message is still open at k + 8
  msg = env.engine.mass_quote(0, victim);
  repeat (hot_beat * LaneCount - 1) msg.add_quote(other, 990, 1000, 1, 1);
  msg.add_quote(hot, 990, 1000, 5, 5);
  repeat (LaneCount) msg.add_quote(other, 990, 1000, 1, 1);
  report = quote_report(env, 2, victim, hot, 0, 3, 990, version);
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();
  msg.gap_before = int'(delay) + first - 1;
  msg.gap_inside = spacing - 1;
  env.engine.send(msg, 1);
  report.delay = int'(delay) + 2 - int'(ReportBeats);
  env.exchange.push(report);
  fork
    env.host.kill(ScopeAccount, 0, bystander);
  join_none
  void'(expect_msg(msg, (8 - first <= LatencyL - 6) ? OutDropped : OutAborted, ReasonKill));
  finish_checks(env);
  k = env.model.kill_change_edge;
  r = env.exchange.taken_edges[$];
  beats_taken(msg, beats);
  env.check(k == start + delay && r == k + 2 && beats.size() > hot_beat &&
                beats[hot_beat] == k + 8, $sformatf(
            "kill at %0d, fill at k + %0d, hot entry's beat at k + %0d, wanted k + 2 and k + 8", k,
            r - k, (beats.size() > hot_beat) ? beats[hot_beat] - k : -1));
  $display("kill at edge %0d, fill taken at %0d, message beats from %0d, hot entry's beat at %0d", k,
           r, msg.first_edge, (beats.size() > hot_beat) ? beats[hot_beat] : -1);
  env.host.unkill(ScopeAccount, 0, bystander);
  env.cycles(8);
  settle(env);
  check_slot(env, victim, hot, slot_want(1'b1, 20, 30, 3, version, 1'b0, 49_800),
             "fill beside the revealing beat");
  check_slot(env, victim, hot, model_slot(env, victim, hot),
             "fill beside the revealing beat, as the model has it");
  review_ingress_on = 1'b0;
endtask

// Slot refills and repeated keys across the lanes of a beat

// Instruments of the entries beside the slot's own, one for each position
localparam int unsigned LaneFillerBase = 5;
localparam int unsigned RefillInstrumentBase = 300;
localparam int unsigned RepeatInstrumentBase = 500;

// Version that the next message of a session will give its entry
function automatic int unsigned next_version(ptr_env env, int unsigned session, int entry);
  int unsigned seq_num = 1;
  if (env.engine.next_sequence.exists(session)) seq_num = env.engine.next_sequence[session];
  return {seq_num[23:0], 8'(entry)};
endfunction

// The block's headroom of an account by peek, against the model's
task automatic check_headroom(ptr_env env, int unsigned account, int unsigned instrument,
                              string what);
  peek_t seen;
  longint want = env.model.headroom(account);
  env.host.peek(account, instrument, seen, 1'b1);
  env.check(seen.answered && seen.headroom == want, $sformatf(
            "%s: headroom %0d, the model has %0d", what, seen.headroom, want));
endtask

task automatic check_fillers(ptr_env env, int unsigned account, int entries, string what);
  for (int j = 0; j < entries; j++) begin
    check_slot(env, account, LaneFillerBase + j, model_slot(env, account, LaneFillerBase + j), {
               what, $sformatf(", filler %0d", j)});
  end
endtask

// An order fill at r empties the slot, a new buy of 3 on it has its entry at r + order_offset,
// and the next message quotes the slot as its entry slot_entry. In the large build the order's
// entry is always lane 1, and the slot's entry goes to lane 2 or 3 of the next beat, or to lane
// 0 of the beat after. The expected slot follows the same rules as with the quote on lane 1.
task automatic refill_lanes_case(ptr_env env, flight_e kind, int unsigned instrument,
                                 int order_offset, int slot_entry, int gap);
  int unsigned account = flight_account(kind);
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int unsigned version;
  int quote_offset = order_offset + 1 + gap + entry_beat(slot_entry);
  bit freed = order_offset >= 7 && quote_offset >= 9;
  int reasons[$];
  longint r;
  string what = $sformatf(
      "order fill, new order at r + %0d, %s entry %0d at r + %0d",
      order_offset,
      kind.name(),
      slot_entry,
      quote_offset
  );
  peek_t want;
  ptr_msg order;
  ptr_msg msg;
  ptr_expect item;
  $display("case: %s", what);
  emptiable_slot(env, account, instrument, client, version);
  order = env.engine.new_order(session, account, fresh_client(), instrument, 1000, 3, 0);
  void'(expect_msg(order, OutPass));

  // Fillers, the slot's entry, and the collar reject that drops a reject-mode message
  msg = env.engine.mass_quote(session, account);
  for (int j = 0; j < slot_entry; j++) begin
    msg.add_quote(LaneFillerBase + j, 990, 1000, 1, 1);
    reasons.push_back(0);
  end
  msg.add_quote(instrument, (kind == FlightNeutralized) ? 880 : 990, 1000, 5, 5);
  reasons.push_back((kind == FlightNeutralized) ? ReasonCollar : 0);
  if (kind == FlightDropped) begin
    msg.add_quote(2, 880, 1000, 1, 1);
    reasons.push_back(ReasonCollar);
  end
  case (kind)
    FlightAccepted: void'(expect_msg(msg, OutPass));
    FlightNeutralized: begin
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = reasons;
    end
    default: begin
      item = expect_msg(msg, OutDropped, ReasonEntry);
      item.entry_reasons = reasons;
    end
  endcase

  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), order,
                   order_offset - entry_beat(0));
  msg.gap_before = gap;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
  env.engine.wait_accepted(msg, msg.beat_count());
  while (!env.exchange.idle()) @(posedge env.ctrl.clk);
  r = env.exchange.taken_edges[$];
  env.check(order.last_edge - r == order_offset &&
                msg.first_edge + entry_beat(slot_entry) - r == quote_offset, $sformatf(
            "%s: order at r + %0d, quote at r + %0d",
            what,
            order.last_edge - r,
            msg.first_edge + entry_beat(
                slot_entry
            ) - r
            ));
  settle(env);

  case (kind)
    FlightAccepted:
    want = slot_want(1'b1, 5, 5, 0, version_of(msg, slot_entry), 1'b0, FlightNotional);
    FlightNeutralized: want = slot_want(1'b1, 0, 0, 0, version_of(msg, slot_entry), 1'b0, 0);
    default: want = slot_want(1'b1, 0, 0, 0, freed ? 0 : version, 1'b1, 0);
  endcase
  want.open_buy = 3;
  want.open_notional = 3000;
  check_free_outcome(env, account, instrument, want, what);
  check_fillers(env, account, slot_entry, what);
  check_headroom(env, account, instrument, what);
  finish_checks(env);
endtask

// A new order refills the slot that an order fill freed, and the next message quotes the slot
// in another lane than the order's, accepted, neutralized, or dropped and taken back
task automatic test_slot_free_refill_lanes(ptr_env env);
  flight_e kinds[3] = '{FlightAccepted, FlightNeutralized, FlightDropped};
  int entries[3] = '{1, 2, 3};
  int unsigned instrument = RefillInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 4 * 3 * 2; i++) cfg_free_instrument(env, RefillInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int order_offset = 6; order_offset <= 9; order_offset++) begin
      foreach (entries[e]) begin
        for (int gap = 0; gap <= 1; gap++) begin
          // Entry 3 already lies a beat later in the large build
          if (gap > 0 && entries[e] == 3 && LaneCount > 1) continue;
          refill_lanes_case(env, kinds[k], instrument++, order_offset, entries[e], gap);
        end
      end
    end
  end
  env.check_exposure();
endtask

// Repeated keys within a beat

typedef enum int {
  RepeatNew,
  RepeatQuoted,
  RepeatOrdered
} repeat_e;

// The slot's fields, with the last repeat in the beat at r + offset and the first at
// r + first_offset (the same beat in the large build, an earlier one in the small build). A new
// key's slot is created by its first repeat and found by the report when that comes up to r + 5.
// The fill acts on the live quote only when the last repeat is at r + 3, before the in-flight
// window, and otherwise moves only the position. An order fill takes 2 of the open buy of 5.
function automatic peek_t repeat_want(repeat_e kind, int offset, int first_offset, int repeats,
                                      int unsigned version);
  int unsigned bid = 3 + 2 * (repeats - 1);
  int unsigned ask = 4 + 2 * (repeats - 1);
  bit found = kind != RepeatNew || first_offset <= 5;
  bit acts = kind != RepeatOrdered && offset <= 3;
  peek_t want;
  if (acts) bid -= 2;
  want = slot_want(1'b1, bid, ask, found ? 2 : 0, version, 1'b0, 990 * bid + 1000 * ask);
  if (kind == RepeatOrdered) begin
    want.open_buy = 3;
    want.open_notional = 3000;
  end
  return want;
endfunction

// One mass quote carries the key at the entries set in slot_entries and fillers elsewhere, each repeat with
// larger quantities. A fill of the key's bid (or of its open order) has its last beat at r, and
// the beat of the last repeat comes at r + offset.
task automatic repeat_case(ptr_env env, repeat_e kind, int unsigned instrument,
                           bit [7:0] slot_entries, int offset);
  int unsigned account = FreeAcceptedAccount;
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int first = -1;
  int last = 0;
  int repeats = 0;
  longint taken;
  string what;
  report_t report;
  ptr_msg msg;
  for (int j = 0; j < 8; j++) begin
    if (slot_entries[j] && first < 0) first = j;
    if (slot_entries[j]) last = j;
  end
  what = $sformatf("%s, entries 0b%b, last at r + %0d", kind.name(), slot_entries, offset);
  $display("case: %s", what);

  // The slot as each kind starts
  if (kind == RepeatQuoted) begin
    msg = env.engine.mass_quote(session, account);
    msg.add_quote(instrument, 990, 1000, 20, 30);
    void'(send_expect(env, msg, OutPass));
    settle(env);
  end else if (kind == RepeatOrdered) begin
    void'(send_expect(
        env, env.engine.new_order(session, account, client, instrument, 1000, 5, 0), OutPass));
    settle(env);
  end

  msg = env.engine.mass_quote(session, account);
  for (int j = 0; j <= last; j++) begin
    if (slot_entries[j]) begin
      msg.add_quote(instrument, 990, 1000, 3 + 2 * repeats, 4 + 2 * repeats);
      repeats++;
    end else begin
      msg.add_quote(LaneFillerBase + j, 990, 1000, 1, 1);
    end
  end
  void'(expect_msg(msg, OutPass));
  if (kind == RepeatOrdered) report = order_report(env, 2, account, client, instrument, 0, 2, 1000);
  else report = quote_report(env, 2, account, instrument, 0, 2, 990, next_version(env, session, last));
  launch_at_offset(env, report, msg, offset - entry_beat(last));
  check_offset(env, msg, offset - entry_beat(last));
  settle(env);
  finish_checks(env);

  // The fields worked out from the specification, against the model and the block, in both
  // builds. The small build keeps its check against the model as well.
  check_free_outcome(
      env, account, instrument, repeat_want(
      kind, offset, offset - (entry_beat(last) - entry_beat(first)), repeats, version_of(msg, last)
      ), what);
  if (LaneCount == 1) begin
    check_slot(env, account, instrument, model_slot(env, account, instrument), what);
  end
  check_fillers(env, account, last, what);
  check_headroom(env, account, instrument, what);
endtask

// A mass quote that repeats a key within one beat, so that several lanes write the slot, while a
// fill of that slot is read and written around the beat's write. One beat carries one message,
// and an order message carries one entry, so an order never shares a beat with a quote entry.
task automatic test_slot_repeat_lanes_fills(ptr_env env);
  repeat_e kinds[3] = '{RepeatNew, RepeatQuoted, RepeatOrdered};
  // Lanes 1 and 2, 1 and 3, 2 and 3, 1 to 3 of the first beat, then 0 and 1, 0 and 3, 2 and 3,
  // 0 to 3 of the second
  bit [7:0] groups[8] = '{
      8'b0000_0011,
      8'b0000_0101,
      8'b0000_0110,
      8'b0000_0111,
      8'b0001_1000,
      8'b0100_1000,
      8'b0110_0000,
      8'b0111_1000
  };
  int unsigned instrument = RepeatInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 8 * 4; i++) cfg_free_instrument(env, RepeatInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    foreach (groups[g]) begin
      for (int offset = 3; offset <= 6; offset++) begin
        repeat_case(env, kinds[k], instrument++, groups[g], offset);
      end
    end
  end
  env.check_exposure();
endtask

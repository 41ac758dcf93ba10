// Slot frees by single-order reports with quote entries in flight

// What becomes of the quote entry on the slot that is in flight when the report comes
typedef enum int {
  FlightNone,
  FlightFenced,
  FlightAccepted,
  FlightNeutralized,
  FlightHeld,
  FlightDropped,
  FlightFraming,
  FlightKilled
} flight_e;

localparam int unsigned FreeNeutralAccount = 40;
localparam int unsigned FreeFramingAccount = 41;
localparam int unsigned FreeKilledAccount = 42;
localparam int unsigned FreeOtherAccount = 43;
localparam int unsigned FreeHeldAccount = 45;
localparam int unsigned FreeAcceptedAccount = 46;
localparam int unsigned FreeFencedAccount = 47;
localparam int unsigned FreeInstrumentBase = 100;

// Accepted in-flight entry: 990 x 5 + 1000 x 5
localparam longint unsigned FlightNotional = 9950;

function automatic int unsigned flight_account(flight_e kind);
  case (kind)
    FlightFenced: return FreeFencedAccount;
    FlightHeld, FlightDropped: return FreeHeldAccount;
    FlightFraming: return FreeFramingAccount;
    FlightKilled: return FreeKilledAccount;
    FlightNone, FlightAccepted: return FreeAcceptedAccount;
    default: return FreeNeutralAccount;
  endcase
endfunction

task automatic slot_free_accounts(ptr_env env);
  env.cfg_acct(FreeNeutralAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(FreeFramingAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(FreeKilledAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(FreeOtherAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(FreeHeldAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cfg_acct(FreeAcceptedAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(FreeFencedAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
endtask

task automatic cfg_free_instrument(ptr_env env, int unsigned instrument);
  env.host.cfg_instr(instrument, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
endtask

// Beat of a message that carries its entry j
function automatic int entry_beat(int j);
  return (j + 1) / LaneCount;
endfunction

function automatic bit same_slot(peek_t a, peek_t b);
  if (a.found != b.found) return 1'b0;
  if (!a.found) return 1'b1;
  return a.live_bid == b.live_bid && a.live_ask == b.live_ask && a.position == b.position &&
      a.version == b.version && a.closed == b.closed && a.notional == b.notional &&
      a.open_buy == b.open_buy && a.open_sell == b.open_sell &&
      a.open_notional == b.open_notional;
endfunction

function automatic string slot_text(peek_t slot);
  if (!slot.found) return "no slot";
  return $sformatf(
      "live %0d/%0d position %0d version 0x%08h closed %0b notional %0d open %0d/%0d",
      slot.live_bid,
      slot.live_ask,
      slot.position,
      slot.version,
      slot.closed,
      slot.notional,
      slot.open_buy,
      slot.open_sell
  );
endfunction

// The slot as the specification leaves it is compared with the model first, then peeked
task automatic check_free_outcome(ptr_env env, int unsigned account, int unsigned instrument,
                                  peek_t want, string what);
  peek_t modelled = model_slot(env, account, instrument);
  env.check(same_slot(modelled, want), $sformatf(
            "%s: the model has %s, the specification %s", what, slot_text(modelled), slot_text(want)
            ));
  check_slot(env, account, instrument, want, what);
endtask

// A slot whose quote is cancelled on both sides, with a position of -2 from an ask fill and an
// open buy of 2, so that a fill of the whole order leaves it empty
task automatic emptiable_slot(ptr_env env, int unsigned account, int unsigned instrument,
                              int unsigned client, output int unsigned version);
  int unsigned session = account % SessionCount;
  longint taken;
  peek_t modelled;
  peek_t want;
  ptr_msg msg = env.engine.mass_quote(session, account);
  msg.add_quote(instrument, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  settle(env);
  report_now(env, quote_report(env, 2, account, instrument, 1, 2, 1000, version), taken);
  report_now(env, quote_report(env, 3, account, instrument, 0, 0, 990, version), taken);
  report_now(env, quote_report(env, 3, account, instrument, 1, 0, 1000, version), taken);
  msg = env.engine.new_order(session, account, client, instrument, 1000, 2, 0);
  void'(send_expect(env, msg, OutPass));
  settle(env);
  modelled = model_slot(env, account, instrument);
  want = slot_want(1'b1, 0, 0, -2, version, 1'b1, 0, 2, 0, 2000);
  env.check(same_slot(modelled, want), $sformatf(
            "set-up of account %0d instrument %0d: the model has %s",
            account,
            instrument,
            slot_text(
                modelled
            )
            ));
endtask

// The in-flight message of a kind, its entry 0 on the slot, queued behind anything it needs
// (the reject-mode drop that fences a fenced one), with its expectation
function automatic ptr_msg flight_msg(ptr_env env, flight_e kind, int unsigned account,
                                      int unsigned instrument);
  int unsigned session = account % SessionCount;
  ptr_msg msg = env.engine.mass_quote(session, account);
  ptr_expect item;
  case (kind)
    FlightFenced: begin
      ptr_msg doomed = env.engine.mass_quote(session, account);
      doomed.add_quote(0, 990, 1000, 1, 1);
      doomed.add_quote(1, 880, 1000, 1, 1);
      item = send_expect(env, doomed, OutDropped, ReasonEntry);
      item.entry_reasons = '{0, ReasonCollar};
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutDropped, ReasonFence));
    end
    FlightAccepted, FlightHeld: begin
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutPass));
    end
    FlightNeutralized: begin
      msg.add_quote(instrument, 880, 1000, 5, 5);
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = '{ReasonCollar};
    end
    FlightDropped: begin
      msg.add_quote(instrument, 990, 1000, 5, 5);
      msg.add_quote(2, 880, 1000, 1, 1);
      item = expect_msg(msg, OutDropped, ReasonEntry);
      item.entry_reasons = '{0, ReasonCollar};
    end
    FlightFraming: begin
      // A tkeep error two beats after the entry's, early enough that the message is dropped whole
      msg.add_quote(instrument, 990, 1000, 5, 5);
      add_valid_quotes(msg, 4 * LaneCount - 1);
      msg.frame = FrameKeep;
      msg.frame_beat = entry_beat(0) + 2;
      void'(expect_msg(msg, OutDropped, ReasonLength));
    end
    FlightKilled: begin
      // Long enough to be open when the kill written after its first beat aborts it
      msg.add_quote(instrument, 990, 1000, 5, 5);
      add_valid_quotes(msg, 16 * LaneCount - 2);
      void'(expect_msg(msg, OutAborted, ReasonKill));
    end
    default: ;
  endcase
  return msg;
endfunction

// The kill of a killed in-flight message, written once its first beat is in, and its unkill
task automatic kill_flight(ptr_env env, ptr_msg msg, int unsigned account);
  env.engine.wait_accepted(msg, 1);
  env.host.kill(ScopeAccount, 0, account);
endtask

task automatic unkill_flight(ptr_env env, int unsigned account);
  env.engine.wait_idle();
  env.cycles(40);
  env.host.unkill(ScopeAccount, 0, account);
  env.cycles(8);
endtask

// The slot after an order fill at r that empties it, with the kind's entry on it at r + offset.
// The report is applied between the beats of r + 8 and r + 9. A fenced entry writes nothing,
// so the slot is freed. Any other entry up to r + 8 wrote the slot first, so the report leaves
// it in place, and a take-back brings the old closed quote back. At r + 9 the report frees the
// slot first. A neutralized entry of a key with no slot changes nothing, any other writes the way
// again, and a take-back leaves the empty quote of a slot the message created.
function automatic peek_t fill_outcome(flight_e kind, int offset, int unsigned old_version,
                                       int unsigned entry_version);
  case (kind)
    FlightFenced, FlightNone: return slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
    FlightAccepted, FlightHeld:
    return slot_want(1'b1, 5, 5, 0, entry_version, 1'b0, FlightNotional);
    FlightNeutralized: begin
      if (offset <= 8) return slot_want(1'b1, 0, 0, 0, entry_version, 1'b0, 0);
      return slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
    end
    default: return slot_want(1'b1, 0, 0, 0, (offset <= 8) ? old_version : 0, 1'b1, 0);
  endcase
endfunction

task automatic order_fill_case(ptr_env env, flight_e kind, int unsigned instrument, int offset);
  int unsigned account = flight_account(kind);
  int unsigned client = fresh_client();
  int msg_offset = offset - entry_beat(0);
  int unsigned version;
  string what = $sformatf("order fill, %s entry at r + %0d", kind.name(), offset);
  ptr_msg msg;
  $display("case: %s", what);
  emptiable_slot(env, account, instrument, client, version);
  msg = flight_msg(env, kind, account, instrument);
  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), msg,
                   msg_offset);
  if (kind == FlightKilled) kill_flight(env, msg, account);
  check_offset(env, msg, msg_offset);
  if (kind == FlightKilled) unkill_flight(env, account);
  settle(env);
  check_free_outcome(env, account, instrument, fill_outcome(
                     kind, offset, version, version_of(msg, 0)), what);
  finish_checks(env);
endtask

// An order fill that empties a slot, with a quote entry of the account on it at every edge from
// r + 3 to r + 9, fenced, accepted, neutralized, sent whole in reject-message mode, and taken
// back after a reject-mode drop, a framing error and a kill abort
task automatic test_slot_free_order_fill(ptr_env env);
  flight_e kinds[7] = '{
      FlightFenced,
      FlightAccepted,
      FlightNeutralized,
      FlightHeld,
      FlightDropped,
      FlightFraming,
      FlightKilled
  };
  int unsigned instrument = FreeInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 7 * 7; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int offset = 3; offset <= 9; offset++)
    order_fill_case(env, kinds[k], instrument++, offset);
  end
  finish_checks(env);
  env.check_exposure();
endtask

// A quote cancel of the last live side at r, with the kind's entry on the slot at r + offset.
// The cancel of the bid before it has closed the version. From r + 4 to r + 8 the in-flight rule
// leaves the report only the position, so the ask stays live and the slot in place. At r + 3
// and r + 9 the report acts: a fenced entry leaves the slot freed, an accepted entry written
// before it makes the report's version stale, and one at r + 9 writes the freed way again. A
// drop's take-back brings the quote back as it stood before the message.
function automatic peek_t quote_cancel_outcome(flight_e kind, int offset, int unsigned version,
                                               int unsigned entry_version);
  bit in_window = offset >= 4 && offset <= 8;
  case (kind)
    FlightFenced: begin
      if (in_window) return slot_want(1'b1, 0, 30, 0, version, 1'b1, 30_000);
      return slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
    end
    FlightAccepted: return slot_want(1'b1, 5, 5, 0, entry_version, 1'b0, FlightNotional);
    default: begin
      if (offset <= 8) return slot_want(1'b1, 0, 30, 0, version, 1'b1, 30_000);
      return slot_want(1'b1, 0, 0, 0, 0, 1'b1, 0);
    end
  endcase
endfunction

task automatic quote_cancel_case(ptr_env env, flight_e kind, int unsigned instrument, int offset);
  int unsigned account = flight_account(kind);
  int unsigned session = account % SessionCount;
  int msg_offset = offset - entry_beat(0);
  int unsigned version;
  longint taken;
  string what = $sformatf("quote cancel, %s entry at r + %0d", kind.name(), offset);
  ptr_msg msg;
  $display("case: %s", what);
  msg = env.engine.mass_quote(session, account);
  msg.add_quote(instrument, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  settle(env);
  report_now(env, quote_report(env, 3, account, instrument, 0, 0, 990, version), taken);
  settle(env);
  msg = flight_msg(env, kind, account, instrument);
  launch_at_offset(env, quote_report(env, 3, account, instrument, 1, 0, 1000, version), msg,
                   msg_offset);
  check_offset(env, msg, msg_offset);
  settle(env);
  check_free_outcome(env, account, instrument, quote_cancel_outcome(
                     kind, offset, version, version_of(msg, 0)), what);
  finish_checks(env);
endtask

// A quote report in the same window keeps the in-flight rule, which the specification gives for
// quote reports only
task automatic test_slot_free_quote_window(ptr_env env);
  flight_e kinds[3] = '{FlightFenced, FlightAccepted, FlightDropped};
  int unsigned instrument = FreeInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 7; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int offset = 3; offset <= 9; offset++) begin
      quote_cancel_case(env, kinds[k], instrument++, offset);
    end
  end
  finish_checks(env);
  env.check_exposure();
endtask

// The freed way and a new key

localparam int unsigned TakeoverSetBase = 1000;

// Whether a new key's entry at r + arrival takes a way of the full set, from "Free slots" and
// the freed way's reuse edge: only a slot that the report freed gives room, from r + 11, and
// not while the in-flight entry's touch at r + offset is among the four beats before
function automatic bit takeover_passes(flight_e kind, int offset, int arrival);
  if (arrival < 11) return 1'b0;
  case (kind)
    FlightNone: return 1'b1;
    FlightFenced: return arrival >= offset + 5;
    default: return 1'b0;
  endcase
endfunction

// Beats of the in-flight message of a kind
function automatic int flight_beats(flight_e kind);
  int entries = (kind == FlightDropped) ? 2 : 1;
  return (entries + LaneCount) / LaneCount;
endfunction

// A full set: the emptiable slot X and three live quotes of other accounts. An order fill of X
// at r, the kind's entry of X at r + offset, and a new key Y's entry at r + arrival. Once all is
// quiet Y tries again, and takes the way when X is gone or empty.
//
// With lower_free, a key quoted before X and freed before the case leaves the way below X's
// without a slot, in place of the third live quote. An entry of X at r + 9 or r + 10 finds X's
// own way, so Y takes the lower way. Only here does it matter which way X's entry holds.
task automatic takeover_case(ptr_env env, flight_e kind, int offset, int arrival,
                             int unsigned set_index, bit lower_free = 1'b0);
  int unsigned x_account = flight_account(kind);
  int unsigned others[3] = '{FreeNeutralAccount, FreeFramingAccount, FreeKilledAccount};
  int unsigned y_account = FreeOtherAccount;
  int unsigned lower_account = FreeAcceptedAccount;
  int unsigned x_instrument = instrument_in_set(x_account, set_index);
  int unsigned y_instrument = instrument_in_set(y_account, set_index);
  int unsigned lower_instrument = instrument_in_set(lower_account, set_index);
  int unsigned y_session = y_account % SessionCount;
  int unsigned client = fresh_client();
  int shift = entry_beat(0);
  int unsigned version;
  int unsigned lower_version;
  longint taken;
  bit y_passes = lower_free || takeover_passes(kind, offset, arrival);
  bit x_empty;
  longint r;
  string what = $sformatf(
      "new key at r + %0d, %s entry of the freed key at r + %0d%s",
      arrival,
      kind.name(),
      offset,
      lower_free ? ", a lower way free" : ""
  );
  ptr_msg x_msg;
  ptr_msg y_msg;
  ptr_expect item;
  $display("case: %s", what);
  cfg_free_instrument(env, x_instrument);
  cfg_free_instrument(env, y_instrument);
  foreach (others[k]) cfg_free_instrument(env, instrument_in_set(others[k], set_index));
  if (lower_free) cfg_free_instrument(env, lower_instrument);
  env.cycles(16);
  if (lower_free) begin
    ptr_msg msg = env.engine.mass_quote(lower_account % SessionCount, lower_account);
    msg.add_quote(lower_instrument, 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
    lower_version = version_of(msg, 0);
    settle(env);
  end
  emptiable_slot(env, x_account, x_instrument, client, version);
  foreach (others[k]) begin
    ptr_msg msg;
    if (lower_free && k == 2) continue;
    msg = env.engine.mass_quote(others[k] % SessionCount, others[k]);
    msg.add_quote(instrument_in_set(others[k], set_index), 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
  settle(env);

  // Cancels of both sides free the lower key's slot
  if (lower_free) begin
    report_now(env, quote_report(env, 3, lower_account, lower_instrument, 0, 0, 990, lower_version),
               taken);
    report_now(env, quote_report(env, 3, lower_account, lower_instrument, 1, 0, 1000,
                                 lower_version), taken);
    settle(env);
    check_free_outcome(env, lower_account, lower_instrument, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0),
                       {what, ", the lower key after its cancels"});
  end

  // Y's first beat follows X's entry beat, which ends X's message, by a gap of its own
  y_msg = env.engine.mass_quote(y_session, y_account);
  y_msg.add_quote(y_instrument, 990, 1000, 1, 1);
  if (kind == FlightNone) begin
    launch_at_offset(env, order_report(env, 2, x_account, client, x_instrument, 0, 2, 1000), y_msg,
                     arrival - shift);
  end else begin
    x_msg = flight_msg(env, kind, x_account, x_instrument);
    launch_at_offset(env, order_report(env, 2, x_account, client, x_instrument, 0, 2, 1000), x_msg,
                     offset - shift);
    y_msg.gap_before = arrival - offset - x_msg.beat_count();
    y_msg.gap_inside = 0;
    env.engine.send(y_msg, 1);
  end
  item = expect_msg(y_msg, y_passes ? OutPass : OutNeutralized, y_passes ? -1 : int'(ReasonNone));
  item.entry_reasons.push_back(y_passes ? 0 : ReasonCapacity);
  env.engine.wait_accepted(y_msg, y_msg.beat_count());
  r = env.exchange.taken_edges[$];
  env.check(y_msg.last_edge == r + arrival, $sformatf(
            "%s: new key's entry at r + %0d", what, y_msg.last_edge - r));
  if (kind != FlightNone)
    env.check(x_msg.first_edge + shift == r + offset, $sformatf(
              "%s: in-flight entry at r + %0d", what, x_msg.first_edge + shift - r));
  settle(env);
  finish_checks(env);
  env.check(env.model.slots.exists(longint'({16'(y_account), 32'(y_instrument)})) == y_passes,
            $sformatf("%s: the model %s the new key", what, y_passes ? "refuses" : "places"));
  check_slot(env, y_account, y_instrument, model_slot(env, y_account, y_instrument), what);
  check_slot(env, x_account, x_instrument, model_slot(env, x_account, x_instrument), what);

  // Both keys as the specification leaves them: the freed key as after an order fill with its
  // entry at r + offset, the new key with its quote or without a slot
  check_free_outcome(env, x_account, x_instrument, fill_outcome(
                     kind, offset, version, (kind == FlightNone) ? 0 : version_of(x_msg, 0)), {
                     what, ", the freed key"});
  check_free_outcome(env, y_account, y_instrument, y_passes ? slot_want(
                     1'b1, 1, 1, 0, version_of(y_msg, 0), 1'b0, 1990) : slot_want(
                     1'b0, 0, 0, 0, 0, 1'b0, 0), {what, ", the new key"});

  // At a quiet point Y finds room when X is gone or holds nothing
  if (!y_passes) begin
    x_empty = kind != FlightAccepted;
    y_msg   = env.engine.mass_quote(y_session, y_account);
    y_msg.add_quote(y_instrument, 990, 1000, 1, 1);
    env.engine.send(y_msg);
    item = expect_msg(y_msg, x_empty ? OutPass : OutNeutralized, x_empty ? -1 : int'(ReasonNone));
    item.entry_reasons.push_back(x_empty ? 0 : ReasonCapacity);
    settle(env);
    finish_checks(env);
    env.check(!x_empty || !env.model.slots.exists(longint'({16'(x_account), 32'(x_instrument)})),
              $sformatf("%s: the model keeps the empty key beside the new one", what));
    check_slot(env, y_account, y_instrument, model_slot(env, y_account, y_instrument), {
               what, ", again at a quiet point"});
    check_slot(env, x_account, x_instrument, model_slot(env, x_account, x_instrument), {
               what, ", again at a quiet point"});
    check_free_outcome(env, y_account, y_instrument, x_empty ? slot_want(
                       1'b1, 1, 1, 0, version_of(y_msg, 0), 1'b0, 1990) : slot_want(
                       1'b0, 0, 0, 0, 0, 1'b0, 0), {what, ", the new key again at a quiet point"});
    if (x_empty) begin
      check_free_outcome(env, x_account, x_instrument, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0), {
                         what, ", the freed key gone at a quiet point"});
    end
  end
endtask

// The way a single-order report freed, taken by a new key from r + 10 to r + 13 while an entry
// of the freed key is in flight, each case in a set of its own
task automatic test_slot_free_way_takeover(ptr_env env);
  int unsigned set_index = TakeoverSetBase;
  int offsets[3] = '{4, 7, 8};
  env.bring_up();
  slot_free_accounts(env);
  env.cycles(16);
  for (int arrival = 10; arrival <= 12; arrival++) begin
    takeover_case(env, FlightNone, 0, arrival, set_index++);
  end
  foreach (offsets[i]) begin
    for (int arrival = 10; arrival <= 13; arrival++) begin
      takeover_case(env, FlightFenced, offsets[i], arrival, set_index++);
    end
  end
  for (int offset = 8; offset <= 9; offset++) begin
    for (int arrival = 10; arrival <= 12; arrival++) begin
      // The new key's message can start only after the in-flight one has ended
      if (arrival - entry_beat(0) <= offset + flight_beats(FlightDropped) - 1 - entry_beat(0))
        continue;
      takeover_case(env, FlightDropped, offset, arrival, set_index++);
      takeover_case(env, FlightAccepted, offset, arrival, set_index++);
    end
  end
  env.check_exposure();
endtask

// The freed key's entry comes after the free, at r + 9 or r + 10, and the new key at r + 11 to
// r + 13. A fenced entry writes nothing, but it still touches the way, which that beat finds
// taken by the freed key, so the new key is refused until four beats have passed. An accepted
// entry at r + 9 takes the way back and the set stays full. In the large build a way below the
// freed key's is also left without a slot, and a new key at r + 10 to r + 12 takes that one.
task automatic test_slot_free_fenced_after_free(ptr_env env);
  int unsigned set_index = TakeoverSetBase;
  env.bring_up();
  slot_free_accounts(env);
  env.cycles(16);
  for (int offset = 9; offset <= 10; offset++) begin
    for (int arrival = 11; arrival <= 13; arrival++) begin
      // The new key's message starts after the in-flight one ends
      if (arrival - offset < flight_beats(FlightFenced)) continue;
      takeover_case(env, FlightFenced, offset, arrival, set_index++);
    end
  end
  for (int arrival = 11; arrival <= 13; arrival++) begin
    if (arrival - 9 < flight_beats(FlightAccepted)) continue;
    takeover_case(env, FlightAccepted, 9, arrival, set_index++);
  end

  // A new key at r + 10 needs the fenced entry's message to end at r + 9, which only the large
  // build's one-beat message does
  if (LaneCount > 1) begin
    for (int arrival = 10; arrival <= 12; arrival++) begin
      takeover_case(env, FlightFenced, 9, arrival, set_index++, 1'b1);
    end
  end else begin
    $display("a lower free way beside a fenced entry at r + 9 needs the large build");
  end
  env.check_exposure();
endtask

// Two reports in a row: an order cancel at r1 leaves an open sell, and a second order cancel at
// r2 = r1 + 2 empties the slot, with the kind's entry at r2 + offset
task automatic two_reports_case(ptr_env env, flight_e kind, int unsigned instrument, int offset);
  int unsigned account = flight_account(kind);
  int unsigned session = account % SessionCount;
  int unsigned buy_client = fresh_client();
  int unsigned sell_client = fresh_client();
  int unsigned version;
  longint first;
  longint second;
  string what = $sformatf("two order cancels, %s entry at r2 + %0d", kind.name(), offset);
  ptr_msg msg;
  $display("case: %s", what);
  msg = env.engine.mass_quote(session, account);
  msg.add_quote(instrument, 990, 1000, 20, 30);
  void'(send_expect(env, msg, OutPass));
  version = version_of(msg, 0);
  void'(send_expect(
      env, env.engine.new_order(session, account, buy_client, instrument, 1000, 2, 0), OutPass
  ));
  void'(send_expect(
      env, env.engine.new_order(session, account, sell_client, instrument, 1000, 3, 1), OutPass
  ));
  settle(env);
  report_now(env, quote_report(env, 3, account, instrument, 0, 0, 990, version), first);
  report_now(env, quote_report(env, 3, account, instrument, 1, 0, 1000, version), first);
  settle(env);

  msg = flight_msg(env, kind, account, instrument);
  launch_at_offset(env, order_report(env, 3, account, buy_client, instrument, 0, 0, 1000), msg,
                   offset + 2 - entry_beat(0));
  env.exchange.push(order_report(env, 3, account, sell_client, instrument, 1, 0, 1000));
  env.engine.wait_accepted(msg, 1);
  while (!env.exchange.idle()) @(posedge env.ctrl.clk);
  env.cycles(2);
  first  = env.exchange.taken_edges[$-1];
  second = env.exchange.taken_edges[$];
  env.check(second - first == 2, $sformatf("%s: reports at %0d and %0d", what, first, second));
  env.check(msg.first_edge + entry_beat(0) - second == offset, $sformatf(
            "%s: entry at r2 + %0d", what, msg.first_edge + entry_beat(0) - second));
  settle(env);
  check_free_outcome(env, account, instrument, fill_outcome(
                     kind, offset, version, version_of(msg, 0)), what);
  finish_checks(env);
endtask

task automatic test_slot_free_two_reports(ptr_env env);
  flight_e kinds[3] = '{FlightFenced, FlightAccepted, FlightDropped};
  int unsigned instrument = FreeInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 8; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int offset = 2; offset <= 9; offset++)
    two_reports_case(env, kinds[k], instrument++, offset);
  end
  env.check_exposure();
endtask

// Two lanes of one beat on the slot (large build). Lanes 1 and 3 carry X and lane 2 another key
// of the account. The beat writes X once, in lane 3, and its undo row holds X once.
typedef enum int {
  LanesFenced,
  LanesZeroed,
  LanesDropped
} lanes_e;

task automatic two_lanes_case(ptr_env env, lanes_e kind, int unsigned instrument,
                              int unsigned other, int offset);
  int unsigned account = (kind == LanesZeroed) ? FreeNeutralAccount :
      (kind == LanesFenced) ? FreeFencedAccount : FreeHeldAccount;
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int unsigned version;
  string what = $sformatf("order fill, lanes 1 and 3 %s at r + %0d", kind.name(), offset);
  peek_t want;
  ptr_msg msg;
  ptr_expect item;
  $display("case: %s", what);
  emptiable_slot(env, account, instrument, client, version);
  msg = env.engine.mass_quote(session, account);
  if (kind == LanesFenced) begin
    ptr_msg doomed = env.engine.mass_quote(session, account);
    doomed.add_quote(0, 990, 1000, 1, 1);
    doomed.add_quote(1, 880, 1000, 1, 1);
    item = send_expect(env, doomed, OutDropped, ReasonEntry);
    item.entry_reasons = '{0, ReasonCollar};
  end
  msg.add_quote(instrument, 990, 1000, 5, 5);
  msg.add_quote(other, 990, 1000, 1, 1);
  // The second entry on X takes both sides to zero, so X ends with no quantity but open
  msg.add_quote(instrument, 990, 1000, 0, 0);
  if (kind == LanesDropped) msg.add_quote(2, 880, 1000, 1, 1);
  case (kind)
    LanesFenced: void'(expect_msg(msg, OutDropped, ReasonFence));
    LanesZeroed: void'(expect_msg(msg, OutPass));
    default: begin
      item = expect_msg(msg, OutDropped, ReasonEntry);
      item.entry_reasons = '{0, 0, 0, ReasonCollar};
    end
  endcase
  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), msg, offset);
  check_offset(env, msg, offset);
  settle(env);
  case (kind)
    LanesFenced: want = slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
    LanesZeroed: want = slot_want(1'b1, 0, 0, 0, version_of(msg, 2), 1'b0, 0);
    default: want = slot_want(1'b1, 0, 0, 0, (offset <= 8) ? version : 0, 1'b1, 0);
  endcase
  check_free_outcome(env, account, instrument, want, what);
  check_slot(env, account, other, model_slot(env, account, other), {what, ", the other key"});

  // The other key is new: never written under the fence, quoted when accepted, and created by the
  // message and given an empty quote back by the take-back
  case (kind)
    LanesFenced: want = slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
    LanesZeroed: want = slot_want(1'b1, 1, 1, 0, version_of(msg, 1), 1'b0, 1990);
    default: want = slot_want(1'b1, 0, 0, 0, 0, 1'b1, 0);
  endcase
  check_free_outcome(env, account, other, want, {what, ", the other key"});
  finish_checks(env);
endtask

task automatic test_slot_free_two_lanes(ptr_env env);
  lanes_e kinds[3] = '{LanesFenced, LanesZeroed, LanesDropped};
  int unsigned instrument = FreeInstrumentBase;
  need_build(1'b1);
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 7 * 2; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int offset = 3; offset <= 9; offset++) begin
      two_lanes_case(env, kinds[k], instrument, instrument + 1, offset);
      instrument += 2;
    end
  end
  env.check_exposure();
endtask

// A new order on the emptied slot
typedef enum int {
  OrderAccepted,
  OrderHeld,
  OrderRejected
} order_flight_e;

// An order fill at r empties the slot, and a new buy of 3 of the account on it has its order
// entry at r + offset. Up to r + 6 the order adds its quantity before the report, so the slot
// stays with its old quote. From r + 7 the report frees the slot and the order creates it again,
// holding no quote. A rejected order changes nothing, so the slot is freed.
task automatic new_order_case(ptr_env env, order_flight_e kind, int unsigned instrument,
                              int offset);
  int unsigned account = (kind == OrderHeld) ? FreeHeldAccount : FreeAcceptedAccount;
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int unsigned quantity = (kind == OrderRejected) ? 1500 : 3;
  int msg_offset = offset - entry_beat(0);
  int unsigned version;
  string what = $sformatf("order fill, %s new order at r + %0d", kind.name(), offset);
  peek_t want;
  ptr_msg msg;
  ptr_expect item;
  $display("case: %s", what);
  emptiable_slot(env, account, instrument, client, version);
  msg = env.engine.new_order(session, account, fresh_client(), instrument, 1000, quantity, 0);
  if (kind == OrderRejected) begin
    item = expect_msg(msg, OutDropped, ReasonNone);
    item.entry_reasons = '{ReasonQuantity};
  end else begin
    void'(expect_msg(msg, OutPass));
  end
  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), msg,
                   msg_offset);
  check_offset(env, msg, msg_offset);
  settle(env);
  if (kind == OrderRejected) want = slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
  else want = slot_want(1'b1, 0, 0, 0, (offset <= 6) ? version : 0, 1'b1, 0, 3, 0, 3000);
  check_free_outcome(env, account, instrument, want, what);
  finish_checks(env);
endtask

task automatic test_slot_free_new_order(ptr_env env);
  order_flight_e kinds[3] = '{OrderAccepted, OrderHeld, OrderRejected};
  int unsigned instrument = FreeInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 6; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int offset = 4; offset <= 9; offset++) new_order_case(env, kinds[k], instrument++, offset);
  end
  env.check_exposure();
endtask

// An order fill at r empties the slot, a new buy of 3 on it has its entry at r + order_offset,
// and a quote entry of the kind follows in the next message at r + quote_offset. A quote written
// up to r + 8 comes before the report, which then leaves the slot in place, and a take-back
// brings the old quote back. Otherwise an order from r + 7 makes the report free the slot and
// create it again with no quote, which is what a later take-back restores.
task automatic order_then_quote_case(ptr_env env, flight_e kind, int unsigned instrument,
                                     int order_offset, int quote_offset);
  int unsigned account = flight_account(kind);
  int unsigned session = account % SessionCount;
  int unsigned client = fresh_client();
  int unsigned version;
  bit freed = order_offset >= 7 && quote_offset >= 9;
  longint r;
  string what = $sformatf(
      "order fill, new order at r + %0d, %s entry at r + %0d",
      order_offset,
      kind.name(),
      quote_offset
  );
  peek_t want;
  ptr_msg order;
  ptr_msg msg;
  $display("case: %s", what);
  emptiable_slot(env, account, instrument, client, version);
  order = env.engine.new_order(session, account, fresh_client(), instrument, 1000, 3, 0);
  void'(expect_msg(order, OutPass));
  msg = flight_msg(env, kind, account, instrument);
  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), order,
                   order_offset - entry_beat(0));
  msg.gap_before = quote_offset - order_offset - entry_beat(0) - 1;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
  env.engine.wait_accepted(msg, 1);
  while (!env.exchange.idle()) @(posedge env.ctrl.clk);
  r = env.exchange.taken_edges[$];
  env.check(order.last_edge - r == order_offset && msg.first_edge + entry_beat(0
            ) - r == quote_offset, $sformatf(
            "%s: order at r + %0d, quote at r + %0d",
            what,
            order.last_edge - r,
            msg.first_edge + entry_beat(
                0
            ) - r
            ));
  settle(env);
  case (kind)
    FlightAccepted: want = slot_want(1'b1, 5, 5, 0, version_of(msg, 0), 1'b0, FlightNotional);
    FlightNeutralized: want = slot_want(1'b1, 0, 0, 0, version_of(msg, 0), 1'b0, 0);
    default: want = slot_want(1'b1, 0, 0, 0, freed ? 0 : version, 1'b1, 0);
  endcase
  want.open_buy = 3;
  want.open_notional = 3000;
  check_free_outcome(env, account, instrument, want, what);
  finish_checks(env);
endtask

task automatic test_slot_free_order_then_quote(ptr_env env);
  flight_e kinds[3] = '{FlightAccepted, FlightNeutralized, FlightDropped};
  int unsigned instrument = FreeInstrumentBase;
  env.bring_up();
  slot_free_accounts(env);
  for (int i = 0; i < 3 * 3 * 2; i++) cfg_free_instrument(env, FreeInstrumentBase + i);
  env.cycles(16);
  foreach (kinds[k]) begin
    for (int order_offset = 6; order_offset <= 8; order_offset++) begin
      for (int gap = 0; gap <= 1; gap++) begin
        order_then_quote_case(env, kinds[k], instrument++, order_offset,
                              order_offset + 1 + entry_beat(0) + gap);
      end
    end
  end
  env.check_exposure();
endtask

// A new key's way held by an entry that writes nothing

typedef enum int {
  BlockFenced,
  BlockKilled,
  BlockThrottled,
  BlockDuplicate,
  BlockCollar,
  BlockQuantity,
  BlockSide
} blocker_e;

localparam int unsigned BlockKilledAccount = 48;
localparam int unsigned BlockThrottledAccount = 49;
localparam int unsigned BlockOrderAccount = 50;
localparam int unsigned BlockFillAccount = 51;
localparam int unsigned BlockSetBase = 1200;

function automatic int unsigned blocker_account(blocker_e kind);
  case (kind)
    BlockFenced: return FreeFencedAccount;
    BlockKilled: return BlockKilledAccount;
    BlockThrottled: return BlockThrottledAccount;
    BlockCollar: return FreeNeutralAccount;
    default: return BlockOrderAccount;
  endcase
endfunction

// Each kind passed the framer's checks with its account and instrument configured and was not
// rejected with CAPACITY, so it creates a slot in the set's one free way for the next four beats.
// A new order that fails SIDE is held to the same rule, because the key of a slot does not depend
// on the side.
function automatic bit blocked_passes(int arrival);
  return arrival >= 5;
endfunction

// The entry of the first key, queued behind what it needs: the reject-mode drop that fences it,
// a message that empties the account's bucket, or the open order it repeats
task automatic blocker_msg(ptr_env env, blocker_e kind, int unsigned instrument,
                           output ptr_msg msg);
  int unsigned account = blocker_account(kind);
  int unsigned session = account % SessionCount;
  int unsigned client;
  ptr_expect item;
  case (kind)
    BlockFenced: msg = flight_msg(env, FlightFenced, account, instrument);
    BlockKilled: begin
      msg = env.engine.mass_quote(session, account);
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutDropped, ReasonKill));
    end
    BlockThrottled: begin
      env.host.cfg_throttle(1, account, 1, 1000);
      env.cycles(16);
      msg = env.engine.mass_quote(session, account);
      msg.add_quote(2, 990, 1000, 1, 1);
      void'(send_expect(env, msg, OutPass));
      settle(env);
      msg = env.engine.mass_quote(session, account);
      msg.add_quote(instrument, 990, 1000, 5, 5);
      void'(expect_msg(msg, OutDropped, ReasonThrottle));
    end
    BlockDuplicate: begin
      client = fresh_client();
      void'(send_expect(env, env.engine.new_order(session, account, client, 3, 1000, 1, 0), OutPass));
      settle(env);
      msg = env.engine.new_order(session, account, client, instrument, 1000, 1, 0);
      void'(expect_msg(msg, OutDropped, ReasonDuplicate));
    end
    BlockCollar: begin
      msg = env.engine.mass_quote(session, account);
      msg.add_quote(instrument, 880, 1000, 5, 5);
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = '{ReasonCollar};
    end
    BlockSide: begin
      msg = env.engine.new_order(session, account, fresh_client(), instrument, 1000, 1, 2);
      item = expect_msg(msg, OutDropped, ReasonNone);
      item.entry_reasons = '{ReasonSide};
    end
    default: begin
      msg = env.engine.new_order(session, account, fresh_client(), instrument, 1000, 1500, 0);
      item = expect_msg(msg, OutDropped, ReasonNone);
      item.entry_reasons = '{ReasonQuantity};
    end
  endcase
endtask

// A set with three live quotes of other accounts and one free way. The first key's entry at t
// writes nothing, and a second new key's entry follows at t + arrival. Once all is quiet the
// second key tries again, and finds the way free.
task automatic blocked_way_case(ptr_env env, blocker_e kind, int arrival, int unsigned set_index);
  int unsigned account = blocker_account(kind);
  int unsigned others[3] = '{FreeFramingAccount, FreeAcceptedAccount, BlockFillAccount};
  int unsigned new_account = FreeOtherAccount;
  int unsigned instrument = instrument_in_set(account, set_index);
  int unsigned new_instrument = instrument_in_set(new_account, set_index);
  bit passes = blocked_passes(arrival);
  string what = $sformatf("%s entry of a new key at t, another new key at t + %0d", kind.name(),
                          arrival);
  ptr_msg first;
  ptr_msg second;
  ptr_expect item;
  $display("case: %s", what);
  cfg_free_instrument(env, instrument);
  cfg_free_instrument(env, new_instrument);
  foreach (others[k]) cfg_free_instrument(env, instrument_in_set(others[k], set_index));
  env.cycles(16);
  foreach (others[k]) begin
    ptr_msg msg = env.engine.mass_quote(others[k] % SessionCount, others[k]);
    msg.add_quote(instrument_in_set(others[k], set_index), 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
  settle(env);

  // Both keys' entries are the last beats of their messages
  blocker_msg(env, kind, instrument, first);
  first.gap_before = 0;
  first.gap_inside = 0;
  env.engine.send(first, 1);
  second = env.engine.mass_quote(new_account % SessionCount, new_account);
  second.add_quote(new_instrument, 990, 1000, 1, 1);
  second.gap_before = arrival - first.beat_count();
  second.gap_inside = 0;
  env.engine.send(second, 1);
  item = expect_msg(second, passes ? OutPass : OutNeutralized, passes ? -1 : int'(ReasonNone));
  item.entry_reasons.push_back(passes ? 0 : ReasonCapacity);
  env.engine.wait_accepted(second, second.beat_count());
  env.check(second.last_edge - first.last_edge == arrival, $sformatf(
            "%s: second key's entry at t + %0d", what, second.last_edge - first.last_edge));
  settle(env);
  finish_checks(env);
  check_free_outcome(env, account, instrument, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0), {
                     what, ", first key"});
  check_free_outcome(env, new_account, new_instrument, passes ? slot_want(
                     1'b1, 1, 1, 0, version_of(second, 0), 1'b0, 1990) : slot_want(
                     1'b0, 0, 0, 0, 0, 1'b0, 0), {what, ", second key"});

  if (!passes) begin
    second = env.engine.mass_quote(new_account % SessionCount, new_account);
    second.add_quote(new_instrument, 990, 1000, 1, 1);
    void'(send_expect(env, second, OutPass));
    settle(env);
    finish_checks(env);
    check_free_outcome(env, new_account, new_instrument, slot_want(
                       1'b1, 1, 1, 0, version_of(second, 0), 1'b0, 1990), {
                       what, ", second key again at a quiet point"});
  end
endtask

// Every kind of entry that writes nothing on a key with no slot, then a fenced entry of a key
// whose slot an order fill freed, from r + 11 on where the freed way is no longer held for it
task automatic test_slot_way_blocked_by_new_key(ptr_env env);
  blocker_e kinds[7] = '{
      BlockFenced,
      BlockKilled,
      BlockThrottled,
      BlockDuplicate,
      BlockCollar,
      BlockQuantity,
      BlockSide
  };
  int unsigned set_index = BlockSetBase;
  env.bring_up();
  slot_free_accounts(env);
  foreach (kinds[k]) env.cfg_acct(blocker_account(kinds[k]), 64'd1 << 40, 32'h7fff_ffff,
                                  32'h7fff_ffff, (kinds[k] == BlockFenced) ? ModeReject :
                                  ModeNeutralize);
  env.cfg_acct(BlockFillAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  foreach (kinds[k]) begin
    if (kinds[k] == BlockKilled) begin
      env.host.kill(ScopeAccount, 0, BlockKilledAccount);
      env.cycles(40);
    end
    for (int arrival = 1; arrival <= 5; arrival++) begin
      // The second key's message starts after the first one ends
      if (arrival < flight_beats(FlightFenced)) continue;
      blocked_way_case(env, kinds[k], arrival, set_index++);
    end
    if (kinds[k] == BlockKilled) unkill_flight(env, BlockKilledAccount);
  end
  for (int offset = 11; offset <= 12; offset++) begin
    for (int arrival = offset + 1; arrival <= offset + 5; arrival++) begin
      if (arrival - offset < flight_beats(FlightFenced)) continue;
      takeover_case(env, FlightFenced, offset, arrival, set_index++);
    end
  end
  env.check_exposure();
endtask

// The freed key's own entries in the beats that still find its way taken: an order fill at r
// empties the slot, and a mass quote of the key has a collar reject at r + 9 and a good entry
// right behind it (at r + 10 in the small build, the next lane in the large). The reject writes
// nothing but creates the key's slot in its own way, so the good entry finds that way in a full
// set and is accepted.
task automatic own_key_case(ptr_env env, int unsigned set_index);
  int unsigned account = FreeNeutralAccount;
  int unsigned session = account % SessionCount;
  int unsigned others[3] = '{FreeFramingAccount, FreeKilledAccount, FreeOtherAccount};
  int unsigned instrument = instrument_in_set(account, set_index);
  int unsigned client = fresh_client();
  int unsigned version;
  string what = $sformatf("own entries of the freed key at r + 9, set %0d", set_index);
  int unsigned probe;
  ptr_msg msg;
  ptr_expect item;
  $display("case: %s", what);
  cfg_free_instrument(env, instrument);
  foreach (others[k]) cfg_free_instrument(env, instrument_in_set(others[k], set_index));
  env.cycles(16);
  emptiable_slot(env, account, instrument, client, version);
  foreach (others[k]) begin
    msg = env.engine.mass_quote(others[k] % SessionCount, others[k]);
    msg.add_quote(instrument_in_set(others[k], set_index), 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
  settle(env);

  msg = env.engine.mass_quote(session, account);
  msg.add_quote(instrument, 880, 1000, 5, 5);
  msg.add_quote(instrument, 990, 1000, 5, 5);
  item = expect_msg(msg, OutNeutralized, ReasonNone);
  item.entry_reasons = '{ReasonCollar, 0};
  launch_at_offset(env, order_report(env, 2, account, client, instrument, 0, 2, 1000), msg,
                   9 - entry_beat(0));
  check_offset(env, msg, 9 - entry_beat(0));
  settle(env);
  finish_checks(env);
  check_free_outcome(env, account, instrument, slot_want(1'b1, 5, 5, 0, version_of(msg, 1), 1'b0,
                                                         FlightNotional), what);

  // The set is full, so the good entry was accepted in the key's own way: a fifth key is refused
  probe = instrument_in_set(FreeAcceptedAccount, set_index);
  cfg_free_instrument(env, probe);
  env.cycles(16);
  msg = env.engine.mass_quote(FreeAcceptedAccount % SessionCount, FreeAcceptedAccount);
  msg.add_quote(probe, 990, 1000, 1, 1);
  item = send_expect(env, msg, OutNeutralized, ReasonNone);
  item.entry_reasons = '{ReasonCapacity};
  settle(env);
  finish_checks(env);
  check_free_outcome(env, FreeAcceptedAccount, probe, slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0), {
                     what, ", a fifth key of the set"});
endtask

task automatic test_slot_free_own_key(ptr_env env);
  env.bring_up();
  slot_free_accounts(env);
  env.cycles(16);
  own_key_case(env, TakeoverSetBase);
  env.check_exposure();
endtask

// New keys that take another key's empty slot while the table still shows it

localparam int unsigned TakeOwnerAccount = 1;
localparam int unsigned TakeOtherAccount = 2;
localparam int unsigned TakeFencedAccount = 3;
localparam int unsigned TakeProbeAccounts[4] = '{5, 6, 7, 8};
localparam int unsigned TakeSetBase = 400;

// Quote notionals with multiplier 3: X is 1000 x 11 + 1008 x 12, Y is 1000 x 21 + 1008 x 22
localparam longint unsigned TakeXNotional = 69_288;
localparam longint unsigned TakeYNotional = 129_528;

// A bid fill of 5 on X returns 1000 x 5 x 3
localparam longint unsigned TakeXFilledNotional = TakeXNotional - 15_000;

typedef enum int {
  TakerCollar,
  TakerOrder,
  TakerFenced
} taker_e;

// A run with +TAKE_D=<d> keeps the cases of that distance alone, and +TAKE_KIND=<kind> those of
// one taker, to see each case fail on its own
function automatic bit take_selected(int d, string kind = "");
  int only;
  string only_kind;
  if ($value$plusargs("TAKE_D=%d", only) && d != only) return 1'b0;
  if (kind != "" && $value$plusargs("TAKE_KIND=%s", only_kind) && kind != only_kind) return 1'b0;
  return 1'b1;
endfunction

task automatic take_instrument(ptr_env env, int unsigned instrument);
  env.host.cfg_instr(instrument, 1000, 100, 3, 1000, 64'd1_000_000_000, 3, 1'b0);
endtask

task automatic take_accounts(ptr_env env);
  env.cfg_acct(TakeOwnerAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.cfg_acct(TakeOtherAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(TakeFencedAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  foreach (TakeProbeAccounts[k]) begin
    env.cfg_acct(TakeProbeAccounts[k], 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff,
                 ModeNeutralize);
  end
endtask

// Y and X of account 1 share a set in the small build when their ids differ in bit 11 only.
// In the large build the set takes all 14 bits of the id, so one account has one instrument a
// set.
function automatic int unsigned take_owner_instrument(int unsigned set_index);
  return instrument_in_set(TakeOwnerAccount, set_index);
endfunction

function automatic int unsigned take_twin_instrument(int unsigned set_index);
  return take_owner_instrument(set_index) ^ (1 << SlotSetBits);
endfunction

// Filler entries of account 1 go to the next set
function automatic int unsigned take_filler_instrument(int unsigned set_index);
  return instrument_in_set(TakeOwnerAccount, set_index + 1);
endfunction

task automatic take_set_instruments(ptr_env env, int unsigned set_index);
  take_instrument(env, take_owner_instrument(set_index));
  if (LaneCount == 1) take_instrument(env, take_twin_instrument(set_index));
  take_instrument(env, take_filler_instrument(set_index));
  take_instrument(env, instrument_in_set(TakeOtherAccount, set_index));
  take_instrument(env, instrument_in_set(TakeFencedAccount, set_index));
  foreach (TakeProbeAccounts[k]) take_instrument(env, instrument_in_set(TakeProbeAccounts[k],
                                                                        set_index));
endtask

function automatic peek_t take_x_live(int unsigned version);
  return slot_want(1'b1, 11, 12, 0, version, 1'b0, TakeXNotional);
endfunction

function automatic peek_t take_y_live(int unsigned version);
  return slot_want(1'b1, 21, 22, 0, version, 1'b0, TakeYNotional);
endfunction

function automatic peek_t take_empty(int position = 0);
  return slot_want(1'b1, 0, 0, position, 0, 1'b1, 0);
endfunction

function automatic peek_t take_none();
  return slot_want(1'b0, 0, 0, 0, 0, 1'b0, 0);
endfunction

// Step 1: a reject-mode drop leaves Y's slot in way 0 of an empty set with an empty quote
task automatic take_empty_owner(ptr_env env, int unsigned set_index);
  int unsigned instrument = take_owner_instrument(set_index);
  ptr_msg msg = env.engine.mass_quote(TakeOwnerAccount % SessionCount, TakeOwnerAccount);
  ptr_expect item;
  msg.add_quote(instrument, 1000, 1008, 2, 2);
  msg.add_quote(instrument, 5000, 5008, 2, 2);
  item = send_expect(env, msg, OutDropped, ReasonEntry);
  item.entry_reasons = '{0, ReasonCollar};

  // The drop fences account 1, so the next message waits for a quiet point
  settle(env);
endtask

task automatic take_check_empty_owner(ptr_env env, int unsigned set_index, string what);
  check_free_outcome(env, TakeOwnerAccount, take_owner_instrument(set_index), take_empty(), {
                     what, ", Y after the drop"});
endtask

task automatic take_owner_to_neutralize(ptr_env env);
  env.cfg_acct(TakeOwnerAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
endtask

// Room left in the set, seen at the ports: that many new keys of other accounts are accepted
// and one more is refused with CAPACITY. The probes are six beats apart, so no probe's way is
// held by the touch of the one before.
task automatic take_check_room(ptr_env env, int unsigned set_index, int room, string what,
                               int first = 0);
  for (int k = 0; k <= room; k++) begin
    int unsigned account = TakeProbeAccounts[first+k];
    ptr_msg msg = env.engine.mass_quote(account % SessionCount, account);
    ptr_expect item;
    msg.add_quote(instrument_in_set(account, set_index), 1000, 1008, 1, 1);
    msg.gap_before = 6;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    if (k < room) begin
      void'(expect_msg(msg, OutPass));
    end else begin
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = '{ReasonCapacity};
    end
  end
  settle(env);
  finish_checks(env);
  $display("%s: room for %0d new keys in set %0d", what, room, set_index);
endtask

// Live quotes of three other accounts fill the set but for the way Y's empty slot will take
task automatic take_fill_set(ptr_env env, int unsigned set_index);
  for (int k = 0; k < 3; k++) begin
    int unsigned account = TakeProbeAccounts[k];
    ptr_msg msg = env.engine.mass_quote(account % SessionCount, account);
    msg.add_quote(instrument_in_set(account, set_index), 1000, 1008, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
endtask

// Beats of a message went in back to back
task automatic take_check_solid(ptr_env env, ptr_msg msg, string what);
  env.check(msg.last_edge - msg.first_edge == longint'(msg.beat_count() - 1), $sformatf(
            "%s: %0d beats accepted from edge %0d to %0d", what, msg.beat_count(),
            msg.first_edge, msg.last_edge));
endtask

// Bid fill of 5 on X's quote
task automatic take_fill_x(ptr_env env, int unsigned account, int unsigned instrument,
                           int unsigned version);
  longint taken;
  report_now(env, quote_report(env, 2, account, instrument, 0, 5, 1000, version), taken);
  settle(env);
endtask

// Step 3 of the same account: X at t, fillers, Y at t + d, in one neutralize-mode mass quote
task automatic stale_row_case(ptr_env env, int unsigned set_index, int d);
  int unsigned session = TakeOwnerAccount % SessionCount;
  int unsigned x = take_twin_instrument(set_index);
  int unsigned y = take_owner_instrument(set_index);
  int unsigned filler = take_filler_instrument(set_index);
  string what = $sformatf("X of account 1 at t, Y at t + %0d", d);
  ptr_msg msg;
  $display("case: %s", what);

  msg = env.engine.mass_quote(session, TakeOwnerAccount);
  msg.add_quote(x, 1000, 1008, 11, 12);
  for (int j = 1; j < d; j++) msg.add_quote(filler, 1000, 1008, 1, 1);
  msg.add_quote(y, 1000, 1008, 21, 22);
  msg.gap_before = 0;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
  void'(expect_msg(msg, OutPass));
  env.engine.wait_accepted(msg, msg.beat_count());
  take_check_solid(env, msg, what);
  settle(env);
  finish_checks(env);

  check_free_outcome(env, TakeOwnerAccount, x, take_x_live(version_of(msg, 0)), {what, ", X"});
  check_free_outcome(env, TakeOwnerAccount, y, take_y_live(version_of(msg, d)), {what, ", Y"});

  take_fill_x(env, TakeOwnerAccount, x, version_of(msg, 0));
  check_free_outcome(env, TakeOwnerAccount, x, slot_want(
                     1'b1, 6, 12, 5, version_of(msg, 0), 1'b0, TakeXFilledNotional), {
                     what, ", X after a fill"});
  check_free_outcome(env, TakeOwnerAccount, y, take_y_live(version_of(msg, d)), {
                     what, ", Y after X's fill"});
  take_check_room(env, set_index, 2, what);
endtask

task automatic test_slot_take_stale_row(ptr_env env);
  need_build(1'b0);
  env.bring_up();
  take_accounts(env);
  for (int d = 1; d <= 5; d++) take_set_instruments(env, TakeSetBase + 2 * d);
  env.cycles(16);

  for (int d = 1; d <= 5; d++) take_empty_owner(env, TakeSetBase + 2 * d);
  settle(env);
  finish_checks(env);
  for (int d = 1; d <= 5; d++) take_check_empty_owner(env, TakeSetBase + 2 * d, $sformatf(
                                                      "set %0d", TakeSetBase + 2 * d));

  take_owner_to_neutralize(env);
  for (int d = 1; d <= 5; d++) begin
    if (take_selected(d)) stale_row_case(env, TakeSetBase + 2 * d, d);
  end
  env.check_exposure();
endtask

// X of account 2 is the last entry of its message at t and Y of account 1 the last entry of
// the next message at t + d
task automatic other_account_case(ptr_env env, int unsigned set_index, int d);
  int unsigned x = instrument_in_set(TakeOtherAccount, set_index);
  int unsigned y = take_owner_instrument(set_index);
  string what = $sformatf("X of account 2 at t, Y of account 1 at t + %0d", d);
  ptr_msg first;
  ptr_msg second;
  $display("case: %s", what);

  first = env.engine.mass_quote(TakeOtherAccount % SessionCount, TakeOtherAccount);
  first.add_quote(x, 1000, 1008, 11, 12);
  first.gap_before = 0;
  first.gap_inside = 0;
  env.engine.send(first, 1);
  void'(expect_msg(first, OutPass));
  second = env.engine.mass_quote(TakeOwnerAccount % SessionCount, TakeOwnerAccount);
  second.add_quote(y, 1000, 1008, 21, 22);
  second.gap_before = d - second.beat_count();
  second.gap_inside = 0;
  env.engine.send(second, 1);
  void'(expect_msg(second, OutPass));
  env.engine.wait_accepted(second, second.beat_count());
  env.check(second.last_edge - first.last_edge == d, $sformatf(
            "%s: Y's entry at t + %0d", what, second.last_edge - first.last_edge));
  settle(env);
  finish_checks(env);

  check_free_outcome(env, TakeOtherAccount, x, take_x_live(version_of(first, 0)), {what, ", X"});
  check_free_outcome(env, TakeOwnerAccount, y, take_y_live(version_of(second, 0)), {what, ", Y"});

  take_fill_x(env, TakeOtherAccount, x, version_of(first, 0));
  check_free_outcome(env, TakeOtherAccount, x, slot_want(
                     1'b1, 6, 12, 5, version_of(first, 0), 1'b0, TakeXFilledNotional), {
                     what, ", X after a fill"});
  check_free_outcome(env, TakeOwnerAccount, y, take_y_live(version_of(second, 0)), {
                     what, ", Y after X's fill"});
  take_check_room(env, set_index, 2, what);
endtask

// The small build needs a beat for Y's header, so Y follows X's message by two beats or more
task automatic test_slot_take_other_account(ptr_env env);
  int first_d = (LaneCount > 1) ? 1 : 2;
  env.bring_up();
  take_accounts(env);
  for (int d = first_d; d <= 4; d++) take_set_instruments(env, TakeSetBase + 2 * d);
  env.cycles(16);

  for (int d = first_d; d <= 4; d++) take_empty_owner(env, TakeSetBase + 2 * d);
  settle(env);
  finish_checks(env);
  for (int d = first_d; d <= 4; d++) take_check_empty_owner(env, TakeSetBase + 2 * d, $sformatf(
                                                            "set %0d", TakeSetBase + 2 * d));

  take_owner_to_neutralize(env);
  for (int d = first_d; d <= 4; d++) begin
    if (take_selected(d)) other_account_case(env, TakeSetBase + 2 * d, d);
  end
  env.check_exposure();
endtask

function automatic int unsigned taker_account(taker_e kind);
  return (kind == TakerFenced) ? TakeFencedAccount : TakeOtherAccount;
endfunction

// X's entry, which writes no slot, as the last entry of its message. A fenced one is queued
// behind the reject-mode drop that fences it.
function automatic ptr_msg taker_msg(ptr_env env, taker_e kind, int unsigned instrument);
  int unsigned account = taker_account(kind);
  int unsigned session = account % SessionCount;
  ptr_msg msg;
  ptr_expect item;
  case (kind)
    TakerCollar: begin
      msg = env.engine.mass_quote(session, account);
      msg.add_quote(instrument, 5000, 5008, 11, 12);
      item = expect_msg(msg, OutNeutralized, ReasonNone);
      item.entry_reasons = '{ReasonCollar};
    end
    TakerOrder: begin
      msg = env.engine.new_order(session, account, fresh_client(), instrument, 1000, 1500, 0);
      item = expect_msg(msg, OutDropped, ReasonNone);
      item.entry_reasons = '{ReasonQuantity};
    end
    default: msg = flight_msg(env, FlightFenced, account, instrument);
  endcase
  return msg;
endfunction

// Y's retry at a quiet point, which finds way 0 free, and then the set is full
task automatic take_retry_owner(ptr_env env, int unsigned set_index, bit retry, string what);
  int unsigned y = take_owner_instrument(set_index);
  ptr_msg msg;
  if (retry) begin
    msg = env.engine.mass_quote(TakeOwnerAccount % SessionCount, TakeOwnerAccount);
    msg.add_quote(y, 1000, 1008, 21, 22);
    void'(send_expect(env, msg, OutPass));
    settle(env);
    finish_checks(env);
    check_free_outcome(env, TakeOwnerAccount, y, take_y_live(version_of(msg, 0)), {
                       what, ", Y again at a quiet point"});
  end
  take_check_room(env, set_index, 0, what, 3);
endtask

// Y's entry at t + d in a set whose other three ways hold live quotes. X at t writes no slot,
// and Y's empty slot is gone, so Y has no slot. Up to d = 4 the only way left is the one X
// touched, and Y is rejected with CAPACITY. At d = 5 Y takes that way.
function automatic ptr_expect take_expect_owner(ptr_msg msg, int d, int index);
  ptr_expect item;
  if (d >= 5) return expect_msg(msg, OutPass);
  item = expect_msg(msg, OutNeutralized, ReasonNone);
  for (int j = 0; j <= index; j++) item.entry_reasons.push_back((j == index) ? ReasonCapacity : 0);
  return item;
endfunction

task automatic no_write_case(ptr_env env, taker_e kind, int unsigned set_index, int d);
  int unsigned account = taker_account(kind);
  int unsigned x = instrument_in_set(account, set_index);
  int unsigned y = take_owner_instrument(set_index);
  string what = $sformatf("%s X of account %0d at t, Y of account 1 at t + %0d", kind.name(),
                          account, d);
  ptr_msg first;
  ptr_msg second;
  $display("case: %s", what);

  first = taker_msg(env, kind, x);
  first.gap_before = 0;
  first.gap_inside = 0;
  env.engine.send(first, 1);
  second = env.engine.mass_quote(TakeOwnerAccount % SessionCount, TakeOwnerAccount);
  second.add_quote(y, 1000, 1008, 21, 22);
  second.gap_before = d - second.beat_count();
  second.gap_inside = 0;
  env.engine.send(second, 1);
  void'(take_expect_owner(second, d, 0));
  env.engine.wait_accepted(second, second.beat_count());
  env.check(second.last_edge - first.last_edge == d, $sformatf(
            "%s: Y's entry at t + %0d", what, second.last_edge - first.last_edge));
  settle(env);
  finish_checks(env);

  check_free_outcome(env, account, x, take_none(), {what, ", X"});
  check_free_outcome(env, TakeOwnerAccount, y, (d >= 5) ? take_y_live(version_of(second, 0)) :
                     take_none(), {what, ", Y"});
  take_retry_owner(env, set_index, d < 5, what);
endtask

// In the small build X and Y of account 1 also meet one beat apart, X's collar reject first
task automatic no_write_same_message_case(ptr_env env, int unsigned set_index);
  int unsigned x = take_twin_instrument(set_index);
  int unsigned y = take_owner_instrument(set_index);
  string what = "collar reject of X of account 1 at t, Y at t + 1 in the same message";
  ptr_msg msg;
  ptr_expect item;
  $display("case: %s", what);

  msg = env.engine.mass_quote(TakeOwnerAccount % SessionCount, TakeOwnerAccount);
  msg.add_quote(x, 5000, 5008, 11, 12);
  msg.add_quote(y, 1000, 1008, 21, 22);
  msg.gap_before = 0;
  msg.gap_inside = 0;
  env.engine.send(msg, 1);
  item = take_expect_owner(msg, 1, 1);
  item.entry_reasons[0] = ReasonCollar;
  env.engine.wait_accepted(msg, msg.beat_count());
  take_check_solid(env, msg, what);
  settle(env);
  finish_checks(env);

  check_free_outcome(env, TakeOwnerAccount, x, take_none(), {what, ", X"});
  check_free_outcome(env, TakeOwnerAccount, y, take_none(), {what, ", Y"});
  take_retry_owner(env, set_index, 1'b1, what);
endtask

task automatic test_slot_take_no_write(ptr_env env);
  taker_e kinds[3] = '{TakerCollar, TakerOrder, TakerFenced};
  int unsigned set_index = TakeSetBase;
  int first_d = (LaneCount > 1) ? 1 : 2;
  int sets = 3 * 5 + 1;
  env.bring_up();
  take_accounts(env);
  for (int k = 0; k < sets; k++) take_set_instruments(env, TakeSetBase + 2 * k);
  env.cycles(16);

  for (int k = 0; k < sets; k++) take_fill_set(env, TakeSetBase + 2 * k);
  settle(env);
  finish_checks(env);
  for (int k = 0; k < sets; k++) take_empty_owner(env, TakeSetBase + 2 * k);
  finish_checks(env);
  for (int k = 0; k < sets; k++) take_check_empty_owner(env, TakeSetBase + 2 * k, $sformatf(
                                                        "set %0d", TakeSetBase + 2 * k));

  take_owner_to_neutralize(env);
  if (LaneCount == 1 && take_selected(1, "TakerCollar")) no_write_same_message_case(env, set_index);
  set_index += 2;
  foreach (kinds[k]) begin
    for (int d = first_d; d <= 5; d++) begin
      if (take_selected(d, kinds[k].name())) no_write_case(env, kinds[k], set_index, d);
      set_index += 2;
    end
  end
  env.check_exposure();
endtask

// Inside one reject-mode mass quote of account 1: X at t, Y at t + d, a fill of 7 on Y while
// the message is undecided, and a collar reject at the end. After the take-back X and Y keep
// their keys with an empty quote, and Y keeps its position.
task automatic restore_case(ptr_env env, int unsigned set_index, int d);
  int unsigned session = TakeOwnerAccount % SessionCount;
  int unsigned x = take_twin_instrument(set_index);
  int unsigned y = take_owner_instrument(set_index);
  int unsigned filler = take_filler_instrument(set_index);
  string what = $sformatf("reject-mode X of account 1 at t, Y at t + %0d, taken back", d);
  int offset;
  ptr_msg msg;
  ptr_expect item;
  longint taken;
  $display("case: %s", what);

  // The fill's version names Y's entry, so the sequence is fixed before the message is queued
  msg = env.engine.mass_quote(session, TakeOwnerAccount);
  msg.seq_fixed = 1'b1;
  msg.seq_num = env.engine.next_sequence.exists(session) ? env.engine.next_sequence[session] : 1;
  msg.add_quote(x, 1000, 1008, 11, 12);
  for (int j = 1; j < d; j++) msg.add_quote(filler, 1000, 1008, 1, 1);
  msg.add_quote(y, 1000, 1008, 21, 22);
  repeat (10) msg.add_quote(filler, 1000, 1008, 1, 1);
  msg.add_quote(filler, 5000, 5008, 1, 1);
  item = expect_msg(msg, OutDropped, ReasonEntry);
  for (int j = 0; j < msg.entries.size(); j++) begin
    item.entry_reasons.push_back((j == msg.entries.size() - 1) ? ReasonCollar : 0);
  end

  // The fill's last beat comes one edge after Y's beat, so Y's slot is found and its quote was
  // written by the message, which is still open six edges on
  offset = -(entry_beat(d) + 1);
  launch_at_offset(env, quote_report(env, 2, TakeOwnerAccount, y, 0, 7, 1000, version_of(msg, d)),
                   msg, offset);
  check_offset(env, msg, offset);
  env.engine.wait_accepted(msg, msg.beat_count());
  take_check_solid(env, msg, what);
  settle(env);
  finish_checks(env);

  check_free_outcome(env, TakeOwnerAccount, x, take_empty(), {what, ", X"});
  check_free_outcome(env, TakeOwnerAccount, y, take_empty(7), {what, ", Y"});

  // A fill on X moves its position, so the room check does not take X's empty slot
  report_now(env, quote_report(env, 2, TakeOwnerAccount, x, 0, 3, 1000, version_of(msg, 0)),
             taken);
  settle(env);
  check_free_outcome(env, TakeOwnerAccount, x, take_empty(3), {what, ", X after a fill"});
  take_check_room(env, set_index, 2, what);
endtask

task automatic test_slot_take_restore(ptr_env env);
  need_build(1'b0);
  env.bring_up();
  take_accounts(env);
  for (int d = 1; d <= 4; d++) take_set_instruments(env, TakeSetBase + 2 * d);
  env.cycles(16);

  for (int d = 1; d <= 4; d++) take_empty_owner(env, TakeSetBase + 2 * d);
  settle(env);
  finish_checks(env);
  for (int d = 1; d <= 4; d++) take_check_empty_owner(env, TakeSetBase + 2 * d, $sformatf(
                                                      "set %0d", TakeSetBase + 2 * d));

  for (int d = 1; d <= 4; d++) begin
    if (!take_selected(d)) continue;
    restore_case(env, TakeSetBase + 2 * d, d);

    // The drop fences account 1 and its restore must end before the next message
    env.cycles(64);
  end
  env.check_exposure();
endtask

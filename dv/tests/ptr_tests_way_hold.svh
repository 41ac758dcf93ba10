// Ways a freed key's own entries find around the report that freed its slot

// Where the freed key X sits in its set, and what else the set holds
typedef enum int {
  WaysFull,
  WaysFreeAbove,
  WaysFreeBelow
} ways_e;

// X's first entry, which writes nothing once X has no slot
typedef enum int {
  FirstNone,
  FirstNeutralized,
  FirstRejectedOrder
} first_e;

localparam int unsigned OwnWayBelowAccount = 52;
localparam int unsigned OwnWaySetBase = 1400;
localparam int unsigned OwnWayFiller = 3;

// From "Free slots" and the report's free: X's own entries at r + 9 and r + 10 find X's old
// way, and any later entry of X finds the way an entry of X touched in the four beats before.
// Otherwise X takes the lowest free way, so its second entry always has a way. The new key Y
// then finds a way with no slot exactly when the layout had one beside X.
function automatic bit own_way_new_key_passes(ways_e layout);
  return layout != WaysFull;
endfunction

// Beat of a message that carries entry j, as counted from its first beat
function automatic int own_way_beat(int j);
  return (j + 1) / LaneCount;
endfunction

// Entry index of X's second entry in a message whose entry 0 is X's first, gap beats later
function automatic int own_way_second_index(int gap);
  return LaneCount * (own_way_beat(0) + gap) - 1;
endfunction

// The set: X's emptiable slot and live quotes of other accounts, with the free way below X
// made by an order slot that an order cancel frees
task automatic own_way_layout(ptr_env env, ways_e layout, int unsigned set_index,
                              int unsigned x_account, int unsigned x_instrument,
                              int unsigned client, output int unsigned version);
  int unsigned others[3] = '{FreeNeutralAccount, FreeFramingAccount, FreeKilledAccount};
  int unsigned below_instrument = instrument_in_set(OwnWayBelowAccount, set_index);
  int unsigned below_client = fresh_client();
  int live = (layout == WaysFull) ? 3 : 2;
  longint taken;
  foreach (others[k]) cfg_free_instrument(env, instrument_in_set(others[k], set_index));
  cfg_free_instrument(env, x_instrument);
  cfg_free_instrument(env, instrument_in_set(FreeOtherAccount, set_index));
  cfg_free_instrument(env, below_instrument);
  env.cycles(16);

  if (layout == WaysFreeBelow) begin
    void'(send_expect(
        env,
        env.engine.new_order(
            OwnWayBelowAccount % SessionCount,
            OwnWayBelowAccount,
            below_client,
            below_instrument,
            1000,
            1,
            0
        ),
        OutPass
    ));
    settle(env);
  end
  emptiable_slot(env, x_account, x_instrument, client, version);
  for (int k = 0; k < live; k++) begin
    ptr_msg msg = env.engine.mass_quote(others[k] % SessionCount, others[k]);
    msg.add_quote(instrument_in_set(others[k], set_index), 990, 1000, 1, 1);
    void'(send_expect(env, msg, OutPass));
  end
  settle(env);
  if (layout == WaysFreeBelow) begin
    report_now(env, order_report(
               env, 3, OwnWayBelowAccount, below_client, below_instrument, 0, 0, 1000), taken);
    settle(env);
    check_free_outcome(env, OwnWayBelowAccount, below_instrument, slot_want(
                       1'b0, 0, 0, 0, 0, 1'b0, 0), "the way below X freed");
  end
endtask

// Messages sent from the report's edge: each names the beat of one of its entries and the edge,
// counted from r, at which that beat should be taken. 0 when the beats cannot be placed.
function automatic bit own_way_gaps(ptr_msg msgs[$], int marks[$], int targets[$]);
  for (int i = 1; i < msgs.size(); i++) begin
    int first = targets[i] - marks[i];
    int previous_last = targets[i-1] - marks[i-1] + msgs[i-1].beat_count() - 1;
    if (first - previous_last - 1 < 0) return 1'b0;
    msgs[i].gap_before = first - previous_last - 1;
    msgs[i].gap_inside = 0;
  end
  return 1'b1;
endfunction

// Whether the messages of a case fit at their edges. In the small build an order takes two beats,
// so a rejected order and X's quote cannot have their entries one edge apart.
function automatic bit own_way_placeable(first_e first, int first_at, int second_at);
  return !(first == FirstRejectedOrder && LaneCount == 1 && second_at == first_at + 1);
endfunction

// An order fill at r empties X's slot. X's first entry of a kind at r + first_at, its accepted
// quote at r + second_at and the new key Y's quote at r + new_at. ran is clear when the beats
// cannot be placed and nothing was sent.
task automatic own_way_case(ptr_env env, ways_e layout, first_e first, int first_at, int second_at,
                            int new_at, int unsigned set_index, output bit ran);
  int unsigned x_account = FreeAcceptedAccount;
  int unsigned x_session = x_account % SessionCount;
  int unsigned y_account = FreeOtherAccount;
  int unsigned x_instrument = instrument_in_set(x_account, set_index);
  int unsigned y_instrument = instrument_in_set(y_account, set_index);
  int unsigned client = fresh_client();
  int unsigned version;
  int second_index = 0;
  bit y_passes = own_way_new_key_passes(layout);
  longint r;
  string what = (first == FirstNone) ? $sformatf(
      "%s, X at r + %0d, new key at r + %0d", layout.name(), second_at, new_at
  ) : $sformatf(
      "%s, %s X at r + %0d, X at r + %0d, new key at r + %0d",
      layout.name(),
      first.name(),
      first_at,
      second_at,
      new_at
  );
  ptr_msg msgs[$];
  int marks[$];
  int targets[$];
  ptr_msg x_msg;
  ptr_msg y_msg;
  ptr_expect item;
  ran = 1'b0;

  // X's entries: one mass quote for a neutralized first entry, else a message each
  case (first)
    FirstNeutralized: begin
      x_msg = env.engine.mass_quote(x_session, x_account);
      second_index = own_way_second_index(second_at - first_at);
      x_msg.add_quote(x_instrument, 880, 1000, 5, 5);
      while (x_msg.entries.size() < second_index) x_msg.add_quote(OwnWayFiller, 990, 1000, 1, 1);
      x_msg.add_quote(x_instrument, 990, 1000, 5, 5);
      msgs.push_back(x_msg);
      marks.push_back(own_way_beat(0));
      targets.push_back(first_at);
    end
    FirstRejectedOrder: begin
      ptr_msg order = env.engine.new_order(
          x_session, x_account, fresh_client(), x_instrument, 1000, 1500, 0
      );
      msgs.push_back(order);
      marks.push_back(own_way_beat(0));
      targets.push_back(first_at);
    end
    default: ;
  endcase
  if (first != FirstNeutralized) begin
    x_msg = env.engine.mass_quote(x_session, x_account);
    x_msg.add_quote(x_instrument, 990, 1000, 5, 5);
    msgs.push_back(x_msg);
    marks.push_back(own_way_beat(0));
    targets.push_back(second_at);
  end
  y_msg = env.engine.mass_quote(y_account % SessionCount, y_account);
  y_msg.add_quote(y_instrument, 990, 1000, 1, 1);
  msgs.push_back(y_msg);
  marks.push_back(own_way_beat(0));
  targets.push_back(new_at);
  if (!own_way_gaps(msgs, marks, targets)) begin
    $display("case not placed in this build: %s", what);
    return;
  end
  ran = 1'b1;

  $display("case: %s", what);
  own_way_layout(env, layout, set_index, x_account, x_instrument, client, version);

  // Expected verdicts
  if (first == FirstNeutralized) begin
    item = expect_msg(x_msg, OutNeutralized, ReasonNone);
    item.entry_reasons.push_back(ReasonCollar);
    while (item.entry_reasons.size() <= second_index) item.entry_reasons.push_back(0);
  end else begin
    if (first == FirstRejectedOrder) begin
      item = expect_msg(msgs[0], OutDropped, ReasonNone);
      item.entry_reasons = '{ReasonQuantity};
    end
    void'(expect_msg(x_msg, OutPass));
  end
  item = expect_msg(y_msg, y_passes ? OutPass : OutNeutralized, y_passes ? -1 : int'(ReasonNone));
  item.entry_reasons.push_back(y_passes ? 0 : ReasonCapacity);

  // The report and the messages from one edge
  launch_at_offset(env, order_report(env, 2, x_account, client, x_instrument, 0, 2, 1000), msgs[0],
                   targets[0] - marks[0]);
  for (int i = 1; i < msgs.size(); i++) env.engine.send(msgs[i], 1);
  env.engine.wait_accepted(y_msg, y_msg.beat_count());
  while (!env.exchange.idle()) @(posedge env.ctrl.clk);
  r = env.exchange.taken_edges[$];
  foreach (msgs[i]) begin
    env.check(msgs[i].first_edge + marks[i] - r == targets[i], $sformatf(
              "%s: message %0d's beat at r + %0d, wanted r + %0d",
              what,
              i,
              msgs[i].first_edge + marks[i] - r,
              targets[i]
              ));
  end

  // X's accepted quote is the last entry of its message, also behind a neutralized first entry
  env.check(
      x_msg.last_edge - r == second_at, $sformatf(
      "%s: X's accepted quote at r + %0d, wanted r + %0d", what, x_msg.last_edge - r, second_at));
  settle(env);
  finish_checks(env);

  // X holds its second entry's quote, and Y its own when it found a way
  check_free_outcome(env, x_account, x_instrument, slot_want(
                     1'b1, 5, 5, 0, version_of(x_msg, second_index), 1'b0, FlightNotional), {
                     what, ", X"});
  check_free_outcome(env, y_account, y_instrument, y_passes ? slot_want(
                     1'b1, 1, 1, 0, version_of(y_msg, 0), 1'b0, 1990) : slot_want(
                     1'b0, 0, 0, 0, 0, 1'b0, 0), {what, ", new key"});
endtask

// An order fill frees X's slot, X's own entries follow at r + 8 to r + 11, the first writing
// nothing, and a new key of the set comes behind them. Each case has a set of its own, and each
// layout a test of its own, because every quiet point peeks every slot the accounts hold.
task automatic own_way_cases(ptr_env env, ways_e layout, int unsigned set_index);
  int spacing = (LaneCount > 1) ? 1 : 2;
  int ran_count = 0;
  bit ran;
  env.bring_up();
  slot_free_accounts(env);
  env.cfg_acct(OwnWayBelowAccount, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cycles(16);
  for (int second_at = 9; second_at <= 11; second_at++) begin
    for (int later = 0; later <= 2; later += 2) begin
      own_way_case(env, layout, FirstNone, 0, second_at, second_at + spacing + later, set_index++,
                   ran);
      env.check(ran, $sformatf("X at r + %0d with no first entry was not placed", second_at));
      ran_count += ran;
    end
  end
  for (int first_at = 8; first_at <= 10; first_at++) begin
    for (int second_at = first_at + 1; second_at <= 11; second_at++) begin
      for (int later = 0; later <= 2; later += 2) begin
        own_way_case(env, layout, FirstNeutralized, first_at, second_at,
                     second_at + spacing + later, set_index++, ran);
        env.check(ran, $sformatf(
                  "a neutralized X at r + %0d and X at r + %0d were not placed", first_at, second_at
                  ));
        ran_count += ran;
        own_way_case(env, layout, FirstRejectedOrder, first_at, second_at,
                     second_at + spacing + later, set_index++, ran);
        env.check(ran == own_way_placeable(FirstRejectedOrder, first_at, second_at), $sformatf(
                  "a rejected order of X at r + %0d and X at r + %0d: placed %0b",
                  first_at,
                  second_at,
                  ran
                  ));
        ran_count += ran;
      end
    end
  end
  $display("%s: %0d cases run", layout.name(), ran_count);
  env.check_exposure();
endtask

task automatic test_slot_free_own_way_full(ptr_env env);
  own_way_cases(env, WaysFull, OwnWaySetBase);
endtask

task automatic test_slot_free_own_way_free_above(ptr_env env);
  own_way_cases(env, WaysFreeAbove, OwnWaySetBase + 50);
endtask

task automatic test_slot_free_own_way_free_below(ptr_env env);
  own_way_cases(env, WaysFreeBelow, OwnWaySetBase + 100);
endtask

// Model state, construction, reset and table access
virtual class ptr_model_state;

  // Predictions
  exp_beat_t egress_q[$];
  exp_beat_t notice_q[$];
  exp_audit_t exp_audit_q[$];
  ptr_model_audit audit;

  // Tables
  instrument_t instruments[int];
  account_t accounts[int];
  slot_t slots[longint];
  order_t orders[longint];
  bucket_t session_message_buckets[int];
  bucket_t session_entry_buckets[int];
  bucket_t account_message_buckets[int];
  bucket_t account_entry_buckets[int];

  // Slots in use per quote-slot set, and freed ways not yet free for a new key
  longint slot_created_at[longint];
  longint way_owner[int];
  int slot_way[longint];
  int way_choice[longint];
  longint touch_edge[int];
  int touch_lanes[int];
  longint touch_prior[int];
  longint touch_key[int];
  longint touch_prior_key[int];
  longint set_reports[int][$];
  freed_way_t freed_ways[$];

  // Reports waiting for their edge, and the edges of quote entries that touched each slot
  pending_report_t pending_reports[$];
  longint touch_edges[longint][$];

  // Take-backs from their decision until their last restore write, and the restore hold
  ptr_model_takeback takebacks[$];
  bit restore_hold_at[longint];
  int list_count_at[longint];
  restore_write_t restore_writes_at[longint][$];
  longint row_count;
  longint quote_end_edges[$];
  quote_message_t quote_messages[$];

  // Judging runs this many edges behind the ports, so that a replace sees the reports that come
  // up to two edges after its order entry
  localparam longint JudgeLag = 3;
  longint stepped_edge;
  ingress_beat_t ingress_buffer[$];
  bit ready_at[longint];
  update_t scheduled_updates[longint];
  ptr_model_framer framer;

  // Holds of ingress ready worked out per cycle, certain and possible
  ptr_model_order_banks order_banks;
  ptr_model_instrument_store instrument_store;

  // Market-data table, the maximum age seen by new messages, and the peek: its W handshake, the
  // edge its read ends (-1 until the lane reads decide it), the instrument it reads, and the
  // results before and after it loads them. Lane 0 reads in the cycles that end at the edges kept
  // here, known through md_lanes_known.
  ptr_model_md md;
  longint md_max_age;
  bit [31:0] reg_md_peek_instrument;
  bit md_peek_active;
  longint md_peek_w;
  longint md_peek_x;
  longint md_peek_next;
  bit [31:0] md_peek_instrument;
  md_peek_view_t md_peek_current;
  md_peek_view_t md_peek_previous;
  bit md_lane0_read[longint];
  longint md_lanes_known;
  int md_peeks;

  bit hold_certain_at[longint];
  bit hold_possible_at[longint];
  string hold_reason_at[longint];
  // Beats held in the egress path after held_edge, and the changes at later edges
  longint held_delta[longint];
  longint held_count;
  longint held_edge;

  // Quote-slot write pool, and the slot writes of the beat being judged
  ptr_model_pool pool;
  longint pool_inexact_until;
  bit pool_held_at[longint];
  longint order_edges[$];
  flight_order_t flight_orders[$];
  bit collect_writes;
  pool_write_t beat_write_list[$];

  // Peek: the last start, whether it was taken, the edge its lookup reads the report copy, the
  // read that first saw busy clear, the first edge that something moved after the start, and
  // the result registers as the lookup finds them at a quiet point
  bit [31:0] reg_peek_account;
  bit [31:0] reg_peek_instrument;
  longint peek_start_edge;
  bit peek_exact;
  longint peek_clear_edge;
  longint peek_read_edge;
  longint peek_clear_read;
  bit [31:0] peek_result[int];

  // Peek views at every judged step: after the step, and before and after its reports. Steps
  // with a take-back waiting or an update leave a peek's result free.
  peek_view_t peek_after_step[longint];
  peek_view_t peek_before_reports[longint];
  peek_view_t peek_after_reports[longint];
  bit peek_free_step[longint];
  bit peek_result_made;
  bit peek_quiet;
  bit [47:0] peek_key;

  // Headroom values a peek may read, in the order the reports near its read are taken in
  bit [63:0] peek_rooms[$];
  int peek_rooms_seen[int];
  int peeks_exact;
  int peeks_free;

  // Reads of counted registers, judged once every event that may move them is known
  typedef struct {
    longint taken;
    bit [11:0] addr;
    bit returned;
    bit [31:0] data;
    bit [1:0] resp;
  } late_read_t;
  late_read_t late_reads[$];
  int read_errors;
  bit [LagSpan:0] lags_seen[CounterCount + 1];
  bit lags_read[CounterCount + 1];
  int reads_exact;
  int reads_cut;

  // Sequence state per session
  bit sequence_known[SessionCount];
  bit [31:0] sequence_expected[SessionCount];

  // Register file as written
  bit [31:0] reg_control;
  bit [31:0] reg_session_enable;
  bit [31:0] reg_watchdog_period;
  bit [31:0] reg_kill_query;
  bit [31:0] reg_tick_threshold[4];
  bit [31:0] reg_tick_shift[4];
  bit [31:0] reg_stage_index;
  bit [31:0] reg_stage_data[8];
  bit [31:0] reg_audit_control;
  bit [31:0] reg_audit_base_low;
  bit [31:0] reg_audit_base_high;
  bit [31:0] reg_audit_size;
  bit [31:0] reg_audit_tail;

  // Previous value and write edge per address, for a read in the write cycle
  bit [31:0] reg_previous[int];
  longint reg_write_edge[int];

  // Direct registers as seen by messages
  bit [31:0] eff_control;
  bit [31:0] eff_session_enable;
  bit [31:0] eff_tick_threshold[4];
  bit [31:0] eff_tick_shift[4];
  direct_t direct_q[$];

  // Update queue
  update_t update_q[$];
  int update_level_edge;
  longint updates_applied;

  // Kill state, current and as seen by new messages
  ptr_model_kill_state kill_now;
  ptr_model_kill_state kill_seen;

  // Kill fields of the registers, which follow each change one edge later, and the update queue
  // level and count as they stood after the edge before the one being ticked
  ptr_model_kill_state kill_read;
  kill_event_t kill_read_q[$];
  longint held_edge_of;
  int level_held;
  longint applied_held;
  kill_event_t kill_pending_q[$];
  kill_event_t kill_abort_q[$];
  longint kill_abort_edge;
  kill_event_t kill_join_q[$];
  kill_event_t framer_abort_q[$];
  session_enable_t session_enable_log[$];

  // Mass cancels waiting: sessions of the all-scope and session kills, and accounts, injected in
  // groups that alternate when both kinds wait, the accounts round-robin
  bit cancel_session[SessionCount];
  bit cancel_account[int];
  int group_sessions[$];
  bit [15:0] group_account;
  bit last_group_account;
  int last_account_served;
  bit cancel_waiting_after[longint];
  longint kill_change_edge;
  bit kill_pin_known;
  bit pin_history[2];
  longint watchdog_start;
  bit discard_to_last;

  // Fence per account
  longint fence_after[int];
  longint fence_until[int];

  // Counters, with the edge at which each event moves its register
  longint counters[CounterCount];
  longint count_edges[CounterCount][$];
  longint count_folded[CounterCount];

  // Ingress and report framing
  ptr_model_message current;
  int message_number;
  bit [127:0] report_first;
  int report_state;
  longint last_report_edge;
  longint last_ingress_edge;

  // Bookkeeping: the last edge seen at the ports, and the edge being judged
  longint input_edge;
  longint now;
  longint last_activity;
  bit init_seen;
  longint init_edge;
  longint unsigned tod_at[longint];
  int unpredictable;
  int reset_calls;
  bit reset_flag;
  longint last_reset_edge;
  bit verbose;

  function new();
    verbose = $test$plusargs("MODEL_VERBOSE");
    read_errors = 0;
    foreach (lags_seen[c]) begin
      lags_seen[c] = '1;
      lags_read[c] = 1'b0;
    end
    reads_exact = 0;
    peeks_exact = 0;
    peek_rooms_seen.delete();
    peeks_free = 0;
    reads_cut = 0;
    reset();
    reset_calls = 0;
    reset_flag = 1'b0;
    last_reset_edge = -1;
  endfunction

  pure virtual function void end_reads(string moment);

  function void reset();
    if (late_reads.size() != 0) end_reads("reset");
    reset_calls++;
    reset_flag = 1'b1;
    egress_q.delete();
    notice_q.delete();
    exp_audit_q.delete();
    if (audit == null) audit = new();
    audit.clear();
    instruments.delete();
    accounts.delete();
    slots.delete();
    slot_created_at.delete();
    way_owner.delete();
    slot_way.delete();
    way_choice.delete();
    touch_edge.delete();
    touch_lanes.delete();
    touch_prior.delete();
    touch_key.delete();
    touch_prior_key.delete();
    set_reports.delete();
    freed_ways.delete();
    if (pool == null) pool = new();
    pool.clear();
    pool_held_at.delete();
    if (framer == null) framer = new();
    framer.clear();
    if (order_banks == null) order_banks = new();
    order_banks.clear();
    if (instrument_store == null) instrument_store = new();
    instrument_store.clear();
    if (md == null) md = new();
    md.clear();
    md_max_age = 0;
    reg_md_peek_instrument = '0;
    md_peek_active = 1'b0;
    md_peek_w = -1000;
    md_peek_x = -1;
    md_peek_next = -1;
    md_peek_instrument = '0;
    md_peek_current = '{default: '0};
    md_peek_previous = '{default: '0};
    md_lane0_read.delete();
    md_lanes_known = input_edge;
    stepped_edge = input_edge;
    ingress_buffer.delete();
    ready_at.delete();
    scheduled_updates.delete();
    hold_certain_at.delete();
    hold_possible_at.delete();
    hold_reason_at.delete();
    held_delta.delete();
    held_count = 0;
    held_edge = input_edge;
    pool_inexact_until = input_edge + 16;
    order_edges.delete();
    flight_orders.delete();
    collect_writes = 1'b0;
    beat_write_list.delete();
    pending_reports.delete();
    touch_edges.delete();
    takebacks.delete();
    restore_hold_at.delete();
    list_count_at.delete();
    restore_writes_at.delete();
    row_count = 0;
    quote_end_edges.delete();
    quote_messages.delete();
    reg_peek_account = '0;
    reg_peek_instrument = '0;
    peek_start_edge = -1000;
    peek_exact = 1'b0;
    peek_clear_edge = -1000;
    peek_read_edge = -1000;
    peek_clear_read = -1;
    peek_result.delete();
    peek_after_step.delete();
    peek_before_reports.delete();
    peek_after_reports.delete();
    peek_free_step.delete();
    peek_result_made = 1'b0;
    peek_rooms.delete();
    last_report_edge = -1000;
    last_ingress_edge = -1000;
    orders.delete();
    session_message_buckets.delete();
    session_entry_buckets.delete();
    account_message_buckets.delete();
    account_entry_buckets.delete();
    foreach (sequence_known[s]) begin
      sequence_known[s] = 1'b0;
      sequence_expected[s] = '0;
    end
    reg_control = '0;
    reg_session_enable = '0;
    reg_watchdog_period = '0;
    reg_kill_query = '0;
    reg_stage_index = '0;
    foreach (reg_stage_data[i]) reg_stage_data[i] = '0;
    foreach (reg_tick_threshold[i]) begin
      reg_tick_threshold[i] = '0;
      reg_tick_shift[i] = '0;
      eff_tick_threshold[i] = '0;
      eff_tick_shift[i] = '0;
    end
    reg_audit_control = '0;
    reg_audit_base_low = '0;
    reg_audit_base_high = '0;
    reg_audit_size = '0;
    reg_audit_tail = '0;
    reg_previous.delete();
    reg_write_edge.delete();
    eff_control = '0;
    eff_session_enable = '0;
    direct_q.delete();
    update_q.delete();
    update_level_edge = 0;
    updates_applied = 0;
    if (kill_now == null) kill_now = new();
    if (kill_seen == null) kill_seen = new();
    kill_now.clear();
    kill_seen.clear();
    if (kill_read == null) kill_read = new();
    kill_read.clear();
    kill_read_q.delete();
    held_edge_of = -1000;
    level_held = 0;
    applied_held = 0;
    kill_pending_q.delete();
    kill_abort_q.delete();
    kill_abort_edge = -1;
    kill_join_q.delete();
    framer_abort_q.delete();
    session_enable_log.delete();
    foreach (cancel_session[s]) cancel_session[s] = 1'b0;
    cancel_account.delete();
    group_sessions.delete();
    group_account = InjectedAccount;
    last_group_account = 1'b0;
    last_account_served = -1;
    cancel_waiting_after.delete();
    kill_change_edge = -1000;
    pin_history[0]   = 1'b0;
    pin_history[1]   = 1'b0;
    discard_to_last  = 1'b0;
    watchdog_start   = input_edge;
    fence_after.delete();
    fence_until.delete();
    foreach (counters[i]) begin
      counters[i] = 0;
      count_edges[i].delete();
      count_folded[i] = 0;
    end
    current = null;
    report_state = 0;
    report_first = '0;
    last_activity = input_edge;
    init_seen = 1'b0;
    tod_at.delete();
  endfunction

  // Byte and field access
  static function bit [7:0] byte_at(bit [WordBits-1:0] word, int index);
    return word[8*index+:8];
  endfunction

  static function bit [WordBits-1:0] word_of(bit [DataWidth-1:0] data, int lane);
    return data[WordBits*lane+:WordBits];
  endfunction

  static function bit [KeepWidth-1:0] lanes_keep(int lanes);
    bit [KeepWidth-1:0] keep;
    keep = '0;
    for (int i = 0; i < lanes * 16; i++) keep[i] = 1'b1;
    return keep;
  endfunction

  static function longint magnitude(bit signed [31:0] value);
    longint wide;
    wide = longint'(value);
    return (wide < 0) ? -wide : wide;
  endfunction

  static function bit [63:0] side_notional(bit signed [31:0] price, bit [15:0] quantity,
                                           bit [15:0] multiplier);
    bit [63:0] product;
    product = 64'(magnitude(price)) * 64'(quantity) * 64'(multiplier);
    return product;
  endfunction

  static function longint slot_key(bit [15:0] account, bit [31:0] instrument);
    return longint'({account, instrument});
  endfunction

  static function longint order_key(bit [15:0] account, bit [31:0] client);
    return longint'({account, client});
  endfunction

  function bit instrument_valid(bit [31:0] instrument);
    if (longint'(instrument) >= longint'(InstrumentCount)) return 1'b0;
    if (!instruments.exists(int'(instrument))) return 1'b0;
    return instruments[int'(instrument)].configured;
  endfunction

  function bit account_valid(bit [15:0] account);
    if (int'(account) >= AccountCount) return 1'b0;
    if (!accounts.exists(int'(account))) return 1'b0;
    return accounts[int'(account)].configured;
  endfunction

  function account_t account_row(bit [15:0] account);
    account_t row;
    if (accounts.exists(int'(account))) return accounts[int'(account)];
    row = '{default: '0};
    return row;
  endfunction

  function slot_t empty_slot();
    slot_t slot;
    slot = '{default: '0};
    return slot;
  endfunction

  function slot_t slot_or_empty(longint key);
    if (slots.exists(key)) return slots[key];
    return empty_slot();
  endfunction

  // Quote-slot set, the low W bits of instrument ^ (account reversed into the top of W bits)
  static function int unsigned slot_set(bit [15:0] account, bit [31:0] instrument);
    bit [31:0] reversed;
    reversed = '0;
    for (int i = 0; i < 16 && i < SlotSetBits; i++) reversed[SlotSetBits-1-i] = account[i];
    return int'((instrument ^ reversed) & ((32'd1 << SlotSetBits) - 1));
  endfunction

  static function int unsigned slot_key_set(longint key);
    return slot_set(key[47:32], key[31:0]);
  endfunction

  // Ways of the quote-slot sets, index set * 4 + way
  static function int way_index(longint key, int way);
    return int'(slot_key_set(key)) * SlotWays + way;
  endfunction

  static function bit slot_empty(slot_t slot);
    return slot.bid_quantity == 0 && slot.ask_quantity == 0 && slot.open_buy == 0 &&
        slot.open_sell == 0 && slot.position == 0 && slot.version_closed;
  endfunction

  // An entry of the beat at t, or of an earlier lane of it, touched or created a slot in the way
  function bit way_touched(int index, longint t, int lane);
    if (!touch_edge.exists(index)) return 1'b0;
    if (touch_edge[index] == t && (touch_lanes[index] & ((1 << lane) - 1)) != 0) return 1'b1;
    if (touch_edge[index] >= t - 4 && touch_edge[index] <= t - 1) return 1'b1;
    return touch_prior[index] >= t - 4 && touch_prior[index] <= t - 1;
  endfunction

  // A key whose slot a report freed still finds its way taken by itself until the way's reuse
  // edge
  function int freed_way_of(longint key, longint t);
    foreach (freed_ways[i]) begin
      if (freed_ways[i].key == key && freed_ways[i].reuse_edge > t) return freed_ways[i].way;
    end
    return -1;
  endfunction

  // A way that an entry of the same key touched or created a slot in, within the four beats
  // before or an earlier lane of the beat
  function int own_touched_way(longint key, longint t, int lane);
    for (int way = 0; way < SlotWays; way++) begin
      int index;
      bit latest;
      index = way_index(key, way);
      if (!touch_edge.exists(index)) continue;
      latest = (touch_edge[index] == t && (touch_lanes[index] & ((1 << lane) - 1)) != 0) ||
          (touch_edge[index] >= t - 4 && touch_edge[index] <= t - 1);
      if (latest && touch_key[index] == key) return way;
      if (touch_prior[index] >= t - 4 && touch_prior[index] <= t - 1 &&
          touch_prior_key[index] == key)
        return way;
    end
    return -1;
  endfunction

  // A key with no slot creates one in the way it would take, whether or not the entry writes.
  // An empty slot of another key in that way is gone at once, so when the entry writes nothing
  // the way holds no slot.
  function void touch_way(longint key, longint t, int lane);
    int index;
    if (slot_way.exists(key)) begin
      index = way_index(key, slot_way[key]);
    end else begin
      int way;
      way = pick_way(key, t, lane);
      if (way < 0) return;
      index = way_index(key, way);
      // The clear of the way counts as the beat's write of it, so an entry that writes the
      // slot after all makes no second pool write
      if (way_owner.exists(index) && way_owner[index] != key) begin
        pool_write_t clear;
        drop_slot(way_owner[index]);
        clear.key = longint'(index);
        clear.bank = int'(slot_key_set(key) & (SlotBankCount - 1));
        if (collect_writes) add_beat_write(clear);
      end
    end
    if (!touch_edge.exists(index)) begin
      touch_edge[index] = t;
      touch_lanes[index] = 0;
      touch_prior[index] = -1000;
      touch_prior_key[index] = -1;
    end else if (touch_edge[index] != t) begin
      touch_prior[index] = touch_edge[index];
      touch_prior_key[index] = touch_key[index];
      touch_edge[index] = t;
      touch_lanes[index] = 0;
    end
    touch_key[index] = key;
    touch_lanes[index] |= 1 << lane;
  endfunction

  // A report whose key lies in the set, with r from t - 10 to t - 3, may still move a position
  function void note_set_report(longint key, longint r);
    int unsigned target;
    target = slot_key_set(key);
    set_reports[target].push_back(r);
    while (set_reports[target].size() > 0 && set_reports[target][0] < r - 16) begin
      void'(set_reports[target].pop_front());
    end
  endfunction

  function bit set_report_near(int unsigned target, longint t);
    if (!set_reports.exists(target)) return 1'b0;
    for (int i = 0; i < set_reports[target].size(); i++) begin
      if (set_reports[target][i] >= t - 10 && set_reports[target][i] <= t - 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The way a key with no slot takes at the beat accepted at t. Its own freed way up to r + 10,
  // and a way its own entries touched in the window, are still its slot. Otherwise the lowest
  // that holds no slot or an empty one, not touched by the four beats before or an earlier lane,
  // an empty slot not while a report of the set may still move it, and a way a report freed only
  // from r + 11. -1 when the set is full.
  function int pick_way(longint key, longint t, int lane);
    int own;
    own = freed_way_of(key, t);
    if (own >= 0) return own;
    own = own_touched_way(key, t, lane);
    if (own >= 0) return own;
    for (int way = 0; way < SlotWays; way++) begin
      int index;
      bit held;
      index = way_index(key, way);
      if (way_touched(index, t, lane)) continue;
      if (way_owner.exists(index)) begin
        if (way_owner[index] == key) return way;
        if (!slot_empty(slots[way_owner[index]])) continue;
        if (set_report_near(slot_key_set(key), t)) continue;
        return way;
      end
      held = 1'b0;
      foreach (freed_ways[i]) begin
        if (freed_ways[i].reuse_edge > t && freed_ways[i].key != key &&
            way_index(freed_ways[i].key, freed_ways[i].way) == index) begin
          held = 1'b1;
        end
      end
      if (!held) return way;
    end
    return -1;
  endfunction

  function bit set_full(longint key);
    return pick_way(key, now, 0) < 0;
  endfunction

  // Mass quotes that ended at edges from a to b
  function int quote_ends(longint a, longint b);
    int count;
    count = 0;
    foreach (quote_end_edges[i]) if (quote_end_edges[i] >= a && quote_end_edges[i] <= b) count++;
    return count;
  endfunction

  // A take-back of the account is decided and has rows left to write
  function bit account_restoring(bit [15:0] account);
    foreach (takebacks[i]) if (takebacks[i].account == account) return 1'b1;
    return 1'b0;
  endfunction

  // A report finds its slot when the slot held its key after the beats up to r + 5
  function bit report_finds(longint key, longint r);
    return slots.exists(key) && slot_created_at[key] <= r + 5;
  endfunction

  function bit way_held(longint key);
    foreach (freed_ways[i]) begin
      if (freed_ways[i].key == key && freed_ways[i].reuse_edge > now) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every slot write and free goes through these, so the ways stay right. A new slot takes the
  // way its entry chose, and an empty slot of another key there is gone.
  function void put_slot(longint key, slot_t slot);
    if (!slots.exists(key)) begin
      int way;
      int index;
      way = way_choice.exists(key) ? way_choice[key] : pick_way(key, now, 0);
      if (way < 0) begin
        for (way = 0; way < SlotWays; way++) if (!way_owner.exists(way_index(key, way))) break;
        if (way == SlotWays) begin
          $error("[model] no way left for slot %h", key);
          way = 0;
        end
      end
      index = way_index(key, way);
      if (way_owner.exists(index) && way_owner[index] != key) drop_slot(way_owner[index]);
      way_owner[index] = key;
      slot_way[key] = way;
      slot_created_at[key] = now;
      for (int i = freed_ways.size() - 1; i >= 0; i--) begin
        if (way_index(freed_ways[i].key, freed_ways[i].way) == index || freed_ways[i].key == key)
          freed_ways.delete(i);
      end
    end
    if (way_choice.exists(key)) way_choice.delete(key);
    if (collect_writes) add_beat_write(pool_write_of(key));
    slots[key] = slot;
  endfunction

  // A beat writes each slot once, in the lane of the last entry on it
  function void add_beat_write(pool_write_t write);
    for (int i = beat_write_list.size() - 1; i >= 0; i--) begin
      if (beat_write_list[i].key == write.key) beat_write_list.delete(i);
    end
    beat_write_list.push_back(write);
  endfunction

  // The pool keeps one entry per slot, which is a set and way whatever key holds it
  function pool_write_t pool_write_of(longint key);
    pool_write_t write;
    write.key  = slot_way.exists(key) ? longint'(way_index(key, slot_way[key])) :
        ((longint'(1) << 50) | key);
    write.bank = int'(slot_key_set(key) & (SlotBankCount - 1));
    return write;
  endfunction

  // A slot freed by a report keeps its way until the reuse edge
  function void free_way(longint key, longint r);
    freed_way_t way;
    if (!slot_way.exists(key)) return;
    way.key = key;
    way.way = slot_way[key];
    way.reuse_edge = r + WayReuseDelay;
    drop_slot(key);
    for (int i = freed_ways.size() - 1; i >= 0; i--) begin
      if (freed_ways[i].reuse_edge <= now) freed_ways.delete(i);
    end
    freed_ways.push_back(way);
  endfunction

  function void drop_slot(longint key);
    if (!slots.exists(key)) return;
    slots.delete(key);
    slot_created_at.delete(key);
    if (slot_way.exists(key)) begin
      way_owner.delete(way_index(key, slot_way[key]));
      slot_way.delete(key);
    end
  endfunction

  // Open-order set, the low bits of client ^ (client >> S) ^ account
  static function int unsigned order_set(bit [15:0] account, bit [31:0] client);
    bit [31:0] mixed;
    mixed = client ^ (client >> OrderSetBits) ^ 32'(account);
    return int'(mixed & ((32'd1 << OrderSetBits) - 1));
  endfunction

  function bit order_set_full(bit [15:0] account, bit [31:0] client, int held);
    int unsigned target;
    int members;
    target  = order_set(account, client);
    members = held;
    foreach (orders[k]) begin
      if (order_set(16'(k >> 32), 32'(k)) == target) members++;
    end
    return members >= int'(OrderWays);
  endfunction

  // A counted single order of the given key (or of its set) with l in [f - back, f - 1]
  function bit order_in_flight(longint f, int back, bit any_type, bit [15:0] account,
                               bit [31:0] client);
    foreach (flight_orders[i]) begin
      if (flight_orders[i].l < f - back || flight_orders[i].l > f - 1) continue;
      if (!any_type && flight_orders[i].msg_type != TypeNewOrder) continue;
      if (flight_orders[i].account == account && flight_orders[i].client == client) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ways held in a set by counted new orders one beat back that the table does not show yet
  function int set_ways_in_flight(longint f, bit [15:0] account, bit [31:0] client);
    int held;
    held = 0;
    foreach (flight_orders[i]) begin
      if (flight_orders[i].l != f - 1 || flight_orders[i].msg_type != TypeNewOrder) continue;
      if (order_set(flight_orders[i].account, flight_orders[i].client) != order_set(account, client))
        continue;
      if (orders.exists(order_key(flight_orders[i].account, flight_orders[i].client))) continue;
      held++;
    end
    return held;
  endfunction

  // Invariant state
  function longint headroom(int account);
    if (!accounts.exists(account)) return 0;
    return longint'(accounts[account].headroom);
  endfunction

  function longint exposure(int account);
    bit [63:0] sum;
    sum = '0;
    foreach (slots[k]) begin
      if (int'(k >> 32) == account) sum += slots[k].notional + slots[k].open_notional;
    end
    return longint'(sum);
  endfunction

  function bit cancels_waiting();
    if (group_sessions.size() > 0 || cancel_account.size() > 0) return 1'b1;
    foreach (cancel_session[i]) if (cancel_session[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Beats held in the egress path after edge c, as Ingress ready counts them: a beat from the
  // edge that took it, an injected mass cancel from the edge after it enters and the framer's
  // zero-keep beat from k + 9, each until it is transferred, discarded at its due edge, or, when
  // the framer discards it, until t + L
  function longint egress_held(longint c);
    while (held_edge < c) begin
      held_edge++;
      if (held_delta.exists(held_edge)) begin
        held_count += held_delta[held_edge];
        held_delta.delete(held_edge);
      end
    end
    return held_count;
  endfunction

  function void held_change(longint x, longint change);
    if (x <= held_edge) begin
      note_unpredictable($sformatf("egress path count changed at edge %0d, already judged", x));
      held_count += change;
      return;
    end
    if (!held_delta.exists(x)) held_delta[x] = 0;
    held_delta[x] += change;
  endfunction

  function void note_egress_transfer(longint e);
    held_change(e, -1);
  endfunction

  // The last beat of a notice left at edge e
  function void note_last_sent(bit egress, int message, longint e);
    if (!egress) count(CountNotices, e + NoticeCountDelay);
  endfunction

  function void framer_discard(longint t);
    held_change(t + LatencyL, -1);
  endfunction

  function void dropped_beat(longint due);
    held_change(due, -1);
  endfunction

  // SESSION_ENABLE as written at or before edge x
  function bit [31:0] session_enable_at(longint x);
    bit [31:0] value;
    value = '0;
    foreach (session_enable_log[i]) begin
      if (session_enable_log[i].edge_written <= x) value = session_enable_log[i].value;
    end
    return value;
  endfunction

  // One event of a counter, which moves it at edge x
  function void count(int index, longint x);
    counters[index]++;
    count_edges[index].push_back(x);
  endfunction

  // A fill past a bound leaves the position at that bound and is counted once, at r + 13 for a
  // report whose last beat was taken at r
  function void move_position(ref slot_t slot, input longint delta, input longint r);
    longint moved;
    moved = slot.position + delta;
    if (moved > PositionMax || moved < PositionMin) begin
      moved = (moved > PositionMax) ? PositionMax : PositionMin;
      count(CountFillsSaturated, r + SaturatedDelay);
      if (verbose) $display("[model] fill of the report at r %0d saturates, counted at %0d", r,
                            r + SaturatedDelay);
    end
    slot.position = moved;
  endfunction

  // A stall of the cycle that ends at edge e
  function void note_stall(longint e);
    count(CountStallCycles, e + StallCountDelay);
  endfunction

  function void note_unpredictable(string what);
    unpredictable++;
    $display("[model] %0d: not predicted exactly: %s", now, what);
  endfunction

endclass

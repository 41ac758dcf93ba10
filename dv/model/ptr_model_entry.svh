// Entry checks, exposure, restore and execution reports
virtual class ptr_model_entry extends ptr_model_state;
  // The entry just judged found its slot set full
  bit entry_slot_set_full;

  function bit collar_fails(bit signed [31:0] price, instrument_t row);
    longint difference;
    difference = longint'(price) - longint'(row.reference_price);
    if (difference < 0) difference = -difference;
    return difference > longint'(row.band);
  endfunction

  function bit tick_fails(bit signed [31:0] price, instrument_t row);
    longint size;
    longint shift;
    size = magnitude(price);
    if (size < longint'(eff_tick_threshold[row.tick_class])) begin
      shift = longint'(eff_tick_shift[row.tick_class][4:0]);
    end else begin
      shift = longint'(eff_tick_shift[row.tick_class][12:8]);
    end
    return (size & ((longint'(1) << shift) - 1)) != 0;
  endfunction

  // Judge entry j of the open message and apply its effect. An entry that passed the framer, with
  // its account and instrument configured and not rejected with CAPACITY for a full slot set,
  // touches its slot's way. A new order rejected for a full open-order set touches it too.
  function bit [7:0] judge_entry(int j, bit [WordBits-1:0] entry);
    bit [7:0] reason;
    longint key;
    key = slot_key(current.account, entry[31:0]);
    entry_slot_set_full = 1'b0;
    reason = judge_entry_effect(j, entry);
    if (!entry_slot_set_full && account_valid(current.account) && instrument_valid(entry[31:0]))
      touch_way(key, now, (j + 1) % LaneCount);
    return reason;
  endfunction

  function bit [7:0] judge_entry_effect(int j, bit [WordBits-1:0] entry);
    bit [31:0] instrument;
    bit signed [31:0] bid_price;
    bit signed [31:0] ask_price;
    bit [15:0] bid_quantity;
    bit [15:0] ask_quantity;
    bit is_order;
    bit bid_present;
    bit ask_present;
    bit [7:0] reason;
    longint key;
    slot_t slot;
    bit slot_exists;
    instrument_t row;
    account_t acct;
    bit [63:0] new_notional;
    bit [63:0] old_notional;
    longint old_quantity;
    order_t old_order;
    wide_t change;
    int chosen;
    instrument_t collar_row;
    bit md_fresh;
    bit signed [31:0] md_price;

    is_order   = current.single_order;
    instrument = entry[31:0];
    if (is_order) begin
      bit sell;
      sell = entry[80];
      bid_price = entry[63:32];
      ask_price = entry[63:32];
      bid_quantity = sell ? 16'd0 : entry[79:64];
      ask_quantity = sell ? entry[79:64] : 16'd0;
    end else begin
      bid_price = entry[63:32];
      ask_price = entry[95:64];
      bid_quantity = entry[111:96];
      ask_quantity = entry[127:112];
    end
    bid_present = bid_quantity != 0;
    ask_present = ask_quantity != 0;
    key = slot_key(current.account, instrument);
    slot_exists = slots.exists(key);
    slot = slot_or_empty(key);
    chosen = slot_exists ? -1 : pick_way(key, now, (j + 1) % LaneCount);
    acct = account_row(current.account);
    row = '{default: '0};
    if (instrument_valid(instrument)) row = instruments[int'(instrument)];

    // An instrument with its collar source set measures the collar from a fresh market-data price
    collar_row = row;
    md_fresh = 1'b0;
    md_price = '0;
    if (row.md_collar) begin
      md_fresh = md.fresh(int'(instrument), now, md_max_age, md_price);
      collar_row.reference_price = md_price;
    end
    new_notional = '0;
    if (bid_present) new_notional += side_notional(bid_price, bid_quantity, row.multiplier);
    if (ask_present) new_notional += side_notional(ask_price, ask_quantity, row.multiplier);
    old_notional = is_order ? 64'd0 : slot.notional;
    old_quantity = 0;
    old_order = '{default: '0};
    if (current.msg_type == TypeReplace && orders.exists(
            order_key(current.account, current.client)
        )) begin
      old_order = orders[order_key(current.account, current.client)];
      old_notional = old_order.notional;
      old_quantity = longint'(old_order.quantity);
    end

    // Checks in table order
    reason = ReasonNone;
    if (!instrument_valid(instrument)) reason = ReasonInstrument;
    else if (row.restricted) reason = ReasonRestricted;
    else if (current.msg_type == TypeNewOrder && entry[87:81] != '0) reason = ReasonSide;
    else if (bid_present && ask_present && bid_price > ask_price) reason = ReasonCrossed;
    else if (bid_present && ask_present && bid_price == ask_price && eff_control[0]) begin
      reason = ReasonLocked;
    end else if ((bid_present && bid_quantity > row.max_quantity) ||
                 (ask_present && ask_quantity > row.max_quantity)) begin
      reason = ReasonQuantity;
    end else if (row.md_collar && (bid_present || ask_present) && !md_fresh) begin
      reason = ReasonReference;
    end else if ((bid_present && collar_fails(
            bid_price, collar_row
        )) || (ask_present && collar_fails(
            ask_price, collar_row
        ))) begin
      reason = ReasonCollar;
    end else if ((bid_present && tick_fails(
            bid_price, row
        )) || (ask_present && tick_fails(
            ask_price, row
        ))) begin
      reason = ReasonTick;
    end else if ((bid_present && side_notional(
            bid_price, bid_quantity, row.multiplier
        ) > row.max_notional) || (ask_present && side_notional(
            ask_price, ask_quantity, row.multiplier
        ) > row.max_notional)) begin
      reason = ReasonNotional;
    end else if (!slot_exists && chosen < 0) begin
      reason = ReasonCapacity;
      entry_slot_set_full = 1'b1;
    end else if (current.msg_type == TypeNewOrder && current.order_set_full) begin
      reason = ReasonCapacity;
    end else begin
      longint worst_long;
      longint worst_short;
      worst_long  = slot.position + slot.open_buy + longint'(bid_quantity);
      worst_short = -slot.position + slot.open_sell + longint'(ask_quantity);
      if (is_order) begin
        worst_long += longint'(slot.bid_quantity);
        worst_short += longint'(slot.ask_quantity);
        if (old_quantity != 0) begin
          if (old_order.sell) worst_short -= old_quantity;
          else worst_long -= old_quantity;
        end
      end
      change = wide_t'(new_notional) - wide_t'(old_notional);
      if (bid_present && worst_long > longint'(acct.long_limit)) reason = ReasonLong;
      else if (ask_present && worst_short > longint'(acct.short_limit)) reason = ReasonShort;
      else if (acct.headroom - change < 0) reason = ReasonGross;
    end

    count(CountEntryIn, now + EntryCountDelay);
    if (reason != ReasonNone) count(CountEntryRejected, now + EntryCountDelay);
    if (reason == ReasonReference) count(CountMdReference, now + EntryCountDelay);
    current.entry_reason[j] = reason;
    current.entry_judged[j] = 1'b1;

    // Effects
    if (!slot_exists && chosen >= 0) way_choice[key] = chosen;
    if (is_order) begin
      if (reason == ReasonNone) apply_order(instrument, entry, row, new_notional);
      if (way_choice.exists(key)) way_choice.delete(key);
      return reason;
    end
    if (reason == ReasonInstrument || reason == ReasonCapacity) return reason;
    if (reason == ReasonNone || current.reject_mode) begin
      if (!slot_exists && chosen < 0) return reason;
      log_cell(key);
      slot.bid_price = bid_price;
      slot.ask_price = ask_price;
      slot.bid_quantity = bid_quantity;
      slot.ask_quantity = ask_quantity;
      slot.multiplier = row.multiplier;
      slot.notional = new_notional;
      slot.version = {current.seq_number[23:0], 8'(j)};
      slot.version_closed = 1'b0;
      slot.session = current.session;
      put_slot(key, slot);
      change_headroom(-(wide_t'(new_notional) - wide_t'(old_notional)));
    end else if (slot_exists) begin
      log_cell(key);
      slot.bid_price = bid_price;
      slot.ask_price = ask_price;
      slot.bid_quantity = '0;
      slot.ask_quantity = '0;
      slot.multiplier = row.multiplier;
      slot.notional = '0;
      slot.version = {current.seq_number[23:0], 8'(j)};
      slot.version_closed = 1'b0;
      slot.session = current.session;
      put_slot(key, slot);
      change_headroom(wide_t'(old_notional));
    end
    if (way_choice.exists(key)) way_choice.delete(key);
    return reason;
  endfunction

  function void change_headroom(wide_t delta);
    account_t acct;
    acct = account_row(current.account);
    acct.headroom = acct.headroom + delta;
    accounts[int'(current.account)] = acct;
  endfunction

  // The beat's undo row keeps each slot's quote before the beat, an empty quote with its version
  // closed for a slot the beat creates
  function void log_cell(longint key);
    slot_t prior;
    if (current.beat_row == null) begin
      current.beat_row = new();
      current.beat_row.t = now;
    end
    prior = slot_or_empty(key);
    if (!slots.exists(key)) prior.version_closed = 1'b1;
    current.beat_row.add(key, prior);
  endfunction

  // New order or replace, never taken back because a single order is judged on its last beat
  function void apply_order(bit [31:0] instrument, bit [WordBits-1:0] entry, instrument_t row,
                            bit [63:0] new_notional);
    order_t order;
    longint okey;
    longint key;
    slot_t  slot;
    okey = order_key(current.account, current.client);
    if (current.msg_type == TypeReplace && orders.exists(okey)) begin
      order_t old_order;
      longint old_key;
      old_order = orders[okey];
      old_key   = slot_key(current.account, old_order.instrument);
      if (slots.exists(old_key)) begin
        slot = slots[old_key];
        if (old_order.sell) slot.open_sell -= longint'(old_order.quantity);
        else slot.open_buy -= longint'(old_order.quantity);
        slot.open_notional -= old_order.notional;
        put_slot(old_key, slot);
      end
      change_headroom(wide_t'(old_order.notional));
    end
    order.placed_edge = now;
    order_banks.write(int'(order_set(current.account, current.client) % 4), now + OrderWriteDelay);
    order.replaced = current.msg_type == TypeReplace;
    order.instrument = instrument;
    order.sell = entry[80];
    order.price = entry[63:32];
    order.quantity = entry[79:64];
    order.multiplier = row.multiplier;
    order.notional = new_notional;
    orders[okey] = order;
    key = slot_key(current.account, instrument);
    slot = slot_or_empty(key);

    // A slot that an order creates holds no quote and its version is closed
    if (!slots.exists(key)) slot.version_closed = 1'b1;
    if (order.sell) slot.open_sell += longint'(order.quantity);
    else slot.open_buy += longint'(order.quantity);
    slot.open_notional += new_notional;
    put_slot(key, slot);
    change_headroom(-wide_t'(new_notional));
  endfunction

  // A message that wrote quotes and is rejected joins the restore list at d + 1, where d is the
  // select edge of its last beat
  function void restore(ptr_model_message msg, longint last_beat);
    ptr_model_takeback back;
    if (msg.beat_row != null) begin
      msg.beat_row.number = row_count;
      row_count++;
      msg.rows.push_back(msg.beat_row);
      msg.beat_row = null;
    end
    if (msg.rows.size() == 0) return;
    back = new();
    back.id = msg.id;
    back.account = msg.account;
    back.session = msg.session;
    back.sequence_bits = msg.seq_number[23:0];
    back.join_edge = last_beat + SelectDelay + 1;
    back.fence_end = last_beat + SelectDelay + FenceBase + fence_beats(msg.count);
    back.rows = msg.rows;
    back.unread = msg.rows.size();
    msg.rows.delete();
    takebacks.push_back(back);
    if (verbose) begin
      $display("[model] message %0d taken back from edge %0d, %0d rows, fence ends at %0d", back.id,
               back.join_edge, back.unread, back.fence_end);
    end
  endfunction

  static function longint fence_beats(bit [15:0] count);
    return (longint'(count) + longint'(LaneCount) - 1) / longint'(LaneCount);
  endfunction

  // In the cycle that ends at x + 1, when the write-pool count after x allows it, the restore
  // reads the two newest rows of the take-back whose fence ends first. With one row left the
  // second row is the newest of the next take-back when its number has the other parity, since
  // even and odd rows lie in two RAMs. The rows are written at x + 2.
  function void restore_step(longint x);
    ptr_model_takeback first;
    ptr_model_takeback second;
    int hold_count;
    first = null;
    second = null;
    foreach (takebacks[i]) begin
      if (takebacks[i].join_edge > x || takebacks[i].unread == 0) continue;
      if (first == null || takebacks[i].fence_end < first.fence_end) first = takebacks[i];
    end
    if (first != null && pool.count_after.exists(x) && pool.count_after[x] <= ptr_model_pool::HoldAbove) begin
      if (first.unread == 1) begin
        foreach (takebacks[i]) begin
          if (takebacks[i] == first || takebacks[i].join_edge > x || takebacks[i].unread == 0)
            continue;
          if (second == null || takebacks[i].fence_end < second.fence_end) second = takebacks[i];
        end
        if (second != null && second.rows[second.unread-1].number[0] ==
                              first.rows[first.unread-1].number[0]) begin
          second = null;
        end
      end
      read_rows(first, (first.unread >= 2) ? 2 : 1, x + 2);
      if (second != null) read_rows(second, 1, x + 2);
    end

    // The restore hold and the list hold of the cycle that starts at x + 2, from the list after
    // the reads of the cycle that ends at x + 1
    restore_hold_at[x+2] = 1'b0;
    hold_count = 0;
    foreach (takebacks[i]) begin
      if (takebacks[i].join_edge > x + 1 || takebacks[i].unread == 0) continue;
      hold_count++;
      if (x + 2 >= takebacks[i].fence_end - 3) restore_hold_at[x+2] = 1'b1;
    end
    list_count_at[x+2] = hold_count;
    if (restore_hold_at.exists(x - 62)) restore_hold_at.delete(x - 62);
    if (list_count_at.exists(x - 62)) list_count_at.delete(x - 62);
  endfunction

  function void read_rows(ptr_model_takeback back, int count, longint w);
    repeat (count) begin
      ptr_model_undo_row row;
      row = back.rows[back.unread-1];
      back.unread--;
      foreach (row.keys[i]) begin
        restore_write_t write;
        pool.slot_write(w, pool_write_of(row.keys[i]));
        write.takeback = back.id;
        write.key = row.keys[i];
        write.prior = row.priors[i];
        write.last = back.unread == 0 && i == row.keys.size() - 1;
        restore_writes_at[w].push_back(write);
        back.writes_due++;
      end
    end
  endfunction

  // Restore writes of edge w go in after the reports that read the slots at w and before the
  // beat judged at w - 1, which sees the table after them
  function void apply_restore_writes(longint w);
    if (!restore_writes_at.exists(w)) return;
    foreach (restore_writes_at[w][i]) begin
      restore_write(restore_writes_at[w][i].key, restore_writes_at[w][i].prior);
      for (int k = takebacks.size() - 1; k >= 0; k--) begin
        if (takebacks[k].id != restore_writes_at[w][i].takeback) continue;
        takebacks[k].writes_due--;
        if (takebacks[k].writes_due == 0 && takebacks[k].unread == 0) begin
          finish_takeback(takebacks[k]);
          takebacks.delete(k);
        end
      end
    end
    restore_writes_at.delete(w);
  endfunction

  // A restore write puts back the quote fields alone, never the position or open orders
  function void restore_write(longint key, slot_t prior);
    slot_t slot;
    if (!slots.exists(key)) return;
    slot = slots[key];
    slot.bid_price = prior.bid_price;
    slot.ask_price = prior.ask_price;
    slot.bid_quantity = prior.bid_quantity;
    slot.ask_quantity = prior.ask_quantity;
    slot.multiplier = prior.multiplier;
    slot.notional = prior.notional;
    slot.version = prior.version;
    slot.version_closed = prior.version_closed;
    slot.session = prior.session;
    slots[key] = slot;
  endfunction

  // After its last restore write the account's headroom is its gross limit less the exposure of
  // its slots
  function void finish_takeback(ptr_model_takeback back);
    account_t acct;
    if (verbose) $display("[model] message %0d restored by edge %0d", back.id, now + 1);
    if (!accounts.exists(int'(back.account))) return;
    acct = accounts[int'(back.account)];
    if (verbose) begin
      $display("[model] account %0d headroom %0d before the restore ends, %0d after", back.account,
               acct.headroom, wide_t'(acct.gross_limit) - wide_t'(exposure(int'(back.account))));
    end
    acct.headroom = wide_t'(acct.gross_limit) - wide_t'(exposure(int'(back.account)));
    accounts[int'(back.account)] = acct;
  endfunction

  // A quote report acts only on the position when the quote it reads at r + 9 was written by a
  // mass quote of the slot's account, session and sequence bits that is still undecided: open
  // across r + 5 and r + 6, or taken back with a restore write at r + 10 or later
  function bit quote_undecided(slot_t slot, bit [15:0] account, longint r);
    foreach (quote_messages[i]) begin
      if (quote_messages[i].account != account || quote_messages[i].session != slot.session ||
          quote_messages[i].sequence_bits != slot.version[31:8])
        continue;
      if (quote_messages[i].t_first <= r + 5 &&
          (quote_messages[i].t_last < 0 || quote_messages[i].t_last >= r + 6)) begin
        return 1'b1;
      end
    end
    foreach (takebacks[i]) begin
      if (takebacks[i].account == account && takebacks[i].session == slot.session &&
          takebacks[i].sequence_bits == slot.version[31:8]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Execution reports: one packet of the build's shape, anything else discarded to its tlast
  function void report(longint e, bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep, bit last);
    bit [255:0] packet;
    last_activity = e;
    last_report_edge = e;
    packet = '0;
    case (report_state)
      0: begin
        if (LaneCount > 1) begin
          if (last && keep == ReportLastKeep) begin
            packet = 256'(data);
            queue_report(e, packet);
          end else begin
            malformed_report(e, last);
          end
        end else if (last || keep != '1) begin
          malformed_report(e, last);
        end else begin
          report_first = data[127:0];
          report_state = 1;
        end
      end
      1: begin
        if (last && keep == '1) begin
          report_state = 0;
          packet = {data[127:0], report_first};
          queue_report(e, packet);
        end else begin
          malformed_report(e, last);
        end
      end
      default: begin
        if (last) begin
          report_state = 0;
          count(CountReportsUnknown, e + ReportRefusedCountDelay);
        end
      end
    endcase
  endfunction

  // A packet of the wrong shape is counted after the edge that takes its tlast
  function void malformed_report(longint e, bit last);
    if (last) begin
      count(CountReportsUnknown, e + ReportRefusedCountDelay);
      report_state = 0;
    end else begin
      report_state = 2;
    end
  endfunction

  function void queue_report(longint r, bit [255:0] packet);
    pending_report_t pending;

    // A single-order report reads the second copy of its order's bank at r + 1
    if (packet[79:72] != 8'd0 && int'(packet[31:16]) < AccountCount) begin
      order_banks.read(1, int'(order_set(packet[31:16], packet[159:128]) % 4), r + 1);
    end
    // A quote report in range reads the report copy in the cycle that ends at r + 9, and keeps
    // empty slots of its set from new keys for a while
    if (packet[79:72] == 8'd0 && int'(packet[31:16]) < AccountCount &&
        longint'(packet[63:32]) < longint'(InstrumentCount) && packet[71:64] <= 8'd1) begin
      note_set_report(slot_key(packet[31:16], packet[63:32]), r);
      pool.report_read(r + ReportApplyDelay, int'(slot_set(packet[31:16], packet[63:32]) &
                                                  (SlotBankCount - 1)));
    end
    pending.r = r;
    pending.data = packet;
    pending_reports.push_back(pending);
  endfunction

  // Reports whose last beat was taken at r apply between the beats of r + 8 and r + 9
  // A single-order report acts on the open-order table for messages from r + 1 on, and on the
  // slot and headroom between the beats of r + 8 and r + 9 like every report
  function void apply_due_reports(longint e);
    foreach (pending_reports[i]) begin
      if (!pending_reports[i].order_done && pending_reports[i].data[79:72] != 8'd0 &&
          pending_reports[i].r + 1 <= e) begin
        order_phase(pending_reports[i]);
      end
    end
    while (pending_reports.size() > 0 && pending_reports[0].r + ReportApplyDelay <= e) begin
      pending_report_t pending;
      pending = pending_reports.pop_front();
      if (pending.data[79:72] != 8'd0) order_slot_phase(pending);
      else apply_report(pending.r, pending.data[127:0], pending.data[255:128]);
    end
  endfunction


  function void order_phase(ref pending_report_t pending);
    bit [7:0] kind_type;
    bit [15:0] account;
    bit [15:0] quantity;
    longint okey;
    order_t order;
    kind_type = pending.data[7:0];
    account = pending.data[31:16];
    quantity = pending.data[95:80];
    okey = order_key(account, pending.data[159:128]);
    pending.order_done = 1'b1;
    pending.found = orders.exists(okey) && int'(account) < AccountCount;
    if (!pending.found) return;
    order = orders[okey];

    // The report sees new orders with l <= r - 3 only. A replace that it does not see has kept
    // the order's instrument and side, and when the report is a fill, cancel or exchange reject
    // the replace window has refused it, so the order stands as the report would find it.
    if (order.placed_edge > pending.r - 3 && !order.replaced) begin
      pending.found = 1'b0;
      return;
    end
    if (kind_type inside {ReportFill, ReportCancel, ReportReject}) begin
      order_banks.write(int'(order_set(account, pending.data[159:128]) % 4),
                        pending.r + ReportOrderWriteDelay);
    end
    pending.key  = slot_key(account, order.instrument);
    pending.sell = order.sell;
    note_set_report(pending.key, pending.r);
    pool.report_read(pending.r + ReportApplyDelay, int'(slot_set(account, order.instrument) &
                                                        (SlotBankCount - 1)));
    if (kind_type == ReportFill) begin
      bit [15:0] taken;
      taken = (quantity > order.quantity) ? order.quantity : quantity;
      pending.taken = longint'(taken);
      pending.amount = side_notional(order.price, taken, order.multiplier);
      if (pending.amount > order.notional) pending.amount = order.notional;
      order.quantity -= taken;
      order.notional -= pending.amount;
      if (order.quantity == 0) orders.delete(okey);
      else orders[okey] = order;
    end else if (kind_type == ReportCancel || kind_type == ReportReject) begin
      pending.taken  = longint'(order.quantity);
      pending.amount = order.notional;
      orders.delete(okey);
    end else begin
      pending.taken  = 0;
      pending.amount = '0;
    end
  endfunction

  function void order_slot_phase(pending_report_t pending);
    bit [7:0] kind_type;
    bit [15:0] account;
    slot_t slot;
    kind_type = pending.data[7:0];
    account = pending.data[31:16];
    count(CountReportsIn, pending.r + ReportCountDelay);
    if (!pending.found || !report_finds(pending.key, pending.r)) begin
      count(CountReportsUnknown,
            pending.r + (pending.found ? ReportNoSlotCountDelay : ReportRefusedCountDelay));
      return;
    end
    report_pool_write(pending.key, pending.r);
    slot = slot_or_empty(pending.key);
    if (kind_type == ReportFill) begin
      move_position(slot, pending.sell ? -pending.taken : pending.taken, pending.r);
    end
    if (pending.sell) slot.open_sell -= pending.taken;
    else slot.open_buy -= pending.taken;
    slot.open_notional -= pending.amount;
    credit(account, pending.amount);
    put_slot(pending.key, slot);
    free_slot_if_idle(pending.key, pending.r);
  endfunction

  // A report that read the report copy writes its slot at r + 12 when the slot held its key
  // after the writes of r + 11, whatever the report changes, behind the entry writes of that edge
  function void report_pool_write(longint key, longint r);
    pool.slot_write(r + ReportWriteDelay, pool_write_of(key));
  endfunction

  // A quote entry of a beat accepted at e touches its slot
  function void note_touch(longint key, longint e);
    if (!touch_edges.exists(key)) touch_edges[key] = {};
    if (touch_edges[key].size() > 0 && touch_edges[key][$] == e) return;
    touch_edges[key].push_back(e);
    if (touch_edges[key].size() > 5) void'(touch_edges[key].pop_front());
  endfunction

  function bit touched_in_flight(longint key, longint r);
    longint edges[$];
    if (!touch_edges.exists(key)) return 1'b0;
    edges = touch_edges[key];
    foreach (edges[i]) begin
      if (edges[i] >= r + ReportInFlightFirst && edges[i] <= r + ReportInFlightLast) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The report frees the slot when it leaves nothing in it. New orders of beats at r + 7 and
  // r + 8 write the slot after the free, so they count as creating it again with no quote.
  function void free_slot_if_idle(longint key, longint r);
    slot_t slot;
    longint late_buy;
    longint late_sell;
    slot = slots[key];
    late_buy = 0;
    late_sell = 0;
    foreach (orders[k]) begin
      if (slot_key(16'(k >> 32), orders[k].instrument) != key || orders[k].replaced) continue;
      if (orders[k].placed_edge < r + 7 || orders[k].placed_edge > r + 8) continue;
      if (orders[k].sell) late_sell += longint'(orders[k].quantity);
      else late_buy += longint'(orders[k].quantity);
    end
    if (slot.bid_quantity != 0 || slot.ask_quantity != 0 || slot.position != 0 ||
        !slot.version_closed || slot.open_buy != late_buy || slot.open_sell != late_sell) begin
      return;
    end
    if (late_buy == 0 && late_sell == 0) begin
      free_way(key, r);
      return;
    end
    slot.bid_price = '0;
    slot.ask_price = '0;
    slot.multiplier = '0;
    slot.notional = '0;
    slot.version = '0;
    slots[key] = slot;
  endfunction

  function void credit(bit [15:0] account, bit [63:0] amount);
    account_t acct;
    if (verbose) $display("[model] %0d: account %0d credited %0d", now, account, amount);
    acct = account_row(account);
    acct.headroom = acct.headroom + wide_t'(amount);
    accounts[int'(account)] = acct;
  endfunction

  // A quote report whose side, account and instrument pass is refused only for a missing slot,
  // which the report path finds later than the field checks
  static function bit report_in_range(bit [127:0] first);
    return first[71:64] <= 8'd1 && int'(first[31:16]) < AccountCount &&
        longint'(first[63:32]) < longint'(InstrumentCount);
  endfunction

  function void apply_report(longint r, bit [127:0] first, bit [127:0] second);
    bit [7:0] kind_type;
    bit [15:0] account;
    bit [31:0] instrument;
    bit sell;
    bit [7:0] kind;
    bit [15:0] quantity;
    bit [31:0] report_reference;
    longint key;
    slot_t slot;

    kind_type = first[7:0];
    account = first[31:16];
    instrument = first[63:32];
    sell = first[64];
    kind = first[79:72];
    quantity = first[95:80];
    report_reference = second[31:0];
    count(CountReportsIn, r + ReportCountDelay);

    if (kind == 8'd0) begin
      key = slot_key(account, instrument);
      if (first[71:64] > 8'd1 || !report_finds(key, r)) begin
        count(CountReportsUnknown, r + (report_in_range(first) ? ReportNoSlotCountDelay :
                                            ReportRefusedCountDelay));
        return;
      end
      report_pool_write(key, r);
      slot = slots[key];

      if (verbose) begin
        $display("[model] quote report type %0d at r %0d on slot %h names version %h, live %h",
                 kind_type, r, key, report_reference, slot.version);
      end

      // A quote entry still in flight on the slot, or an undecided mass quote that wrote its live
      // version, leaves the report only the position
      if (touched_in_flight(key, r) || quote_undecided(slot, account, r)) begin
        if (kind_type == ReportFill) begin
          move_position(slot, sell ? -longint'(quantity) : longint'(quantity), r);
          put_slot(key, slot);
        end
        return;
      end
      if (kind_type == ReportFill) begin
        move_position(slot, sell ? -longint'(quantity) : longint'(quantity), r);
        if (report_reference == slot.version) begin
          bit [15:0] taken;
          bit [63:0] amount;
          if (sell) begin
            taken = (quantity > slot.ask_quantity) ? slot.ask_quantity : quantity;
            slot.ask_quantity -= taken;
            amount = side_notional(slot.ask_price, taken, slot.multiplier);
          end else begin
            taken = (quantity > slot.bid_quantity) ? slot.bid_quantity : quantity;
            slot.bid_quantity -= taken;
            amount = side_notional(slot.bid_price, taken, slot.multiplier);
          end
          slot.notional -= amount;
          credit(account, amount);
        end
      end else if (kind_type == ReportCancel || kind_type == ReportReject) begin
        if (report_reference == slot.version) begin
          bit [63:0] amount;
          if (sell) begin
            amount = side_notional(slot.ask_price, slot.ask_quantity, slot.multiplier);
            slot.ask_quantity = '0;
          end else begin
            amount = side_notional(slot.bid_price, slot.bid_quantity, slot.multiplier);
            slot.bid_quantity = '0;
          end
          slot.notional -= amount;
          slot.version_closed = 1'b1;
          credit(account, amount);
        end
      end else if (kind_type == ReportAck) begin
        if (report_reference == slot.version) slot.version_closed = 1'b1;
      end
      put_slot(key, slot);
      free_slot_if_idle(key, r);
    end else begin
      longint okey;
      order_t order;
      bit [63:0] amount;
      okey = order_key(account, report_reference);
      if (!orders.exists(okey)) begin
        count(CountReportsUnknown, r + ReportRefusedCountDelay);
        return;
      end
      order = orders[okey];
      key   = slot_key(account, order.instrument);
      slot  = slot_or_empty(key);
      if (kind_type == ReportFill) begin
        bit [15:0] taken;
        move_position(slot, order.sell ? -longint'(quantity) : longint'(quantity), r);
        taken  = (quantity > order.quantity) ? order.quantity : quantity;
        amount = side_notional(order.price, taken, order.multiplier);
        if (amount > order.notional) amount = order.notional;
        order.quantity -= taken;
        order.notional -= amount;
        if (order.sell) slot.open_sell -= longint'(taken);
        else slot.open_buy -= longint'(taken);
        slot.open_notional -= amount;
        credit(account, amount);
        if (order.quantity == 0) orders.delete(okey);
        else orders[okey] = order;
      end else if (kind_type == ReportCancel || kind_type == ReportReject) begin
        if (order.sell) slot.open_sell -= longint'(order.quantity);
        else slot.open_buy -= longint'(order.quantity);
        slot.open_notional -= order.notional;
        credit(account, order.notional);
        orders.delete(okey);
      end
      put_slot(key, slot);
      free_slot_if_idle(key, r);
    end
  endfunction

endclass

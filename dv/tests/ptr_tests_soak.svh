// Long mixed random run, every output judged by the model

// Epochs of a run: CI runs the short length, +SOAK=long or +SOAK=<epochs> runs longer. The
// large build simulates about three times slower, so its short run has fewer epochs.
localparam int SoakEpochsShort = (LaneCount > 1) ? 3 : 8;
localparam int SoakEpochsLong = 150;
localparam int SoakQueueBeats = 16;
localparam int SoakQuietLimit = 20000;
localparam int SoakEpochBudget = 400000;
localparam int SoakRecentOrders = 48;
localparam int SoakBadInstruments = 3;
localparam int SoakWatchdogPeriod = 1200;
localparam int SoakMdInstrumentsMin = 3;
localparam int SoakMdJitter = 8;

// Instrument row as the run configured it
typedef struct {
  int ref_price;
  int unsigned band;
  int unsigned multiplier;
  int unsigned max_qty;
  longint unsigned max_notional;
  int unsigned tick_class;
  bit restricted;
  bit configured;
  bit md_collar;
} soak_instr_t;

// Account row as the run configured it
typedef struct {
  longint unsigned gross;
  int unsigned long_limit;
  int unsigned short_limit;
  bit mode;
  bit configured;
} soak_acct_t;

// Single order the trading engine sent
typedef struct {
  int unsigned account;
  int unsigned session;
  int unsigned client;
  int unsigned instrument;
  int unsigned side;
} soak_order_t;

class ptr_soak;
  ptr_env env;

  // Run knobs, drawn once per seed
  int epochs;
  int unsigned instrument_ids[$];
  int unsigned bad_instruments[SoakBadInstruments];
  soak_instr_t instr_cfg[int unsigned];
  int unsigned account_ids[$];
  soak_acct_t acct_cfg[int unsigned];
  bit report_account[int unsigned];
  int unsigned spare_account;

  // Instruments whose collar comes from market data, and the maximum age of their prices
  int unsigned md_ids[$];
  bit on_market_data[int unsigned];
  int unsigned md_max_age;

  // Epoch knobs, drawn again for every epoch
  int messages;
  int gap_inside;
  int gap_between;
  int full_load_percent;
  int mass_quote_percent;
  int new_order_percent;
  int cancel_percent;
  int replace_percent;
  int long_quote_percent;
  int bad_entry_percent;
  int header_error_percent;
  int framing_percent;
  int sequence_percent;
  int update_period;
  int report_period;
  int reports_per_round;
  int order_reports_per_round;
  int unknown_report_percent;
  int md_period;
  int md_burst;
  int md_clear_percent;

  // Cases the default run keeps apart, brought together epoch by epoch in the wide run. The
  // default run draws none of them, so its seeds see the same stimulus as before.
  bit wide;
  bit knob_quote_reports;
  bit knob_open_registers;
  bit knob_overlapping_kills;
  bit knob_open_kills;
  bit knob_queued_accounts;

  // Beats taken from the engine while a direct register is written inside a message
  beat_t held_beats[$];

  // Control between the processes of an epoch
  bit hold_traffic;
  bit hold_reports;
  bit updating;
  bit traffic_done;
  bit heartbeats;
  int observed;

  // Orders and keys named so far
  soak_order_t reported_orders[$];
  soak_order_t replace_orders[$];
  bit replace_keys[longint];
  live_order_t replace_live[longint];
  bit named[int unsigned][int unsigned];

  // What the run did, for the log
  int stats[string];

  function new(ptr_env env);
    string length;
    this.env = env;
    epochs = SoakEpochsShort;
    if ($value$plusargs("SOAK=%s", length)) begin
      if (length == "long") epochs = SoakEpochsLong;
      else if (length.atoi() > 0) epochs = length.atoi();
    end
  endfunction

  function void count(string what, int n = 1);
    if (!stats.exists(what)) stats[what] = 0;
    stats[what] += n;
  endfunction

  // Run knobs: instruments, accounts and their roles
  function void draw_run();
    int unsigned id;
    int accounts = 6 + $urandom_range(6);
    int instruments = 16 + $urandom_range(16);
    int md_count;

    // Half the instruments low, so keys share slot sets and banks, half anywhere
    while (instrument_ids.size() < instruments) begin
      id = (instrument_ids.size() % 2 == 0) ? $urandom_range(63) :
          $urandom_range(InstrumentCount - 1);
      if (instr_cfg.exists(id)) continue;
      instr_cfg[id] = draw_instrument(instrument_ids.size() == 0);
      instrument_ids.push_back(id);
    end
    // A handful of them take their collar from market data
    md_count = SoakMdInstrumentsMin + $urandom_range(2);
    for (int i = 1; i <= md_count; i++) begin
      instr_cfg[instrument_ids[i]].md_collar = 1'b1;
      md_ids.push_back(instrument_ids[i]);
      on_market_data[instrument_ids[i]] = 1'b1;
    end
    md_max_age = $urandom_range(3);
    bad_instruments[0] = InstrumentCount + $urandom_range(100);
    do bad_instruments[1] = $urandom_range(InstrumentCount - 1);
    while (instr_cfg.exists(bad_instruments[1]));
    bad_instruments[2] = 32'hffff_fff0 + $urandom_range(15);

    // The first accounts take quote reports, so they stay in neutralize mode and never see a
    // framing error
    while (account_ids.size() < accounts) begin
      id = $urandom_range(AccountCount - 1);
      if (acct_cfg.exists(id)) continue;
      acct_cfg[id] = draw_account();
      if (account_ids.size() < 2 + accounts / 4) begin
        report_account[id] = 1'b1;
        acct_cfg[id].mode  = ModeNeutralize;
      end
      account_ids.push_back(id);
    end
    do spare_account = $urandom_range(AccountCount - 1); while (acct_cfg.exists(spare_account));
  endfunction

  function soak_instr_t draw_instrument(bit negative);
    soak_instr_t row;
    row.ref_price = negative ? -8 * (250 + $urandom_range(250)) : 8 * (125 + $urandom_range(500));
    row.band = 8 * (4 + $urandom_range(28));
    row.multiplier = 1 + $urandom_range(3);
    row.max_qty = 200 + $urandom_range(1800);
    row.max_notional = ($urandom_range(3) == 0) ?
        64'(row.ref_price < 0 ? -row.ref_price : row.ref_price) * row.max_qty * row.multiplier / 2 :
        64'd1 << 40;
    row.tick_class = $urandom_range(3);
    row.restricted = ($urandom_range(19) == 0);
    row.configured = 1'b1;
    row.md_collar = 1'b0;
    return row;
  endfunction

  function soak_acct_t draw_account();
    soak_acct_t row;
    case ($urandom_range(3))
      0: row.gross = 64'd1 << 40;
      1: row.gross = 64'(1_000_000 + $urandom_range(19_000_000));
      default: row.gross = 64'(50_000_000) + 64'($urandom_range(450_000_000));
    endcase
    row.long_limit = ($urandom_range(2) == 0) ? 32'h7fff_ffff : 1000 + $urandom_range(50_000);
    row.short_limit = ($urandom_range(2) == 0) ? 32'h7fff_ffff : 1000 + $urandom_range(50_000);
    row.mode = $urandom_range(1);
    row.configured = 1'b1;
    return row;
  endfunction

  // Epoch knobs, scalar and drawn with $urandom
  function void draw_epoch(int epoch);
    messages = 60 + $urandom_range(140);
    gap_inside = $urandom_range(3);
    gap_between = $urandom_range(8);
    full_load_percent = ($urandom_range(3) == 0) ? 100 : $urandom_range(40);
    mass_quote_percent = 30 + $urandom_range(40);
    new_order_percent = 10 + $urandom_range(20);
    cancel_percent = 3 + $urandom_range(10);
    replace_percent = 3 + $urandom_range(12);
    long_quote_percent = $urandom_range(12);
    bad_entry_percent = $urandom_range(25);
    header_error_percent = $urandom_range(6);
    framing_percent = $urandom_range(5);
    sequence_percent = $urandom_range(4);
    update_period = 100 + $urandom_range(600);
    report_period = 20 + $urandom_range(60);
    reports_per_round = $urandom_range(4);
    order_reports_per_round = $urandom_range(2);
    unknown_report_percent = $urandom_range(15);
    md_period = 4 + $urandom_range(200);
    md_burst = 1 + $urandom_range(6);
    md_clear_percent = $urandom_range(4);
    env.egress.ready_percent = ($urandom_range(2) == 0) ? 100 : 20 + $urandom_range(80);
    env.notices.ready_percent = ($urandom_range(2) == 0) ? 100 : 10 + $urandom_range(90);
    env.dma.ready_percent = ($urandom_range(2) == 0) ? 100 : 10 + $urandom_range(90);
    env.exchange.delay_max = $urandom_range(12);
    if (wide) begin
      knob_quote_reports = $urandom_range(1);
      knob_open_registers = $urandom_range(1);
      knob_overlapping_kills = $urandom_range(1);
      knob_open_kills = $urandom_range(1);
      knob_queued_accounts = $urandom_range(1);
      $display("soak epoch %0d knobs: quote reports to every account %0b, registers during messages %0b, overlapping kills %0b, messages open at kills %0b, account updates behind others %0b",
               epoch, knob_quote_reports, knob_open_registers, knob_overlapping_kills,
               knob_open_kills, knob_queued_accounts);
    end
    $display("soak epoch %0d at edge %0d: %0d messages, gaps %0d/%0d, full load %0d%%, ready %0d/%0d/%0d%%, market data every %0d cycles",
             epoch, env.edge_now(), messages, gap_inside, gap_between, full_load_percent,
             env.egress.ready_percent, env.notices.ready_percent, env.dma.ready_percent,
             md_period);
  endfunction

  // Configuration, after every reset
  task configure();
    env.host.enable_sessions((1 << SessionCount) - 1);
    env.default_tick_classes();
    foreach (instrument_ids[i]) commit_instrument(instrument_ids[i]);
    foreach (account_ids[i]) commit_account(account_ids[i]);
    env.host.cfg_md_max_age(md_max_age);
    env.cycles(16);
    env.audit_ring(64'h0000_0020_0000_0000, 32'h0010_0000);
  endtask

  task commit_instrument(int unsigned id);
    soak_instr_t row = instr_cfg[id];
    env.host.cfg_instr(id, row.ref_price, row.band, row.multiplier, row.max_qty, row.max_notional,
                       row.tick_class, row.restricted, row.configured, row.md_collar);
  endtask

  // The latency figures of an account are measured only while its mode is settled
  task commit_account(int unsigned id);
    soak_acct_t row = acct_cfg[id];
    env.host.cfg_acct(id, row.gross, row.long_limit, row.short_limit, row.mode, row.configured);
    env.mode_of.delete(id);
  endtask

  function void settle_modes();
    foreach (account_ids[i]) env.mode_of[account_ids[i]] = acct_cfg[account_ids[i]].mode;
  endfunction

  // Entries
  function int unsigned pick_instrument();
    return instrument_ids[$urandom_range(instrument_ids.size() - 1)];
  endfunction

  function int aligned(int price);
    return price & ~7;
  endfunction

  function void add_quote(ptr_msg msg, int unsigned account, bit bad);
    int unsigned instrument = pick_instrument();
    soak_instr_t row = instr_cfg[instrument];
    int half = int'(row.band / 16);
    int bid = aligned(row.ref_price - 8 * $urandom_range(half));
    int ask = aligned(row.ref_price + 8 * $urandom_range(half, 1));
    int unsigned bid_qty = $urandom_range(row.max_qty);
    int unsigned ask_qty = $urandom_range(row.max_qty);
    if (report_account.exists(account)) begin
      bid_qty = bid_qty / 8;
      ask_qty = ask_qty / 8;
    end
    if ($urandom_range(9) == 0) bid_qty = 0;
    else if ($urandom_range(9) == 0) ask_qty = 0;
    if (bad) begin
      case ($urandom_range(8))
        0: bid = aligned(row.ref_price - int'(row.band)) - 8;
        1: ask = ask + 1;
        2: bid_qty = row.max_qty + 1 + $urandom_range(10);
        3: bid = ask + 8;
        4: bid = ask;
        5: instrument = bad_instruments[$urandom_range(SoakBadInstruments - 1)];
        6: ask_qty = row.max_qty;
        7: ask = aligned(row.ref_price + int'(row.band)) + 8;
        default: begin
          bid_qty = 0;
          ask_qty = 0;
        end
      endcase
    end
    named[account][instrument] = 1'b1;
    msg.add_quote(instrument, bid, ask, bid_qty, ask_qty);
  endfunction

  function void add_order(ptr_msg msg, int unsigned account, int unsigned instrument,
                          int unsigned side, bit bad);
    soak_instr_t row = instr_cfg[instrument_ids[0]];
    int price;
    int unsigned qty;
    if (instr_cfg.exists(instrument)) row = instr_cfg[instrument];
    price = aligned(row.ref_price + 8 * ($urandom_range(row.band / 4) - int'(row.band / 8)));
    qty = $urandom_range(row.max_qty / 4, 1);
    if (bad) begin
      case ($urandom_range(3))
        0: price = aligned(row.ref_price + int'(row.band)) + 8;
        1: price = price + 1;
        2: qty = row.max_qty + 1;
        default: qty = row.max_qty;
      endcase
    end
    named[account][instrument] = 1'b1;
    msg.add_order(instrument, price, qty, side, $urandom_range(255), $urandom());
  endfunction

  // Messages
  function int unsigned pick_account();
    int unsigned pick = $urandom_range(99);
    if (pick < 2) return spare_account;
    if (pick < 3) return AccountCount + $urandom_range(100);
    return account_ids[$urandom_range(account_ids.size() - 1)];
  endfunction

  function int unsigned quote_count();
    if ($urandom_range(99) < long_quote_percent) return $urandom_range(256, 64);
    if ($urandom_range(3) == 0) return $urandom_range(63, 9);
    return $urandom_range(8, 1);
  endfunction

  function void remember(ref soak_order_t list[$], input soak_order_t order);
    list.push_back(order);
    if (list.size() > SoakRecentOrders) void'(list.pop_front());
  endfunction

  function ptr_msg build_message(int unsigned account, int unsigned session);
    int unsigned pick = $urandom_range(99);
    bit bad = $urandom_range(99) < bad_entry_percent;
    bit duplicate;
    ptr_msg msg;
    soak_order_t order;
    if (pick < mass_quote_percent) begin
      msg = env.engine.mass_quote(session, account);
      repeat (quote_count()) add_quote(msg, account, $urandom_range(99) < bad_entry_percent);
      count("mass quote");
      if (msg.entries.size() > 64) count("mass quote over 64 entries");
      return msg;
    end
    pick -= mass_quote_percent;
    if (pick < new_order_percent) begin
      order.account = account;
      order.session = session;
      order.client = fresh_client();
      order.instrument = ($urandom_range(29) == 0) ? bad_instruments[$urandom_range(1)] :
          pick_instrument();
      order.side = $urandom_range(1);

      // A duplicate of a recent order now and then
      duplicate = $urandom_range(24) == 0 && reported_orders.size() > 0;
      if (duplicate) begin
        soak_order_t earlier = reported_orders[$urandom_range(reported_orders.size() - 1)];
        order.account = earlier.account;
        order.client = earlier.client;
        account = earlier.account;
        count("duplicate order");
      end
      msg = env.engine.make(TypeNewOrder, session, account);
      msg.client = order.client;

      // A side byte other than 0 and 1 now and then, which fails SIDE
      if ($urandom_range(29) == 0) begin
        add_order(msg, account, order.instrument, 2 + $urandom_range(253), bad);
        count("order side byte past 1");
      end else begin
        add_order(msg, account, order.instrument, order.side, bad);
      end

      // Orders that the host may replace get no exchange report until the epoch ends
      if (!duplicate && $urandom_range(2) == 0) begin
        remember(replace_orders, order);
        replace_keys[64'({account[15:0], order.client})] = 1'b1;
      end else begin
        remember(reported_orders, order);
      end
      count("new order");
      return msg;
    end
    pick -= new_order_percent;
    if (pick < cancel_percent) begin
      msg = env.engine.make(TypeCancel, session, account);
      if (reported_orders.size() > 0 && $urandom_range(4) != 0) begin
        order = reported_orders[$urandom_range(reported_orders.size() - 1)];
        msg.account = order.account;
        msg.client = order.client;
      end else begin
        msg.client = $urandom();
      end
      count("cancel");
      return msg;
    end
    pick -= cancel_percent;
    if (pick < replace_percent && replace_orders.size() > 0) begin
      order = replace_orders[$urandom_range(replace_orders.size() - 1)];
      msg = env.engine.make(TypeReplace, order.session, order.account);
      msg.client = order.client;

      // Another instrument or side, or an id that was never sent, now and then
      case ($urandom_range(15))
        0: order.instrument = pick_instrument();
        1: order.side = 1 - order.side;
        2: msg.client = $urandom();
        default: ;
      endcase
      add_order(msg, order.account, order.instrument, order.side, bad);
      count("replace");
      return msg;
    end
    msg = env.engine.mass_cancel(session, account);
    count("mass cancel");
    return msg;
  endfunction

  // Header faults: type, count, session and account; returns 1 when the sequence is not taken
  function bit header_fault(ptr_msg msg);
    case ($urandom_range(4))
      0: begin
        msg.msg_type = ($urandom_range(1) == 0) ? 0 : 6 + $urandom_range(249);
        count("type error");
        return 1'b1;
      end
      1: begin
        msg.count_fixed = 1'b1;
        case (msg.msg_type)
          TypeMassQuote: msg.count = ($urandom_range(1) == 0) ? 0 : 257 + $urandom_range(100);
          TypeCancel, TypeMassCancel: msg.count = 1 + $urandom_range(3);
          default: msg.count = ($urandom_range(1) == 0) ? 0 : 2;
        endcase
        count("count error");
        return 1'b0;
      end
      2: begin
        msg.session = SessionCount + $urandom_range(3);
        count("unknown session");
        return 1'b0;
      end
      default: begin
        msg.account = spare_account;
        count("unconfigured account");
        return 1'b0;
      end
    endcase
  endfunction

  task send_one();
    int unsigned account = pick_account();
    int unsigned session = $urandom_range(SessionCount - 1);
    ptr_msg msg = build_message(account, session);
    bit restore_sequence = 1'b0;
    int unsigned expected = 0;

    if ($urandom_range(99) < header_error_percent) restore_sequence = header_fault(msg);

    // Framing faults on accounts that take no quote reports, whose restores they would meet
    if ($urandom_range(99) < framing_percent &&
        (knob_quote_reports || !report_account.exists(msg.account))) begin
      int total = msg.beat_count();
      msg.frame = frame_e'($urandom_range(3, 1));
      if (msg.frame == FrameShort && total < 2) msg.frame = FrameLong;
      msg.frame_beat = (msg.frame == FrameShort) ? $urandom_range(total - 2) : $urandom_range(total - 1);
      msg.extra_beats = 1 + $urandom_range(3);
      count("framing error");
    end

    // Sequence gaps ahead, and duplicates or stale numbers behind
    if (msg.session < SessionCount) begin
      if (!env.engine.next_sequence.exists(msg.session)) env.engine.next_sequence[msg.session] = 1;
      expected = env.engine.next_sequence[msg.session];
    end
    if ($urandom_range(99) < sequence_percent && msg.session < SessionCount) begin
      msg.seq_fixed = 1'b1;
      if ($urandom_range(1) == 0) begin
        msg.seq_num = expected + 1 + $urandom_range(5);
        count("sequence gap");
      end else begin
        msg.seq_num = expected - 1 - $urandom_range(2);
        restore_sequence = 1'b1;
        count("sequence behind");
      end
    end

    if ($urandom_range(99) < full_load_percent) begin
      msg.gap_before = 0;
      msg.gap_inside = 0;
      env.engine.send(msg, 1);
    end else begin
      env.engine.send(msg);
    end
    if (restore_sequence && msg.session < SessionCount) env.engine.next_sequence[msg.session] = expected;
  endtask

  task traffic();
    int sent = 0;
    env.engine.set_gaps(gap_inside, gap_between);
    while (sent < messages) begin
      if (hold_traffic || env.engine.queue.size() > SoakQueueBeats) begin
        @(posedge env.ctrl.clk);
        continue;
      end
      send_one();
      sent++;
    end
    env.engine.wait_idle();
    traffic_done = 1'b1;
  endtask

  // Exchange: reports on the quotes of report accounts and on the orders nobody replaces
  function void observe_egress();
    while (observed < env.egress.kept.size()) begin
      ptr_rx_msg msg = env.egress.kept[observed++];
      word_t header = msg.header();
      int unsigned account = 32'(header[79:64]);
      int unsigned msg_type = 32'(header[7:0]);
      if (msg_type == TypeMassQuote && !report_account.exists(account) && !knob_quote_reports)
        continue;
      if ((msg_type == TypeNewOrder || msg_type == TypeReplace) &&
          replace_keys.exists(64'({header[79:64], header[127:96]}))) begin
        word_t entry = msg.word(1);
        live_order_t order;
        if (msg.aborted) continue;
        order.session = 32'(header[15:8]);
        order.account = account;
        order.client = header[127:96];
        order.instrument = entry[31:0];
        order.price = entry[63:32];
        order.qty = 32'(entry[79:64]);
        order.side = 32'(entry[80]);
        replace_live[64'({header[79:64], header[127:96]})] = order;
        continue;
      end
      env.exchange.observe(msg);
    end
  endfunction

  function void order_reports(int reports);
    longint keys[$];
    foreach (env.exchange.orders[key]) if (!replace_keys.exists(key)) keys.push_back(key);
    repeat (reports) begin
      longint key;
      live_order_t order;
      int unsigned pick = $urandom_range(9);
      if (keys.size() == 0) return;
      key = keys[$urandom_range(keys.size() - 1)];
      if (!env.exchange.orders.exists(key)) continue;
      order = env.exchange.orders[key];
      if (pick < 5 && order.qty > 1) begin
        int unsigned qty = $urandom_range(order.qty - 1, 1);
        env.exchange.push(env.exchange.build(2, order.session, order.account, order.instrument,
                                             order.side, 1, qty, order.price, order.client));
        order.qty -= qty;
        env.exchange.orders[key] = order;
        count("order fill");
      end else begin
        env.exchange.push(env.exchange.build((pick < 8) ? 3 : 4, order.session, order.account,
                                             order.instrument, order.side, 1, 0, order.price,
                                             order.client));
        env.exchange.orders.delete(key);
        count("order cancel or reject");
      end
    end
  endfunction

  // Fills of an older version, and reports the gate counts as unknown
  function void odd_reports();
    longint keys[$];
    int unsigned account = account_ids[$urandom_range(account_ids.size() - 1)];
    foreach (env.exchange.book[key]) keys.push_back(key);
    case ($urandom_range(7))
      0: begin
        if (keys.size() > 0) begin
          live_quote_t quote = env.exchange.book[keys[$urandom_range(keys.size() - 1)]];
          env.exchange.push(env.exchange.build(2, quote.session, quote.account, quote.instrument,
                                               $urandom_range(1), 0, $urandom_range(20, 1),
                                               quote.bid_price, quote.version ^ 32'h100));
          count("fill of an older version");
        end
      end
      1: env.exchange.push(env.exchange.build(2, 0, AccountCount + $urandom_range(50),
                                              pick_instrument(), 0, 0, 5, 0, 0));
      2: env.exchange.push(env.exchange.build(2, 0, spare_account, pick_instrument(),
                                              $urandom_range(1), 0, 5, 0, 0));
      3: env.exchange.push(env.exchange.build(3, 0, account, 0, 0, 1, 0, 0, $urandom()));
      4: env.exchange.push(env.exchange.build(5 + $urandom_range(250), 0, account,
                                              pick_instrument(), 0, $urandom_range(1), 1, 0, 0));
      5: begin
        if (keys.size() > 0) begin
          live_quote_t quote = env.exchange.book[keys[$urandom_range(keys.size() - 1)]];
          env.exchange.push(env.exchange.build(2 + $urandom_range(1), quote.session, quote.account,
                                               quote.instrument, 2 + $urandom_range(253), 0,
                                               $urandom_range(20, 1), quote.bid_price,
                                               quote.version));
        end
      end
      6: env.exchange.malformed(ShapeBadKeep);
      default: env.exchange.malformed(ShapeBadLast);
    endcase
    count("unknown or malformed report");
  endfunction

  task reports();
    while (!traffic_done) begin
      env.cycles(report_period);
      if (hold_reports) continue;
      observe_egress();
      env.exchange.random_activity(reports_per_round);
      order_reports(order_reports_per_round);
      if ($urandom_range(99) < unknown_report_percent) odd_reports();
      count("report round");
    end
  endtask

  // Market data: bursts of records near each instrument's host price, so that fresh prices
  // judge entries much as the host price does, now and then a clear flag or an instrument past
  // the table
  task market_data();
    while (!traffic_done) begin
      env.cycles(md_period);
      repeat (md_burst) begin
        int unsigned pick = $urandom_range(99);
        int unsigned id = md_ids[$urandom_range(md_ids.size() - 1)];
        int price = aligned(instr_cfg[id].ref_price) + SoakMdJitter * ($urandom_range(2) - 1);
        if (pick < 3) begin
          env.md.push(InstrumentCount + $urandom_range(MdInstrumentLimit - InstrumentCount - 1),
                      $urandom());
          count("market-data record past the table");
        end else if (pick < 6) begin
          env.md.push(pick_instrument(), $urandom());
          count("market-data record for a host-price instrument");
        end else begin
          env.md.push(id, price, $urandom_range(99) < md_clear_percent);
          count("market-data record");
        end
      end
    end
  endtask

  // Table updates of every kind while messages flow
  task updates();
    while (!traffic_done) begin
      int unsigned pick;
      env.cycles(update_period);
      if (traffic_done) continue;
      lock_tables();
      pick = $urandom_range(10);
      if (pick < 5) begin
        int unsigned id = pick_instrument();
        soak_instr_t row = draw_instrument(instr_cfg[id].ref_price < 0);
        row.configured = ($urandom_range(9) != 0);
        row.md_collar = instr_cfg[id].md_collar;

        // The wide run moves the market-data instruments between both sources
        if (wide && on_market_data.exists(id)) begin
          row.md_collar = $urandom_range(1);
          count("collar source update");
        end
        instr_cfg[id] = row;
        commit_instrument(id);
        count("instrument update");
      end else if (pick < 8) begin
        int unsigned id = account_ids[$urandom_range(account_ids.size() - 1)];
        soak_acct_t row = draw_account();

        // An account update waits for an empty queue, so two never apply on consecutive edges,
        // unless the wide run's knob queues it behind others
        while (env.model.update_q.size() != 0 && !knob_queued_accounts) @(posedge env.ctrl.clk);
        if (env.model.update_q.size() != 0) count("account update behind others");
        if (report_account.exists(id)) row.mode = ModeNeutralize;
        else row.configured = ($urandom_range(11) != 0);
        acct_cfg[id] = row;
        commit_account(id);
        count("account update");
      end else if (pick == 10) begin
        if ($urandom_range(2) == 0) begin
          env.host.md_clear();
          count("market-data clear");
        end else begin
          md_max_age = $urandom_range(3);
          env.host.cfg_md_max_age(md_max_age);
          count("market-data maximum age update");
        end
      end else begin
        bit is_account = $urandom_range(1);
        int unsigned id = is_account ? account_ids[$urandom_range(account_ids.size() - 1)] :
            $urandom_range(SessionCount - 1);
        env.host.cfg_throttle(is_account, id, 50 + $urandom_range(2000), 500 + $urandom_range(20000),
                              $urandom_range(2) != 0);
        count("throttle update");
      end
      updating = 1'b0;
    end
  endtask

  // One process at a time stages and commits table updates
  task lock_tables();
    while (updating) @(posedge env.ctrl.clk);
    updating = 1'b1;
  endtask

  task heartbeat();
    while (heartbeats) begin
      env.host.write(RegHeartbeat, 1);
      env.cycles(SoakWatchdogPeriod / 4);
    end
  endtask

  // Waits until the trading engine is inside a message, for a while at most
  task wait_mid_message(output bit entered);
    entered = 1'b0;
    repeat (3000) begin
      if (env.engine.queue.size() > 0 && env.engine.by_id.exists(env.engine.queue[0].msg_id) &&
          env.engine.by_id[env.engine.queue[0].msg_id].beats_accepted > 0) begin
        entered = 1'b1;
        return;
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // Quiet points
  task pause_traffic();
    hold_traffic = 1'b1;
    env.engine.wait_idle();
  endtask

  task pause_reports();
    hold_reports = 1'b1;
    while (!env.exchange.idle()) @(posedge env.ctrl.clk);
    env.cycles(16);
  endtask

  // No take-back still writing, so quote reports are predictable again
  function bit restores_done();
    return env.model.takebacks.size() == 0;
  endfunction

  task wait_quiet();
    int waited = 0;
    while (!(env.engine.idle() && env.exchange.idle() && env.model.exposure_quiet(env.edge_now()))
           && waited < SoakQuietLimit) begin
      @(posedge env.ctrl.clk);
      waited++;
    end
    env.check(env.model.exposure_quiet(env.edge_now()), $sformatf(
              "no quiet point within %0d cycles at edge %0d", SoakQuietLimit, env.edge_now()));
  endtask

  // Exposure invariant from peeks, for a few accounts of the run at every quiet point. Every key
  // the run named for an account and every slot the model holds for it is peeked.
  task check_exposure(int accounts);
    int unsigned chosen[$];
    foreach (account_ids[i]) chosen.push_back(account_ids[i]);
    chosen.shuffle();
    while (chosen.size() > accounts) void'(chosen.pop_back());
    foreach (chosen[c]) begin
      int unsigned account = chosen[c];
      bit keys[int unsigned];
      longint unsigned exposure = 0;
      longint headroom = 0;
      longint unsigned gross = acct_cfg[account].gross;
      bit first = 1'b1;
      int full_peeks = 0;
      if (named.exists(account)) begin
        bit instruments[int unsigned] = named[account];
        foreach (instruments[i]) keys[i] = 1'b1;
      end
      foreach (env.model.slots[key]) if (int'(key >> 32) == account) keys[32'(key)] = 1'b1;
      if (keys.size() == 0) keys[pick_instrument()] = 1'b1;
      foreach (keys[instrument]) begin
        peek_t result;
        bit full = full_peeks < 3 && $urandom_range(3) == 0;
        env.host.peek(account, instrument, result, full);
        if (full) full_peeks++;
        count("peek");
        if (!result.answered) begin
          env.check(0, $sformatf("account %0d instrument %0d: the block does not answer peeks",
                                 account, instrument));
          return;
        end
        if (result.found) exposure += result.notional + result.open_notional;
        env.check(first || result.headroom == headroom, $sformatf(
                  "account %0d headroom %0d, then %0d with nothing in flight", account, headroom,
                  result.headroom));
        headroom = result.headroom;
        first = 1'b0;
      end
      env.check(headroom == longint'(gross - exposure), $sformatf(
                "account %0d at edge %0d: headroom %0d, gross limit %0d less slot exposure %0d is %0d",
                account, env.edge_now(), headroom, gross, exposure, longint'(gross - exposure)));
      env.check(headroom == env.model.headroom(account) &&
                longint'(exposure) == env.model.exposure(account), $sformatf(
                "account %0d: headroom %0d and exposure %0d, the model has %0d and %0d", account,
                headroom, exposure, env.model.headroom(account), env.model.exposure(account)));
    end
    count("exposure check");
  endtask

  // Counters are compared with the model by the testbench whenever the model knows them
  task read_counters();
    bit [31:0] value;
    for (bit [11:0] addr = RegMsgIn; addr <= RegKillsRefused; addr += 4) env.host.read(addr, value);
    for (bit [11:0] addr = RegMdRecords; addr <= RegMdReference; addr += 4) env.host.read(addr, value);
    env.host.read(RegUpdatesApplied, value);
    env.host.read(RegStatus, value);
    env.host.read(RegKillState, value);
  endtask

  // Memory that a long run would otherwise pile up, dropped at a quiet point
  function void trim();
    observe_egress();
    env.egress.kept.delete();
    env.egress.stream.delete();
    env.notices.kept.delete();
    observed = 0;
    env.clock.at_edge.delete();
    env.engine.sent.delete();
    env.engine.by_id.delete();
  endfunction

  // Everything stopped and drained, then the invariant, the counters and the audit ring
  task quiet_point(string why, int accounts = 2);
    pause_traffic();
    pause_reports();
    lock_tables();
    while (env.model.update_q.size() != 0) @(posedge env.ctrl.clk);
    wait_quiet();
    check_exposure(accounts);
    foreach (md_ids[i]) begin
      md_peek_t result;
      env.host.md_peek(md_ids[i], result);
      env.check(result.answered, $sformatf("market-data peek of instrument %0d not answered",
                                           md_ids[i]));
      count("market-data peek");
    end
    read_counters();
    env.audit.take();
    updating = 1'b0;
    $display("soak quiet point at edge %0d: %s", env.edge_now(), why);
    count("quiet point");
  endtask

  task resume();
    hold_traffic = 1'b0;
    hold_reports = !restores_done();
    while (hold_reports && !traffic_done) begin
      @(posedge env.ctrl.clk);
      hold_reports = !restores_done();
    end
    hold_reports = 1'b0;
  endtask

  // Events, one or two at random points of each epoch

  // A kill of each scope and source. Traffic pauses before the kill, so no message is open up to
  // the abort edge k + 8, and the mass cancels of one kill leave before anything else changes the
  // kill state. The wide run's knobs let traffic run through the kill and add a second kill of
  // another scope while the first one's cancels wait. Traffic pauses around the unkill.
  task kill_event();
    int unsigned source = $urandom_range(3);
    int unsigned scope = $urandom_range(2);
    int unsigned session = $urandom_range(SessionCount - 1);
    int unsigned account = account_ids[$urandom_range(account_ids.size() - 1)];
    longint previous_change = env.model.kill_change_edge;
    int unsigned second_scope;
    int unsigned second_session;
    int unsigned second_account;
    pause_reports();
    if (source >= 2) begin
      heartbeats = 1'b1;
      fork
        heartbeat();
      join_none
      env.host.write(RegWatchdogPeriod, SoakWatchdogPeriod);
      env.cycles(SoakWatchdogPeriod + $urandom_range(SoakWatchdogPeriod));
    end
    if (!knob_open_kills) begin
      pause_traffic();
    end else begin
      count("kill with traffic running");
      if (source < 2) begin
        bit entered;
        wait_mid_message(entered);
        if (entered) count("kill inside a message");
      end
    end
    case (source)
      0: begin
        env.host.kill(scope, session, account);
        count($sformatf("kill of scope %0d", scope));
      end
      1: begin
        env.set_kill_pin(1'b1);
        count("kill pin");
      end
      default: begin
        heartbeats = 1'b0;
        count("watchdog expiry");
      end
    endcase
    while (env.model.kill_change_edge == previous_change) @(posedge env.ctrl.clk);
    $display("soak kill from source %0d, scope %0d, session %0d, account %0d at edge %0d, %s",
             source, scope, session, account, env.model.kill_change_edge,
             env.model.message_open() ? "a message open" : "no message open");

    // A second kill of another scope while the first one's mass cancels still wait
    if (knob_overlapping_kills) begin
      second_scope = $urandom_range(2);
      second_session = $urandom_range(SessionCount - 1);
      second_account = account_ids[$urandom_range(account_ids.size() - 1)];
      env.cycles($urandom_range(12));
      env.host.kill(second_scope, second_session, second_account);
      $display("soak second kill, scope %0d, session %0d, account %0d at edge %0d", second_scope,
               second_session, second_account, env.model.kill_change_edge);
      count("overlapping kill");
    end
    while (env.edge_now() < env.model.kill_change_edge + 9) @(posedge env.ctrl.clk);
    hold_traffic = 1'b0;
    env.cycles(8 + SessionCount + 16 + $urandom_range(400));
    while (env.model.kill_join_q.size() != 0 || env.model.cancels_waiting())
      @(posedge env.ctrl.clk);
    quiet_point("kill active");
    case (source)
      0: env.host.unkill(scope, session, account);
      1: env.set_kill_pin(1'b0);
      default: begin
        env.host.write(RegWatchdogPeriod, 0);
        env.host.unkill(ScopeAll);
      end
    endcase
    if (knob_overlapping_kills) env.host.unkill(second_scope, second_session, second_account);
    env.cycles(12);
    resume();
  endtask

  // Reset between edges with traffic and reports in flight, then the whole configuration again
  task reset_event();
    lock_tables();
    hold_reports = 1'b1;
    hold_traffic = 1'b1;
    env.cycles($urandom_range(30));
    env.reset(1 + $urandom_range(6));
    env.exchange.book.delete();
    env.exchange.orders.delete();
    reported_orders.delete();
    replace_orders.delete();
    replace_live.delete();
    env.wait_init();
    configure();
    settle_modes();
    count("reset");
    updating = 1'b0;
    hold_reports = 1'b0;
    hold_traffic = 1'b0;
  endtask

  // A beat accepted from w - 2 to w + 1 of a direct register write at edge w may see it or not,
  // and the model takes every write at w + 2. The wide run writes inside an open message, so
  // it holds the ingress idle around the write instead: it stops new messages and takes every
  // queued beat after the one the engine has loaded, lets that beat be accepted, and waits two
  // edges more before writing. The held beats go back once the writes have answered.
  task hold_ingress();
    bit entered;
    wait_mid_message(entered);
    hold_traffic = 1'b1;
    @(posedge env.ctrl.clk);
    #(DriveDelay + 1);
    while (env.engine.queue.size() > 1) held_beats.push_front(env.engine.queue.pop_back());
    while (env.engine.queue.size() != 0) @(posedge env.ctrl.clk);
    if (held_beats.size() > 0 && env.engine.by_id[held_beats[0].msg_id].beats_accepted > 0)
      count("register write inside a message");
    env.cycles(2);
  endtask

  task release_ingress();
    foreach (held_beats[i]) env.engine.queue.push_back(held_beats[i]);
    held_beats.delete();
  endtask

  // Direct registers written between messages, or in the wide run inside one with the ingress
  // held around the write
  task register_event();
    bit [31:0] enable = (1 << SessionCount) - 1;
    bit [11:0] written[$];
    if (!knob_open_registers) begin
      pause_traffic();
      env.cycles(2);
    end else begin
      hold_ingress();
      count("register write with traffic running");
    end
    case ($urandom_range(4))
      0: begin
        env.host.set_control($urandom_range(1));
        written.push_back(RegControl);
        count("CONTROL write");
      end
      1: begin
        int unsigned tick_class = $urandom_range(3);
        env.host.set_tick_class(tick_class, 8 * $urandom_range(700), $urandom_range(3),
                                $urandom_range(4));
        written.push_back(RegTickThreshold0 + 12'(8 * tick_class));
        written.push_back(RegTickShift0 + 12'(8 * tick_class));
        count("tick class write");
      end
      2: begin
        if ($urandom_range(1) == 0) enable[$urandom_range(SessionCount - 1)] = 1'b0;
        env.host.enable_sessions(enable);
        written.push_back(RegSessionEnable);
        count("SESSION_ENABLE write");
      end
      3: begin
        env.host.write(RegSeqResync, $urandom_range((1 << SessionCount) - 1));
        written.push_back(RegSeqResync);
        count("SEQ_RESYNC write");
      end
      default: begin
        bit [1:0] resp;
        case ($urandom_range(2))
          0: env.host.reg_write(RegKill, {16'($urandom), 8'($urandom), 5'b0, 2'd3, 1'($urandom)}, resp);
          1: env.host.reg_write(RegKill, {16'($urandom), 8'(SessionCount + $urandom_range(200)), 5'b0,
                                          2'd1, 1'($urandom)}, resp);
          default: env.host.reg_write(RegKill, {16'(AccountCount + $urandom_range(1000)), 8'($urandom),
                                                5'b0, 2'd2, 1'($urandom)}, resp);
        endcase
        env.check(resp == 2'b10, $sformatf("a KILL write of a scope past the build got resp %0d", resp));
        count("refused KILL write");
      end
    endcase

    // No beat may lie where the order is free, since the model takes one order only
    foreach (written[i]) begin
      longint w = env.model.write_edge_of[int'(written[i])];
      env.check(env.model.last_ingress_edge < w - 2, $sformatf(
                "register 0x%03h written at edge %0d, within two edges of a beat at %0d",
                written[i], w, env.model.last_ingress_edge));
    end
    env.cycles(4);
    release_ingress();
    hold_traffic = 1'b0;
  endtask

  // Throttle buckets that some traffic runs into, with the time source stepping both ways
  task throttle_event();
    int steps = 2 + $urandom_range(6);
    lock_tables();
    env.host.cfg_throttle(0, $urandom_range(SessionCount - 1), 20 + $urandom_range(200),
                          500 + $urandom_range(3000));
    env.host.cfg_throttle(1, account_ids[$urandom_range(account_ids.size() - 1)],
                          10 + $urandom_range(100), 200 + $urandom_range(2000));
    updating = 1'b0;
    count("throttle storm");
    repeat (steps) begin
      env.cycles(50 + $urandom_range(300));
      if ($urandom_range(2) == 0) env.clock.step(-longint'($urandom_range(2_000_000)));
      else env.clock.step(longint'($urandom_range(3_000_000)));
      count("time step");
    end
  endtask

  task event_process(int epoch);
    repeat (wide ? 2 + $urandom_range(2) : 1 + $urandom_range(1)) begin
      int unsigned pick = $urandom_range(9);
      env.cycles(200 + $urandom_range(1500));
      if (traffic_done) return;
      if (pick < 3) kill_event();
      else if (pick < 4 && epoch > 0) reset_event();
      else if (pick < 7) register_event();
      else throttle_event();
    end
  endtask

  task run_epoch(int epoch);
    draw_epoch(epoch);
    traffic_done = 1'b0;
    hold_traffic = 1'b0;
    hold_reports = 1'b0;
    if (env.watchdog < env.edge_now() + SoakEpochBudget)
      env.watchdog = env.edge_now() + SoakEpochBudget;
    fork
      traffic();
      reports();
      updates();
      market_data();
      event_process(epoch);
    join
    quiet_point($sformatf("end of epoch %0d", epoch), 3);

    // The orders kept for replaces leave by exchange cancels while nothing else is in flight
    observe_egress();
    foreach (replace_live[key]) begin
      live_order_t order = replace_live[key];
      env.exchange.push(env.exchange.build(3, order.session, order.account, order.instrument,
                                           order.side, 1, 0, order.price, order.client));
      count("order kept for replaces cancelled");
    end
    replace_live.delete();
    replace_orders.delete();
    replace_keys.delete();
    env.cycles(40);
    wait_quiet();
    settle_modes();

    // The last epoch's messages stay for the testbench's own exposure check at the end
    if (epoch < epochs - 1) trim();
  endtask

  task run();
    env.reset();
    env.wait_init();
    draw_run();
    configure();
    settle_modes();
    $display("soak: %0d epochs, %0d instruments (%0d on market data, maximum age %0d), %0d accounts (%0d take quote reports)",
             epochs, instrument_ids.size(), md_ids.size(), md_max_age, account_ids.size(),
             report_account.size());
    for (int epoch = 0; epoch < epochs; epoch++) run_epoch(epoch);
    quiet_point("end of run", account_ids.size());
    begin
      bit [31:0] records;
      bit [31:0] drops;
      bit [31:0] clears;
      bit [31:0] reference;
      env.host.md_counters(records, drops, clears, reference);
      $display("soak: market data since the last reset: %0d records, %0d dropped, %0d clears, %0d entries rejected with REFERENCE",
               records, drops, clears, reference);
    end
    foreach (stats[what]) $display("soak: %0d %s", stats[what], what);
    $display("soak: %0d model predictions were not exact", env.model.unpredictable);
    env.check(stats.exists("quiet point") && stats.exists("peek"),
              "the run reached no quiet point with peeks");
  endtask
endclass

task automatic test_soak(ptr_env env);
  ptr_soak soak = new(env);
  soak.run();
endtask

task automatic test_soak_wide(ptr_env env);
  ptr_soak soak = new(env);
  soak.wide = 1'b1;
  soak.run();
endtask

// Direct register writes that land while a message is in flight

// The beats accepted from w + 2 on see a write at edge w, those before w - 2 do not
localparam int OrderSeenFrom = 2;
localparam int OrderWindowFirst = -2;

localparam int OrderBeats = 12;
localparam int OrderProbeBeat = 7;
localparam int OrderDelays = 14;
localparam int OrderCarrierBeats = 8;
localparam int OrderOddPrice = 999;
localparam bit [11:0] OrderTickThreshold = RegTickThreshold0 + 12'(8 * 3);
localparam bit [11:0] OrderTickShift = RegTickShift0 + 12'(8 * 3);

typedef enum int {
  OrderControl,
  OrderTick,
  OrderSessionEnable,
  OrderSeqResync
} order_kind_e;

// One case: the register written while its probe is in flight, and whether the probe is
// rejected when it sees the write
typedef struct {
  order_kind_e kind;
  int step;
  int unsigned account;
  int delay;
  bit [11:0] addr;
  bit [31:0] data;
  bit rejects_after;
} order_case_t;

function automatic string signed_offset(longint offset);
  return $sformatf("w %s %0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
endfunction

// CONTROL toggles reject_locked. Tick class 3 steps through four states: any price, even prices
// from 0 up, even prices from 2000 up, and even prices from 0 up again. SESSION_ENABLE clears and
// sets session 1 in turn, and SEQ_RESYNC forgets its sequence.
function automatic order_case_t order_case(order_kind_e kind, int step, int unsigned account,
                                           int delay);
  order_case_t item;
  bit [31:0] all = (1 << SessionCount) - 1;
  item.kind = kind;
  item.step = step;
  item.account = account;
  item.delay = delay;
  case (kind)
    OrderControl: begin
      item.addr = RegControl;
      item.data = 32'(step % 2 == 0);
      item.rejects_after = (step % 2 == 0);
    end
    OrderTick: begin
      case (step % 4)
        0: {item.addr, item.data} = {OrderTickShift, 32'h0000_0100};
        1: {item.addr, item.data} = {OrderTickThreshold, 32'd2000};
        2: {item.addr, item.data} = {OrderTickThreshold, 32'd0};
        default: {item.addr, item.data} = {OrderTickShift, 32'h0000_0000};
      endcase
      item.rejects_after = (step % 4 == 0) || (step % 4 == 2);
    end
    OrderSessionEnable: begin
      item.addr = RegSessionEnable;
      item.data = (step % 2 == 0) ? (all & ~32'd2) : all;
      item.rejects_after = (step % 2 == 0);
    end
    default: begin
      item.addr = RegSeqResync;
      item.data = 2;
      item.rejects_after = 1'b0;
    end
  endcase
  return item;
endfunction

function automatic string order_case_name(ptr_env env, order_case_t item);
  string names[4] = '{"CONTROL", "tick class", "SESSION_ENABLE", "SEQ_RESYNC"};
  string mode = (env.mode_of[item.account] == ModeReject) ? "reject" : "neutralize";
  return $sformatf("%s write %0d, %s mode, delay %0d", names[item.kind], item.step, mode,
                   item.delay);
endfunction

// The state before the write, set while nothing is in flight. A probe on session 1 that checks
// the sequence follows a message that makes its expected number known.
task automatic order_state_before(ptr_env env, order_case_t item, output int unsigned behind);
  bit [31:0] all = (1 << SessionCount) - 1;
  behind = 0;
  case (item.kind)
    OrderControl: env.host.set_control(item.step % 2 != 0);
    OrderTick: begin
      env.host.write(OrderTickThreshold, (item.step % 4 == 2) ? 2000 : 0);
      env.host.write(OrderTickShift, (item.step % 4 == 0) ? 32'h0 : 32'h0000_0100);
    end
    OrderSessionEnable: begin
      env.host.enable_sessions((item.step % 2 == 0) ? all : (all & ~32'd2));
      env.host.write(RegSeqResync, 2);
    end
    default: begin
      env.host.enable_sessions(all);
      env.host.write(RegSeqResync, 2);
      env.cycles(4);
      behind = 500 + 10 * item.step;
      void'(seq_msg(env, 1, behind));
      env.drain();
    end
  endcase
  env.cycles(8);
endtask

// The message that carries the probe. For CONTROL and the tick class it is one mass quote whose
// probe beat alone holds locked quotes or odd prices. For the header registers a carrier on
// session 0 sets the pace and a one-entry mass quote on session 1 follows it, with a sequence
// behind the expected one for SEQ_RESYNC.
function automatic ptr_msg order_messages(ptr_env env, order_case_t item, int unsigned behind,
                                          output ptr_msg pacer, output int probe_beat);
  ptr_msg msg;
  if (item.kind == OrderControl || item.kind == OrderTick) begin
    msg = env.engine.mass_quote(0, item.account);
    for (int p = 1; p < OrderBeats * LaneCount; p++) begin
      if (p / LaneCount != OrderProbeBeat) msg.add_quote(p % 16, 990, 1010, 10, 10);
      else if (item.kind == OrderTick) msg.add_quote(p % 16, OrderOddPrice, OrderOddPrice + 2, 10, 10);
      else msg.add_quote(p % 16, 1000, 1000, 10, 10);
    end
    env.engine.send(msg);
    pacer = msg;
    probe_beat = OrderProbeBeat;
    return msg;
  end
  pacer = env.engine.mass_quote(0, 0);
  add_valid_quotes(pacer, OrderCarrierBeats * LaneCount - 1);
  msg = env.engine.mass_quote(1, item.account);
  msg.add_quote(3, 990, 1010, 10, 10);
  if (item.kind == OrderSeqResync) begin
    msg.seq_num = behind - 1;
    msg.seq_fixed = 1;
  end
  env.engine.send(pacer);
  env.engine.send(msg);
  probe_beat = 0;
  return msg;
endfunction

// One write during a message. The model first takes the write to reach the beats accepted from
// w + 2 on. The specification leaves the beats from w - 2 to w + 1 free, so when the model
// disagrees the case runs again after a reset with the write reaching them from w - 2 on.
// Outside the window both choices give one outcome, so a case passes only on the right one.
task automatic order_write_case(ptr_env env, order_case_t item);
  int lags[2] = '{OrderSeenFrom, OrderWindowFirst};
  string what = order_case_name(env, item);
  env.model.trial = 1'b1;
  for (int attempt = 0; attempt < 2; attempt++) begin
    ptr_msg msg;
    ptr_msg pacer;
    ptr_rx_msg notice;
    int unsigned behind;
    int probe_beat;
    longint offset;
    bit seen;
    if (attempt > 0) begin
      env.bring_up();
      env.engine.set_full_load();
    end
    env.model.direct_seen_lag = lags[attempt];
    env.model.trial_errors = 0;
    order_state_before(env, item, behind);

    msg = order_messages(env, item, behind, pacer, probe_beat);
    env.engine.wait_accepted(pacer, 1);
    env.cycles(item.delay);
    env.host.write(item.addr, item.data);
    env.drain();

    offset = msg.first_edge + probe_beat - env.model.write_edge_of[int'(item.addr)];
    notice = env.notices.find(msg.header());
    if (notice != null) notice.matched = 1;
    seen = (notice != null) == item.rejects_after;
    env.check(pacer.last_edge - pacer.first_edge == pacer.beat_count() - 1 &&
              (msg == pacer || msg.first_edge == pacer.last_edge + 1),
              {what, ": the probe was not accepted at full load"});
    if (env.model.trial_errors == 0) begin
      string outcome = seen ? "sees the write" : "does not see the write";
      $display("register order: %s, probe beat at %s %s, model edge %s", what,
               signed_offset(offset), outcome, signed_offset(lags[attempt]));
      if (offset >= OrderSeenFrom)
        env.check(seen, $sformatf("%s: the beat at %s missed the write", what,
                                  signed_offset(offset)));
      if (offset < OrderWindowFirst)
        env.check(!seen, $sformatf("%s: the beat at %s saw the write", what,
                                   signed_offset(offset)));
      env.model.trial = 1'b0;
      env.model.direct_seen_lag = OrderSeenFrom;
      return;
    end
    $display("register order: %s, probe beat at %s, %0d disagreements with the model edge at %s",
             what, signed_offset(offset), env.model.trial_errors, signed_offset(lags[attempt]));
  end
  env.model.trial = 1'b0;
  env.model.direct_seen_lag = OrderSeenFrom;
  env.test_errors++;
  $error("register order: %s agrees with the model at neither end of the window", what);
  env.bring_up();
  env.engine.set_full_load();
endtask

// CONTROL and the tick class written at every offset around a probe beat, in both modes
task automatic test_reg_order_entries(ptr_env env);
  int step = 0;
  env.bring_up();
  env.watchdog = env.edge_now() + 2_000_000;
  env.engine.set_full_load();
  for (int kind = OrderControl; kind <= OrderTick; kind++) begin
    for (int delay = 0; delay < OrderDelays; delay++) begin
      for (int account = 0; account < 4; account += 2) begin
        order_write_case(env, order_case(order_kind_e'(kind), step, account, delay));
        step++;
      end
    end
  end
  finish_checks(env);
endtask

// SESSION_ENABLE and SEQ_RESYNC written at every offset around the first beat of a message,
// and while it is open
task automatic test_reg_order_headers(ptr_env env);
  int step = 0;
  env.bring_up();
  env.watchdog = env.edge_now() + 2_000_000;
  env.engine.set_full_load();
  for (int kind = OrderSessionEnable; kind <= OrderSeqResync; kind++) begin
    for (int delay = 0; delay < OrderCarrierBeats + 4; delay++) begin
      order_write_case(env, order_case(order_kind_e'(kind), step, (step % 4 < 2) ? 1 : 3, delay));
      step++;
    end
  end
  finish_checks(env);
endtask

// AUDIT_CONTROL.enable written at edge w decides for the records made at w + 1 and later. One-beat
// mass cancels at full load make a record at every edge t + 6 around the write, first with audit
// turned off and then on again. The records in the ring must be those of the messages made on
// the enabled side of the write, by sequence, and the model's, byte for byte.
localparam int AuditEdgeMessages = 16;
localparam int AuditEdgeMiddle = 8;
localparam longint unsigned AuditEdgeBase = 64'h0000_0002_0000_0000;
localparam int unsigned AuditEdgeSize = 4096;

task automatic audit_enable_case(ptr_env env, longint delay, bit enable);
  ptr_msg msgs[$];
  bit [31:0] head_before;
  bit [31:0] head_after;
  longint start;
  longint planned;
  longint w;
  int expected[$];
  int seen = 0;
  string what = enable ? "audit turned on" : "audit turned off";
  env.host.read(RegAuditHead, head_before);
  env.engine.wait_idle();
  wait_edge(env, env.edge_now() + 1);
  start = env.edge_now();

  // Message m is taken at start + 1 + m and its record is made at start + 7 + m
  for (int m = 0; m < AuditEdgeMessages; m++) begin
    ptr_msg msg = env.engine.mass_cancel(m % SessionCount, 0);
    msg.gap_before = 0;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    msgs.push_back(msg);
  end
  planned = start + 7 + AuditEdgeMiddle;
  wait_edge(env, planned - delay);
  env.host.write(RegAuditControl, 32'(enable));
  w = env.model.write_edge_of[int'(RegAuditControl)];
  finish_checks(env);
  env.check(w == planned, $sformatf("%s: AUDIT_CONTROL written at edge %0d, wanted %0d", what, w,
                                    planned));
  foreach (msgs[m]) begin
    longint made = msgs[m].last_edge + 6;
    env.check(msgs[m].first_edge == start + 1 + m && msgs[m].last_edge == msgs[m].first_edge,
              $sformatf("%s: message %0d taken at edge %0d, wanted %0d", what, m,
                        msgs[m].first_edge, start + 1 + m));
    if ((made > w) == enable) expected.push_back(m);
  end

  // The records written since the burst started, one 32-byte record a message
  env.host.read(RegAuditHead, head_after);
  for (int unsigned offset = head_before; offset != head_after;
       offset = (offset + 32) % AuditEdgeSize) begin
    bit [7:0] session = env.audit.ring_byte(offset + 9);
    bit [31:0] seq_num;
    for (int b = 0; b < 4; b++) seq_num[8*b+:8] = env.audit.ring_byte(offset + 12 + b);
    if (seen < expected.size()) begin
      ptr_msg msg = msgs[expected[seen]];
      env.check(session == msg.session && seq_num == msg.seq_num, $sformatf(
                "%s: record %0d is session %0d sequence %0d, expected message %0d (session %0d sequence %0d, made at w %s %0d)",
                what, seen, session, seq_num, expected[seen], msg.session, msg.seq_num,
                (msg.last_edge + 6 < w) ? "-" : "+",
                (msg.last_edge + 6 < w) ? w - msg.last_edge - 6 : msg.last_edge + 6 - w));
    end
    seen++;
  end
  env.check(seen == expected.size(), $sformatf("%s: %0d records written, expected %0d", what, seen,
                                               expected.size()));
  $display("%s at edge %0d: %0d records of %0d messages made from w - %0d to w + %0d", what, w,
           seen, AuditEdgeMessages, w - (start + 7), start + 6 + AuditEdgeMessages - w);
endtask

task automatic test_audit_enable_edge(ptr_env env);
  longint delay;
  env.bring_up();
  env.audit_ring(AuditEdgeBase, AuditEdgeSize);
  write_delay(env, delay);
  audit_enable_case(env, delay, 1'b0);
  audit_enable_case(env, delay, 1'b1);
  audit_enable_case(env, delay, 1'b0);
  audit_enable_case(env, delay, 1'b1);
endtask

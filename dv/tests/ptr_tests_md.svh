// Market-data reference prices: visibility, age, clears, peeks and the collar source

localparam int unsigned MdFirst = 40;
localparam int MdInstruments = 8;
localparam int unsigned MdBand = 100;
localparam int MdLongAge = 1000;
localparam int MdCaseSpacing = 40;
localparam int MdLongBeats = (256 + LaneCount) / LaneCount;

// Entries of md_expect that a test expects to fail REFERENCE, for MD_REFERENCE
int md_reference_expected;

// Age counter unit and saturation value of the build under test
function automatic longint md_unit(ptr_env env);
  return longint'(1) << env.md_unit_log2;
endfunction

function automatic longint md_limit(ptr_env env);
  return longint'(env.md_stamp_limit);
endfunction

// Instrument whose collar is measured from market data, host reference 1000, any tick
task automatic md_instr(ptr_env env, int unsigned id, bit md_collar = 1'b1,
                        int unsigned band = MdBand, int unsigned tick_class = 3,
                        bit restricted = 1'b0);
  env.host.cfg_instr(id, 1000, band, 1, 1000, 64'd1 << 40, tick_class, restricted, 1'b1,
                     md_collar);
endtask

// The default bring-up, instruments MdFirst and up on market data, and a maximum age
task automatic md_bring_up(ptr_env env, int max_age = MdLongAge);
  env.bring_up();
  for (int i = 0; i < MdInstruments; i++) md_instr(env, MdFirst + i);
  env.host.cfg_md_max_age(max_age);
  md_reference_expected = 0;
  env.cycles(16);
endtask

// A record accepted at exactly the given edge
task automatic md_at(ptr_env env, longint accept_edge, int unsigned instrument, int price,
                     bit clear = 1'b0);
  env.md.send_at(accept_edge, instrument, price, clear);
  env.check(env.md.last_accept_edge() == accept_edge, $sformatf(
            "market-data record for instrument %0d accepted at edge %0d, wanted %0d", instrument,
            env.md.last_accept_edge(), accept_edge));
endtask

// Records taken one after another, then nothing left in the source
task automatic md_write(ptr_env env, int unsigned instrument, int price, bit clear = 1'b0);
  env.md.push(instrument, price, clear);
  env.md.wait_idle();
endtask

// Quote entry around a centre price, 20 either side
function automatic quote_case_t md_probe(int unsigned instrument, int centre, int reason,
                                         int unsigned qty = 5);
  return quote_case(instrument, centre - 20, centre + 20, qty, qty, reason);
endfunction

// Expected outcome of a message from its entries' reasons and its account's mode
function automatic ptr_expect md_expect(ptr_env env, ptr_msg msg, int reasons[$]);
  bit rejected = 1'b0;
  bit reject_mode = env.mode_of[msg.account] == ModeReject;
  ptr_expect item;
  foreach (reasons[i]) begin
    if (reasons[i] != 0) rejected = 1'b1;
    if (reasons[i] == ReasonReference) md_reference_expected++;
  end
  if (!rejected) item = expect_msg(msg, OutPass);
  else if (reject_mode) item = expect_msg(msg, OutDropped, ReasonEntry);
  else if (msg.msg_type == TypeMassQuote) item = expect_msg(msg, OutNeutralized, ReasonNone);
  else item = expect_msg(msg, OutDropped, ReasonNone);
  foreach (reasons[i]) item.entry_reasons.push_back(reasons[i]);
  return item;
endfunction

function automatic ptr_msg md_quote_msg(ptr_env env, int unsigned account, quote_case_t cases[$],
                                        output ptr_expect item);
  ptr_msg msg = env.engine.mass_quote(0, account);
  int reasons[$];
  foreach (cases[i]) begin
    msg.add_quote(cases[i].instrument, cases[i].bid_price, cases[i].ask_price, cases[i].bid_qty,
                  cases[i].ask_qty);
    reasons.push_back(cases[i].reason);
  end
  item = md_expect(env, msg, reasons);
  return msg;
endfunction

// Mass quote sent with the ingress gaps in force
function automatic ptr_expect md_send(ptr_env env, int unsigned account, quote_case_t cases[$]);
  ptr_expect item;
  ptr_msg msg = md_quote_msg(env, account, cases, item);
  env.engine.send(msg);
  return item;
endfunction

// Mass quote whose first beat is accepted at the given edge, its beats back to back
task automatic md_send_at(ptr_env env, int unsigned account, quote_case_t cases[$], longint first,
                          output ptr_msg msg);
  ptr_expect item;
  msg = md_quote_msg(env, account, cases, item);
  send_at(env, msg, first);
  env.engine.wait_accepted(msg, msg.beat_count());
  env.check(msg.first_edge == first, $sformatf(
            "message meant for edge %0d took its first beat at %0d", first, msg.first_edge));
endtask

// Single order with its expected reason
function automatic ptr_msg md_order(ptr_env env, int unsigned msg_type, int unsigned account,
                                    int unsigned client, int unsigned instrument, int price,
                                    int unsigned qty, int unsigned side, int reason);
  ptr_msg msg = env.engine.make(msg_type, 0, account);
  int reasons[$] = '{reason};
  msg.client = client;
  msg.add_order(instrument, price, qty, side);
  void'(md_expect(env, msg, reasons));
  return msg;
endfunction

// Cases of a mass quote of the given beats, every entry a passing quote on a host-collar
// instrument, so that md_place can put probes in chosen lanes
function automatic void md_fill(ref quote_case_t cases[$], input int beats);
  cases.delete();
  for (int p = 1; p < beats * LaneCount; p++) cases.push_back(quote_case(p % 16, 990, 1010, 5, 5, 0));
endfunction

// Lane 0 of beat 0 holds the header
function automatic void md_place(ref quote_case_t cases[$], input int beat, int lane,
                                 quote_case_t probe);
  cases[beat*LaneCount+lane-1] = probe;
endfunction

// A host clear with the ingress idle and the update queue empty is applied at w + 2, so the age
// counter is 0 from edge w + 3
task automatic md_clear_base(ptr_env env, output longint base);
  env.engine.wait_idle();
  while (env.model.update_q.size() != 0) env.cycles(1);
  env.host.md_clear();
  base = env.model.write_edge_of[int'(RegCommit)] + 3;
endtask

// The word that the records the source sent leave at an edge, as far as its log reaches
function automatic void md_taken_word(ptr_env env, int unsigned instrument, longint at,
                                      output bit valid, output int price);
  valid = 1'b0;
  price = 0;
  foreach (env.md.taken[i]) begin
    if (env.md.taken[i].instrument != instrument || env.md.taken[i].taken_at > at) continue;
    valid = !env.md.taken[i].clear;
    price = valid ? env.md.taken[i].price : 0;
  end
endfunction

// Peek with the status polled until busy clears; returns the W handshake of the start
task automatic md_peek_poll(ptr_env env, int unsigned instrument, output bit [31:0] status,
                            output bit [31:0] price, output bit [31:0] age, output longint w,
                            output longint clear_read);
  env.host.write(RegMdPeekInstrument, instrument);
  env.host.write(RegMdPeekStart, 1);
  w = env.model.write_edge_of[int'(RegMdPeekStart)];
  clear_read = -1;
  for (int poll = 0; poll < MdPeekPollLimit; poll++) begin
    env.host.read(RegMdPeekStatus, status);
    if (!status[0]) begin
      clear_read = env.edge_now() - 1;
      break;
    end
  end
  env.check(!status[0], $sformatf("market-data peek of instrument %0d started at edge %0d stays busy",
                                  instrument, w));
  env.host.read(RegMdPeekPrice, price);
  env.host.read(RegMdPeekAge, age);
endtask

// Peek that must find the word invalid
task automatic md_peek_invalid(ptr_env env, int unsigned instrument, string what);
  bit [31:0] status;
  bit [31:0] price;
  bit [31:0] age;
  longint w;
  longint clear_read;
  md_peek_poll(env, instrument, status, price, age, w, clear_read);
  env.check(!status[1] && price == 0 && age == 0, $sformatf(
            "%s: peek of instrument %0d at edge %0d shows valid %0b, price %0d, age %0d", what,
            instrument, w, status[1], price, age));
endtask

task automatic md_read_counter(ptr_env env, bit [11:0] addr, int want, string name);
  bit [31:0] value;
  env.wait_reads();
  env.host.read(addr, value);
  env.check(value == want, $sformatf("%s reads %0d, expected %0d", name, value, want));
endtask

// A record accepted at every offset from three edges before to three after the last edge whose
// records a beat sees, for an entry in every lane, in both modes
task automatic md_visibility_case(ptr_env env, int unsigned account, int lane, int offset,
                                  bit clear_record);
  int unsigned instrument = MdFirst + lane;
  bit seen = offset <= 0;
  int old_price = clear_record ? 3000 : 2000;
  int reason;
  quote_case_t cases[$];
  longint first;
  ptr_msg msg;

  // The probe sits in beat 1, accepted at first + 1, which sees records up to edge first
  if (clear_record) reason = seen ? ReasonReference : 0;
  else reason = seen ? 0 : ReasonCollar;
  md_fill(cases, 2);
  md_place(cases, 1, lane, md_probe(instrument, 3000, reason));
  env.engine.wait_idle();
  first = env.edge_now() + MdCaseSpacing;
  fork
    begin
      md_at(env, first - 10, instrument, old_price);
      md_at(env, first + offset, instrument, 3000, clear_record);
    end
    md_send_at(env, account, cases, first, msg);
  join
endtask

task automatic test_md_visibility_edges(ptr_env env);
  int unsigned accounts[2] = '{0, 2};
  md_bring_up(env);
  foreach (accounts[a]) begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        md_visibility_case(env, accounts[a], lane, offset, 1'b0);
        md_visibility_case(env, accounts[a], lane, offset, 1'b1);
      end
    end
  end
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Probes in lane 0 of beats 1, 2 and 3 of a message whose first beat is accepted at `first`
task automatic md_probe_beats(ptr_env env, int unsigned account, longint first,
                              quote_case_t probes[3]);
  quote_case_t cases[$];
  ptr_msg msg;
  md_fill(cases, 4);
  foreach (probes[b]) md_place(cases, b + 1, 0, probes[b]);
  md_send_at(env, account, cases, first, msg);
endtask

// Ages exactly at the maximum and one unit over, for maximum ages 0 and 2
task automatic test_md_age_edge(ptr_env env);
  longint base;
  longint unit;
  int unsigned first_stamp = MdFirst;
  int unsigned second_stamp = MdFirst + 1;
  int unsigned own_unit = MdFirst + 2;
  quote_case_t probes[3];
  bit [31:0] status;
  bit [31:0] price;
  bit [31:0] age;
  longint w;
  longint clear_read;

  md_bring_up(env, 0);
  unit = md_unit(env);
  md_clear_base(env, base);
  if (env.watchdog < base + 5 * unit + 20000) env.watchdog = base + 5 * unit + 20000;

  // Stamps 0 and 1 on either side of the first step, and stamp 1 for the maximum age 0
  fork
    md_at(env, base + unit - 1, first_stamp, 3000);
    md_at(env, base + unit, second_stamp, 4000);
    md_at(env, base + unit + 200, own_unit, 5000);
    begin
      // Maximum age 0: fresh up to the last edge of its own unit
      probes = '{
          md_probe(own_unit, 5000, 0),
          md_probe(own_unit, 5000, ReasonReference),
          md_probe(own_unit, 5000, ReasonReference)
      };
      md_probe_beats(env, 0, base + 2 * unit - 2, probes);
    end
  join

  env.host.cfg_md_max_age(2);
  env.cycles(8);
  md_peek_poll(env, first_stamp, status, price, age, w, clear_read);
  env.check(status[1] && price == 3000 && age == (w + 1 - base) / unit, $sformatf(
            "peek at edge %0d of a price stamped 0: valid %0b, price %0d, age %0d", w, status[1],
            price, age));

  // Maximum age 2: stamp 0 fresh up to C = 2, stamp 1 up to C = 3
  probes = '{
      md_probe(first_stamp, 3000, 0),
      md_probe(first_stamp, 3000, ReasonReference),
      md_probe(second_stamp, 4000, 0)
  };
  md_probe_beats(env, 0, base + 3 * unit - 2, probes);
  probes = '{
      md_probe(second_stamp, 4000, 0),
      md_probe(second_stamp, 4000, ReasonReference),
      md_probe(first_stamp, 3000, ReasonReference)
  };
  md_probe_beats(env, 0, base + 4 * unit - 2, probes);
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Steps of the time input both ways around prices at the age limit change no verdict
task automatic test_md_time_step(ptr_env env);
  longint base;
  longint unit;
  int unsigned early = MdFirst;
  int unsigned late = MdFirst + 1;
  quote_case_t probes[3];
  quote_case_t cases[$];

  md_bring_up(env, 1);
  unit = md_unit(env);
  md_clear_base(env, base);
  if (env.watchdog < base + 5 * unit + 20000) env.watchdog = base + 5 * unit + 20000;
  env.engine.set_gaps(0, 0);

  // Two hours forward after the record, then one back just before the probes at C = 1 and 2, and
  // a day forward between them
  md_at(env, base + 200, early, 3000);
  env.clock.step(64'd7_200_000_000_000);
  wait_edge(env, base + 2 * unit - 6);
  env.clock.step(-longint'(64'd3_600_000_000_000));
  fork
    begin
      wait_edge(env, base + 2 * unit - 1);
      env.clock.step(64'd86_400_000_000_000);
    end
    begin
      probes = '{
          md_probe(early, 3000, 0),
          md_probe(early, 3000, ReasonReference),
          md_probe(early, 3000, ReasonReference)
      };
      md_probe_beats(env, 0, base + 2 * unit - 2, probes);
    end
  join

  // A fresh record after a step back, probed at once and at both ends of its last fresh unit
  md_at(env, base + 2 * unit + 100, late, 4000);
  env.clock.step(-longint'(64'd10_000_000_000));
  env.cycles(4);
  cases = '{md_probe(late, 4000, 0), md_probe(early, 3000, ReasonReference)};
  void'(md_send(env, 2, cases));
  env.engine.wait_idle();
  env.clock.step(64'd1_000_000_000);
  probes = '{
      md_probe(late, 4000, 0),
      md_probe(late, 4000, ReasonReference),
      md_probe(late, 4000, ReasonReference)
  };
  md_probe_beats(env, 0, base + 4 * unit - 2, probes);
  env.clock.step(-longint'(64'd500_000_000_000));
  env.cycles(4);
  cases = '{md_probe(late, 4000, ReasonReference)};
  void'(md_send(env, 0, cases));
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// A host clear committed during a 256-entry message applies at the marker behind it. The long
// message keeps every record, also one taken after the commit, and the message right behind it
// sees every word invalid. Records up to e + 1 are erased and the sweep holds the port until
// e + 130.
task automatic md_clear_long_case(ptr_env env, int unsigned account, int clears);
  int unsigned steady = MdFirst;
  int unsigned moved = MdFirst + 1;
  longint first;
  longint last;
  longint marker;
  int switch_beat = MdLongBeats / 2;
  ptr_msg long_msg;
  ptr_msg next_msg;
  ptr_msg late_msg;
  ptr_expect item;
  int reasons[$];
  quote_case_t cases[$];

  md_write(env, steady, 3000);
  md_write(env, moved, 4000);
  env.engine.wait_idle();
  env.cycles(20);

  // Entries on the moved instrument pass against 4000 up to the beat at first + switch_beat and
  // against 4100 after it, and fail against the other price
  long_msg = env.engine.mass_quote(0, account);
  for (int j = 0; j < 256; j++) begin
    int beat = (j + 1) / LaneCount;
    if (j % 2 == 0) long_msg.add_quote(steady, 2980, 3020, 5, 5);
    else if (beat <= switch_beat) long_msg.add_quote(moved, 3910, 3990, 5, 5);
    else long_msg.add_quote(moved, 4110, 4190, 5, 5);
    reasons.push_back(0);
  end
  void'(md_expect(env, long_msg, reasons));
  // The next message is three beats long in the large build too, so it is open in the sweep
  cases = '{md_probe(steady, 3000, ReasonReference), md_probe(moved, 4100, ReasonReference),
            md_probe(3, 1000, 0)};
  repeat (8) cases.push_back(md_probe(4, 1000, 0));
  next_msg = md_quote_msg(env, account, cases, item);
  next_msg.gap_before = 0;
  next_msg.gap_inside = 0;

  first = env.edge_now() + MdCaseSpacing;
  last = first + MdLongBeats - 1;
  marker = last + 1;
  fork
    begin
      send_at(env, long_msg, first);
      env.engine.send(next_msg, 1);
    end
    begin
      wait_edge(env, first + 20);
      env.host.md_clear();
    end
    md_at(env, first + switch_beat, moved, 4100);
    md_at(env, marker, moved, 4100);
    md_at(env, marker + 1, steady, 3000);
    md_at(env, marker + 2 + MdSweepEdges, steady, 3000);
  join
  env.check(long_msg.first_edge == first && next_msg.first_edge == marker, $sformatf(
            "long message at edges %0d to %0d and the next from %0d, wanted %0d and %0d",
            long_msg.first_edge, long_msg.last_edge, next_msg.first_edge, first, marker));

  // The first record after the sweep is seen, the erased one is not
  cases = '{md_probe(steady, 3000, 0), md_probe(moved, 4100, ReasonReference)};
  late_msg = md_quote_msg(env, account, cases, item);
  send_at(env, late_msg, marker + 2 + MdSweepEdges + 10);
  env.engine.wait_idle();
  md_read_counter(env, RegMdClears, clears, "MD_CLEARS");
endtask

task automatic test_md_clear_during_long(ptr_env env);
  md_bring_up(env);
  env.engine.set_full_load();
  md_clear_long_case(env, 0, 1);
  md_clear_long_case(env, 2, 2);
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Accounts and market-data instruments configured again after a reset
task automatic md_configure_after_reset(ptr_env env, int max_age = MdLongAge);
  env.host.enable_sessions((1 << SessionCount) - 1);
  md_instr(env, MdFirst);
  md_instr(env, MdFirst + 1);
  env.cfg_acct(0, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeNeutralize);
  env.cfg_acct(2, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff, ModeReject);
  env.host.cfg_md_max_age(max_age);
endtask

// Polls STATUS back to back until init is done, then waits for the commits made during init
task automatic md_wait_init(ptr_env env);
  bit [31:0] status;
  for (int i = 0; i < InitLimit; i++) begin
    env.host.read(RegStatus, status);
    if (status[0]) break;
  end
  env.check(status[0], "STATUS.init_done did not rise");
  while (env.model.update_q.size() != 0) env.cycles(1);
  env.cycles(2);
endtask

task automatic md_wait_clears(ptr_env env, int clears);
  bit [31:0] value;
  for (int i = 0; i < 400; i++) begin
    env.host.read(RegMdClears, value);
    if (value >= clears) return;
  end
  env.check(0, $sformatf("MD_CLEARS did not reach %0d", clears));
endtask

// Clears committed during init and in the first cycles after it, and records taken during init
task automatic test_md_clear_after_init(ptr_env env);
  int unsigned first_md = MdFirst;
  int unsigned second_md = MdFirst + 1;
  quote_case_t cases[$];
  ptr_expect item;
  ptr_msg msg;
  longint released;
  longint commit_edge;

  md_bring_up(env);
  md_write(env, first_md, 3000);

  // A clear committed during init waits for its end and erases the records taken during init.
  // The internal reset ends at r, two edges after the release, and the port takes its first
  // record at r + 129.
  env.reset(3);
  md_reference_expected = 0;
  released = env.edge_now();
  md_write(env, first_md, 3000);
  env.check(env.md.last_accept_edge() == released + 2 + MdSweepEdges + 1, $sformatf(
            "first record after a reset released after edge %0d taken at edge %0d", released,
            env.md.last_accept_edge()));
  env.md.push(second_md, 4000);
  md_configure_after_reset(env);
  env.host.md_clear();
  env.md.wait_idle();
  md_wait_init(env);
  md_wait_clears(env, 1);
  env.engine.wait_idle();
  env.cycles(4);
  cases = '{md_probe(first_md, 3000, ReasonReference), md_probe(second_md, 4000, ReasonReference)};
  void'(md_send(env, 0, cases));
  env.cycles(MdSweepEdges + 8);
  md_write(env, first_md, 3000);
  cases = '{md_probe(first_md, 3000, 0), md_probe(second_md, 4000, ReasonReference)};
  void'(md_send(env, 0, cases));
  env.drain();

  // Without a clear the records taken during init are seen by the first messages
  env.reset(2);
  md_reference_expected = 0;
  md_configure_after_reset(env);
  env.md.push(first_md, 3000);
  env.md.push(second_md, 4000);
  env.md.wait_idle();
  md_wait_init(env);
  cases = '{md_probe(first_md, 3000, 0), md_probe(second_md, 4000, 0)};
  void'(md_send(env, 0, cases));
  void'(md_send(env, 2, cases));
  env.drain();

  // A clear committed at once after init, beside a message, and a message behind it
  env.reset(4);
  md_reference_expected = 0;
  md_configure_after_reset(env);
  env.md.push(first_md, 3000);
  env.md.wait_idle();
  md_wait_init(env);
  env.cycles(4);
  cases = '{md_probe(first_md, 3000, 0)};
  msg = md_quote_msg(env, 0, cases, item);
  msg.gap_before = 0;
  fork
    env.host.md_clear();
    env.engine.send(msg, 1);
  join
  env.engine.wait_accepted(msg, msg.beat_count());

  // The clear reaches the message when its first beat comes at or after w + 2
  commit_edge = env.model.write_edge_of[int'(RegCommit)];
  if (msg.first_edge >= commit_edge + 2) begin
    item.outcome = OutNeutralized;
    item.reason = ReasonNone;
    item.entry_reasons[0] = ReasonReference;
    md_reference_expected++;
  end
  $display("clear committed at edge %0d, message at edge %0d", commit_edge, msg.first_edge);
  md_wait_clears(env, 1);
  cases = '{md_probe(first_md, 3000, ReasonReference)};
  void'(md_send(env, 2, cases));
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// Peeks of an instrument written at every edge, during a long message, during a sweep after a
// clear and during the sweep after a reset, from the first cycle after it
task automatic test_md_peek_edges(ptr_env env);
  localparam int Stream = 300;
  int unsigned hot = MdFirst;
  int unsigned still = MdFirst + 1;
  int unsigned swept[5] = '{MdFirst, MdFirst + 1, 0, InstrumentCount - 1, InstrumentCount + 5};
  bit [31:0] status;
  bit [31:0] price;
  bit [31:0] age;
  longint w;
  longint clear_read;
  longint starts[$];
  int prices[$];
  bit [31:0] valids[$];
  longint stream_start;
  longint base;
  longint released;
  ptr_msg long_msg;

  md_bring_up(env);
  md_write(env, still, 777);

  // An instrument written at every edge: with the ingress idle the peek reads at w + 2 and shows
  // the records taken up to w. A second start while busy is ignored.
  for (int k = 0; k < Stream; k++) env.md.push(hot, 10000 + k);
  env.cycles(4);
  repeat (8) begin
    md_peek_poll(env, hot, status, price, age, w, clear_read);
    starts.push_back(w);
    prices.push_back(price);
    valids.push_back(status[1]);
    env.host.write(RegMdPeekStart, 1);
    env.host.write(RegMdPeekStart, 1);
    env.cycles(6);
  end
  env.md.wait_idle();
  stream_start = env.md.last_accept_edge() - Stream + 1;
  foreach (starts[i]) begin
    bit valid;
    int want;
    md_taken_word(env, hot, starts[i], valid, want);
    env.check(valids[i] == valid && prices[i] == want, $sformatf(
              "peek started at edge %0d of an instrument written at every edge from %0d: valid %0b, price %0d, the record taken at that edge has %0b and %0d",
              starts[i], stream_start, valids[i], prices[i], valid, want));
  end
  env.check(starts.size() > 0 && starts[0] >= stream_start &&
            starts[0] < stream_start + Stream, "no peek met the records written at every edge");

  // Lane 0 reads at every beat of a long message but its header, so the peek waits for the
  // cycle after its last beat's read
  env.engine.set_full_load();
  long_msg = env.engine.mass_quote(0, 0);
  add_valid_quotes(long_msg, 256);
  env.engine.send(long_msg);
  void'(expect_msg(long_msg, OutPass));
  env.engine.wait_accepted(long_msg, MdLongBeats / 2);
  md_peek_poll(env, still, status, price, age, w, clear_read);
  env.check(w < long_msg.last_edge && clear_read >= long_msg.last_edge + 5, $sformatf(
            "peek started at edge %0d in a message ending at %0d first read clear at %0d", w,
            long_msg.last_edge, clear_read));
  env.check(status[1] && price == 777, $sformatf(
            "peek during a long message: valid %0b, price %0d", status[1], price));

  // During the sweep after a clear every word reads invalid, and a record presented once the
  // port is low waits for its end
  env.cycles(20);
  md_clear_base(env, base);
  wait_edge(env, base + 1);
  env.md.push(hot, 4242);
  foreach (swept[i]) md_peek_invalid(env, swept[i], "during the sweep after a clear");
  env.md.wait_idle();
  env.check(env.md.last_accept_edge() == base + MdSweepEdges + 1, $sformatf(
            "record behind a clear applied at edge %0d taken at %0d", base - 1,
            env.md.last_accept_edge()));
  md_peek_poll(env, hot, status, price, age, w, clear_read);
  env.check(status[1] && price == 4242 && age == 0, $sformatf(
            "peek after the sweep: valid %0b, price %0d, age %0d", status[1], price, age));
  env.drain();

  // A peek of instrument 0, whose register resets to 0, written in the first cycle after reset
  md_write(env, 0, 5);
  env.reset(2);
  released = env.edge_now();
  md_reference_expected = 0;
  env.host.write(RegMdPeekStart, 1);
  w = env.model.write_edge_of[int'(RegMdPeekStart)];
  env.check(w < released + 2 + MdSweepEdges, $sformatf(
            "peek after a reset released after edge %0d started at %0d, after the sweep", released,
            w));
  for (int poll = 0; poll < MdPeekPollLimit; poll++) begin
    env.host.read(RegMdPeekStatus, status);
    if (!status[0]) break;
  end
  env.host.read(RegMdPeekPrice, price);
  env.host.read(RegMdPeekAge, age);
  env.check(!status[0] && !status[1] && price == 0 && age == 0, $sformatf(
            "peek in the first cycle after reset: status 0x%0h, price %0d, age %0d", status, price,
            age));
  md_peek_invalid(env, still, "during the reset sweep");
  md_write(env, still, 888);
  md_peek_poll(env, still, status, price, age, w, clear_read);
  env.check(status[1] && price == 888 && age == 0, $sformatf(
            "peek of a record taken during init: valid %0b, price %0d, age %0d", status[1], price,
            age));
  env.wait_init();
  finish_checks(env);
endtask

// Records accepted at a chosen edge for each of the probes of md_probe_beats
task automatic md_probe_records(ptr_env env, int unsigned account, longint first,
                                quote_case_t probes[3], longint record_edges[$],
                                int unsigned record_instruments[$], int record_prices[$]);
  fork
    foreach (record_edges[i]) md_at(env, record_edges[i], record_instruments[i], record_prices[i]);
    md_probe_beats(env, account, first, probes);
  join
endtask

// Short-counter build: the saturated counter makes every price stale until a clear, however new
// the record
task automatic test_md_saturation(ptr_env env);
  int unsigned first_md = MdFirst;
  int unsigned second_md = MdFirst + 1;
  int unsigned third_md = MdFirst + 2;
  quote_case_t cases[$];
  quote_case_t probes[3];
  longint unit;
  longint limit;
  longint base;
  bit [31:0] status;
  bit [31:0] price;
  bit [31:0] age;
  longint w;
  longint clear_read;
  ptr_msg msg;

  need_build(1'b0);
  md_bring_up(env, 2);
  unit  = md_unit(env);
  limit = md_limit(env);
  if (unit != 16 || limit != 63) $fatal(1, "md_saturation needs the short-counter build");

  // 63 units after the reset the counter is saturated
  env.cycles(int'(limit * unit) + 16);
  md_write(env, first_md, 3000);
  md_write(env, second_md, 4000);
  md_peek_poll(env, first_md, status, price, age, w, clear_read);
  env.check(status[1] && status[2] && price == 3000 && age == 0, $sformatf(
            "peek of a record taken while saturated: status 0x%0h, price %0d, age %0d", status,
            price, age));
  cases = '{
      md_probe(first_md, 3000, ReasonReference),
      md_probe(first_md, 3000, 0, 0),
      md_probe(second_md, 4000, ReasonReference),
      md_probe(3, 1000, 0)
  };
  void'(md_send(env, 0, cases));
  void'(md_send(env, 2, cases));
  env.engine.send(md_order(env, TypeNewOrder, 0, fresh_client(), first_md, 3000, 5, 0,
                           ReasonReference));
  env.drain();

  // A clear restarts the counter at base; C(t) is (t - base) / 16 until it reaches 63
  md_clear_base(env, base);
  fork
    md_at(env, base + MdSweepEdges + 1, first_md, 3000);
    md_at(env, base + MdSweepEdges + 2, second_md, 4000);
  join
  cases = '{md_probe(first_md, 3000, 0), md_probe(second_md, 4000, 0), md_probe(3, 1000, 0)};
  void'(md_send(env, 0, cases));

  // Maximum age 2 at C = 14 and 15 for a stamp of 12, and a stamp of 14 at C = 15
  probes = '{
      md_probe(third_md, 5000, 0),
      md_probe(third_md, 5000, ReasonReference),
      md_probe(second_md, 4100, 0)
  };
  md_probe_records(env, 0, base + 15 * unit - 2, probes, '{base + 12 * unit + 8,
                   base + 14 * unit + 3}, '{third_md, second_md}, '{5000, 4100});

  // The counter saturates at base + 63 * 16, whatever the stamp
  probes = '{
      md_probe(first_md, 3000, 0),
      md_probe(first_md, 3000, ReasonReference),
      md_probe(first_md, 3000, ReasonReference)
  };
  md_probe_records(env, 0, base + limit * unit - 2, probes, '{base + (limit - 1) * unit + 2},
                   '{first_md}, '{3000});

  // Every market-data entry fails while saturated, also on records taken at that moment
  for (int i = 0; i < 12; i++) begin
    md_write(env, first_md, 3000 + i);
    md_write(env, second_md, 4000 + i);
    cases = '{
        md_probe(first_md, 3000 + i, ReasonReference),
        md_probe(second_md, 4000 + i, ReasonReference),
        md_probe(second_md, 4000, 0, 0),
        md_probe(i % 16, 1000, 0)
    };
    void'(md_send(env, (i % 3 == 2) ? 2 : 0, cases));
    if (i % 4 == 0) begin
      env.engine.wait_idle();
      md_peek_poll(env, second_md, status, price, age, w, clear_read);
      env.check(status[1] && status[2] && price == 4000 + i, $sformatf(
                "peek while saturated: status 0x%0h, price %0d", status, price));
      env.engine.send(md_order(env, TypeNewOrder, 0, fresh_client(), second_md, 4000 + i, 5, 1,
                               ReasonReference));
    end
    env.drain();
  end

  // A second clear lets the prices through again
  md_clear_base(env, base);
  md_at(env, base + MdSweepEdges + 1, first_md, 3000);
  cases = '{md_probe(first_md, 3000, 0), md_probe(second_md, 4011, ReasonReference)};
  void'(md_send(env, 0, cases));
  msg = md_order(env, TypeNewOrder, 0, fresh_client(), first_md, 3000, 5, 0, 0);
  env.engine.send(msg);
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
  md_read_counter(env, RegMdClears, 2, "MD_CLEARS");
endtask

// A pull (both quantities 0) is never rejected with REFERENCE, whatever makes the word stale:
// never written, cleared by a record, or aged out
task automatic test_md_pull_stale(ptr_env env);
  int unsigned never = MdFirst;
  int unsigned cleared = MdFirst + 1;
  int unsigned aged = MdFirst + 2;
  int unsigned fresh = MdFirst + 3;
  int unsigned restricted = MdFirst + 4;
  int unsigned ticked = MdFirst + 5;
  int unsigned ticked_fresh = MdFirst + 6;
  int unsigned stale[4] = '{never, cleared, aged, ticked};
  quote_case_t cases[$];
  quote_case_t pulls[$];
  longint unit;

  md_bring_up(env, 1);
  unit = md_unit(env);
  if (env.watchdog < env.edge_now() + 3 * unit + 40000)
    env.watchdog = env.edge_now() + 3 * unit + 40000;
  md_instr(env, restricted, 1'b1, MdBand, 3, 1'b1);
  md_instr(env, ticked, 1'b1, MdBand, 2);
  md_instr(env, ticked_fresh, 1'b1, MdBand, 2);

  // Two whole units later the record is two units old, past the maximum age of 1
  md_write(env, aged, 3000);
  env.cycles(2 * int'(unit) + 1);
  md_write(env, cleared, 3000);
  md_write(env, cleared, 3000, 1'b1);
  md_write(env, fresh, 3000);
  md_write(env, ticked_fresh, 3000);

  foreach (stale[i]) begin
    int unsigned s = stale[i];
    pulls.push_back(quote_case(s, 2992, 3008, 0, 0, 0));
    pulls.push_back(quote_case(s, 3008, 2992, 0, 0, 0));
    pulls.push_back(quote_case(s, 1, 99999, 0, 0, 0));
    cases.push_back(quote_case(s, 2992, 3008, 0, 0, 0));
    cases.push_back(quote_case(s, 2992, 3008, 5, 0, ReasonReference));
    cases.push_back(quote_case(s, 2992, 3008, 0, 5, ReasonReference));
    cases.push_back(quote_case(s, 2992, 3008, 5, 5, ReasonReference));
    cases.push_back(quote_case(s, 3008, 2992, 0, 0, 0));
    cases.push_back(quote_case(s, 3008, 2992, 5, 5, ReasonCrossed));
    cases.push_back(quote_case(s, 2992, 3008, 1001, 5, ReasonQuantity));
    cases.push_back(quote_case(s, 1, 99999, 5, 5, ReasonReference));
    cases.push_back(quote_case(s, 2993, 3008, 5, 0, ReasonReference));
  end
  cases.push_back(quote_case(restricted, 2992, 3008, 0, 0, ReasonRestricted));
  cases.push_back(quote_case(restricted, 2992, 3008, 5, 5, ReasonRestricted));
  cases.push_back(quote_case(fresh, 2899, 3008, 5, 5, ReasonCollar));
  cases.push_back(quote_case(fresh, 2900, 3100, 5, 5, 0));
  cases.push_back(quote_case(fresh, 0, 99999, 0, 0, 0));
  cases.push_back(quote_case(ticked_fresh, 2992, 3008, 5, 5, 0));
  cases.push_back(quote_case(ticked_fresh, 2993, 3008, 5, 5, ReasonTick));
  env.engine.set_gaps(1, 4);

  // Neutralize mode: every entry with its reason; reject mode: pulls alone pass whole
  void'(md_send(env, 0, cases));
  void'(md_send(env, 2, pulls));
  void'(md_send(env, 3, pulls));
  env.engine.send(md_order(env, TypeNewOrder, 0, fresh_client(), never, 3000, 5, 0,
                           ReasonReference));
  env.engine.send(md_order(env, TypeNewOrder, 1, fresh_client(), aged, 3000, 5, 1,
                           ReasonReference));
  env.engine.send(md_order(env, TypeNewOrder, 0, fresh_client(), fresh, 3000, 5, 1, 0));
  void'(md_send(env, 2, cases));
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

// A long message on one instrument with an update committed while it is open: the message
// keeps the old table, the one right behind it takes the new one
typedef enum int {
  MdUpdateCollarSource,
  MdUpdateMaxAge
} md_update_e;

task automatic md_marker_case(ptr_env env, int unsigned account, int unsigned next_account,
                              quote_case_t long_case, quote_case_t next_cases[$],
                              md_update_e kind, int unsigned instrument, int value);
  ptr_msg long_msg;
  ptr_msg next_msg;
  ptr_expect item;
  int reasons[$];
  longint first;

  long_msg = env.engine.mass_quote(0, account);
  repeat (256) begin
    long_msg.add_quote(long_case.instrument, long_case.bid_price, long_case.ask_price,
                       long_case.bid_qty, long_case.ask_qty);
    reasons.push_back(long_case.reason);
  end
  void'(md_expect(env, long_msg, reasons));
  next_msg = md_quote_msg(env, next_account, next_cases, item);
  next_msg.gap_before = 0;
  next_msg.gap_inside = 0;
  env.engine.wait_idle();
  first = env.edge_now() + MdCaseSpacing;
  fork
    begin
      send_at(env, long_msg, first);
      env.engine.send(next_msg, 1);
    end
    begin
      wait_edge(env, first + 2);
      if (kind == MdUpdateCollarSource) md_instr(env, instrument, value != 0);
      else env.host.cfg_md_max_age(value);
    end
  join
  env.engine.wait_idle();
  env.check(next_msg.first_edge == long_msg.last_edge + 1 &&
            env.model.write_edge_of[int'(RegCommit)] + 2 <= long_msg.last_edge + 1, $sformatf(
            "update committed at edge %0d, long message %0d to %0d, next at %0d",
            env.model.write_edge_of[int'(RegCommit)], long_msg.first_edge, long_msg.last_edge,
            next_msg.first_edge));
endtask

task automatic test_md_source_switch(ptr_env env);
  int unsigned switched = MdFirst;
  int unsigned stale = MdFirst + 1;
  int unsigned accounts[2] = '{0, 2};
  md_bring_up(env);
  md_instr(env, switched, 1'b0);
  md_write(env, switched, 5000);
  env.engine.set_full_load();
  env.cycles(16);

  // From the host price to market data and back, in both modes
  foreach (accounts[a]) begin
    md_marker_case(env, accounts[a], accounts[a], md_probe(switched, 1000, 0),
                   '{md_probe(switched, 1000, ReasonCollar), md_probe(switched, 5000, 0)},
                   MdUpdateCollarSource, switched, 1);
    md_marker_case(env, accounts[a], accounts[a], md_probe(switched, 5000, 0),
                   '{md_probe(switched, 5000, ReasonCollar), md_probe(switched, 1000, 0)},
                   MdUpdateCollarSource, switched, 0);
  end

  // A stale word stops mattering once the instrument is back on the host price
  md_marker_case(env, 0, 0, md_probe(stale, 1000, ReasonReference),
                 '{md_probe(stale, 1000, 0), md_probe(stale, 1000, 0, 0)}, MdUpdateCollarSource,
                 stale, 0);
  md_marker_case(env, 1, 1, md_probe(stale, 1000, 0),
                 '{md_probe(stale, 1000, ReasonReference), md_probe(stale, 1000, 0, 0)},
                 MdUpdateCollarSource, stale, 1);
  finish_checks(env);
  md_read_counter(env, RegMdReference, md_reference_expected, "MD_REFERENCE");
endtask

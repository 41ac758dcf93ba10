// Hand-worked cases for the reference model alone
module ptr_model_unit_tb;
  import ptr_cfg_pkg::*;
  import ptr_model_pkg::*;

  localparam int Keep = DataWidth / 8;
  typedef bit [DataWidth-1:0] beat_t;
  typedef bit [127:0] word_t;

  ptr_model model;
  longint edge_now;
  longint tod_now;
  int failures;
  int checks;

  // Message words
  function automatic word_t header(bit [7:0] kind, bit [7:0] session, bit [15:0] count,
                                   bit [31:0] seq, bit [15:0] account, bit [31:0] client);
    return {client, 16'h0000, account, seq, count, session, kind};
  endfunction

  function automatic word_t quote(bit [31:0] instrument, int bid, int ask, bit [15:0] bid_qty,
                                  bit [15:0] ask_qty);
    return {ask_qty, bid_qty, ask, bid, instrument};
  endfunction

  function automatic word_t order(bit [31:0] instrument, int price, bit [15:0] qty, bit sell);
    return {32'h0, 8'h0, 7'h0, sell, qty, 32'(price), instrument};
  endfunction

  function automatic word_t order_side(bit [31:0] instrument, int price, bit [15:0] qty,
                                       bit [7:0] side);
    return {32'h0, 8'h0, side, qty, 32'(price), instrument};
  endfunction

  // Report words: type, account, instrument, side byte, kind, quantity and reference
  function automatic bit [127:0] report_word(bit [7:0] kind_type, bit [15:0] account_id,
                                             bit [31:0] instrument_id, bit [7:0] side,
                                             bit [7:0] kind, bit [15:0] qty);
    return {32'd0, qty, kind, side, instrument_id, account_id, 8'd0, kind_type};
  endfunction

  // Beats of a message, position p in beat p / LaneCount
  function automatic void pack(word_t words[$], output beat_t beats[$],
                               output bit [Keep-1:0] keeps[$]);
    int count;
    beats.delete();
    keeps.delete();
    count = (words.size() + LaneCount - 1) / LaneCount;
    for (int b = 0; b < count; b++) begin
      beat_t data;
      bit [Keep-1:0] keep;
      data = '0;
      keep = '0;
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (b * LaneCount + lane < words.size()) begin
          data[128*lane+:128] = words[b*LaneCount+lane];
          keep[16*lane+:16]   = '1;
        end
      end
      beats.push_back(data);
      keeps.push_back(keep);
    end
  endfunction

  // Edge stepping. The model judges a few edges behind the ports, so the helpers let it catch up
  // with every edge they have finished, unless a case needs the lag itself.
  bit follow_now = 1'b1;

  // Audit master that sends what the model plans at once, against memory that is always ready
  // and answers each burst once the record's data is out
  bit audit_master_on = 1'b0;
  bit [1:0] audit_fail_next = 2'b00;
  int audit_bursts = 0;

  function automatic void audit_edge();
    bit awvalid;
    bit [63:0] awaddr;
    bit [7:0] awlen;
    bit wvalid;
    bit bvalid;
    bit [1:0] bresp;
    if (!audit_master_on) return;
    awvalid = model.audit.planned.size() > 0 &&
        !model.audit.taken_halted.exists(model.audit.planned[0].number);
    awaddr = awvalid ? model.audit.planned[0].addr : '0;
    awlen = awvalid ? 8'(model.audit.planned[0].beats - 1) : '0;
    wvalid = model.audit.sending && edge_now > model.audit.start_edge + model.audit.beats_sent;
    bvalid = model.audit.outstanding.size() > 0 &&
        !(model.audit.sending && model.audit.outstanding[0].number == model.audit.fifo[0].number);
    bresp = 2'b00;
    if (bvalid) begin
      bresp = audit_fail_next;
      audit_fail_next = 2'b00;
      audit_bursts++;
    end
    model.audit_port(edge_now, awvalid, 1'b1, awaddr, awlen, wvalid, 1'b1, bvalid, 1'b1, bresp);
  endfunction

  function automatic void settle();
    if (follow_now) model.catch_up(edge_now - 1);
  endfunction

  // Market-data records presented at chosen edges, taken at every edge the helpers tick
  bit [63:0] md_at[longint];

  function automatic void md_edge();
    model.md_port(edge_now, md_at.exists(edge_now), 1'b1,
                  md_at.exists(edge_now) ? md_at[edge_now] : 64'd0);
  endfunction

  function automatic void idle(int edges, bit ready = 1'b1);
    repeat (edges) begin
      model.tick(edge_now, ready);
      md_edge();
      audit_edge();
      edge_now++;
      tod_now += 3;
    end
    settle();
  endfunction

  function automatic void csr(bit [11:0] addr, bit [31:0] data, bit [1:0] resp = 2'b00,
                              bit ready = 1'b1);
    bit [1:0] seen;
    model.tick(edge_now, ready);
    md_edge();
    seen = model.csr_write(edge_now, addr, data);
    check(seen == resp, $sformatf("write %h resp %0d, expected %0d", addr, seen, resp));
    audit_edge();
    edge_now++;
    tod_now += 3;
    settle();
  endfunction

  // Sends the words as one message with optional framing faults, returns the first edge
  function automatic longint send(word_t words[$], int early_last = -1, int stall_at = -1,
                                  int stall_edges = 0);
    beat_t beats[$];
    bit [Keep-1:0] keeps[$];
    longint first;
    pack(words, beats, keeps);
    first = edge_now;
    foreach (beats[b]) begin
      bit last;
      if (b == stall_at) idle(stall_edges);
      last = (early_last >= 0) ? (b == early_last) : (b == beats.size() - 1);
      model.tick(edge_now, 1'b1);
      md_edge();
      model.ingress(edge_now, beats[b], keeps[b], last, 64'(tod_now));
      audit_edge();
      edge_now++;
      tod_now += 3;
      if (last) break;
    end
    settle();
    return first;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("model unit: %s", what);
    end
  endfunction

  function automatic void expect_egress(longint due, beat_t data, bit [Keep-1:0] keep, bit last,
                                        bit user, string what);
    exp_beat_t beat;
    if (model.egress_q.size() == 0) begin
      check(1'b0, {what, ": no egress beat predicted"});
      return;
    end
    beat = model.egress_q.pop_front();
    check(beat.due == due, $sformatf("%s: egress due %0d, expected %0d", what, beat.due, due));
    check(beat.data == data, $sformatf("%s: egress data\n %h\n expected\n %h", what, beat.data, data
          ));
    check(beat.keep == keep && beat.last == last && beat.user == user, $sformatf(
          "%s: egress keep %h last %0b user %0b", what, beat.keep, beat.last, beat.user));
  endfunction

  function automatic void expect_notice(longint due, word_t words[$], string what);
    beat_t beats[$];
    bit [Keep-1:0] keeps[$];
    pack(words, beats, keeps);
    foreach (beats[b]) begin
      exp_beat_t beat;
      if (model.notice_q.size() == 0) begin
        check(1'b0, {what, ": notice beat missing"});
        return;
      end
      beat = model.notice_q.pop_front();
      check(beat.due == due, $sformatf("%s: notice due %0d, expected %0d", what, beat.due, due));
      check(beat.data == beats[b] && beat.keep == keeps[b] && beat.last == (b == beats.size() - 1),
            $sformatf("%s: notice beat %0d\n %h\n expected\n %h", what, b, beat.data, beats[b]));
    end
  endfunction

  function automatic void expect_quiet(string what);
    check(model.egress_q.size() == 0, $sformatf(
          "%s: %0d stray egress beats", what, model.egress_q.size()));
    check(model.notice_q.size() == 0, $sformatf(
          "%s: %0d stray notice beats", what, model.notice_q.size()));
    model.egress_q.delete();
    model.notice_q.delete();
  endfunction

  // Notice words: header word, then the bitmap and reason bytes of the judged entries
  function automatic void notice_words(word_t head, bit [255:0] bitmap, bit [7:0] reasons[256],
                                       int judged, bit [7:0] reason, bit [7:0] flags,
                                       output word_t words[$]);
    bit [7:0] string_bytes[$];
    words.delete();
    head[87:80] = reason;
    head[95:88] = flags;
    words.push_back(head);
    for (int i = 0; i < (judged + 7) / 8; i++) string_bytes.push_back(bitmap[8*i+:8]);
    for (int j = 0; j < judged; j++) string_bytes.push_back(reasons[j]);
    for (int w = 0; w < (string_bytes.size() + 15) / 16; w++) begin
      word_t word;
      word = '0;
      for (int b = 0; b < 16 && 16 * w + b < string_bytes.size(); b++) begin
        word[8*b+:8] = string_bytes[16*w+b];
      end
      words.push_back(word);
    end
  endfunction

  // Table updates through the staging registers
  function automatic void stage(bit [15:0] index, bit [31:0] data[8], bit ready = 1'b1);
    csr(12'h080, 32'(index), 2'b00, ready);
    for (int i = 0; i < 8; i++) csr(12'h084 + 12'(4 * i), data[i], 2'b00, ready);
  endfunction

  function automatic void update(bit [2:0] kind, bit [15:0] index, bit [31:0] data[8]);
    stage(index, data);
    csr(12'h0a4, 32'(kind));
    idle(3);
  endfunction

  function automatic void instrument_data(int reference, int band, bit [15:0] multiplier,
                                          bit [15:0] max_qty, longint max_notional, int tick_class,
                                          output bit [31:0] data[8]);
    data = '{default: 0};
    data[0] = 32'(reference);
    data[1] = 32'(band);
    data[2] = {max_qty, multiplier};
    data[3] = max_notional[31:0];
    data[4] = max_notional[63:32];
    data[5] = 32'h0001_0000 | 32'(tick_class);
  endfunction

  function automatic void instrument(bit [15:0] id, int reference, int band, bit [15:0] multiplier,
                                     bit [15:0] max_qty, longint max_notional, int tick_class);
    bit [31:0] data[8];
    instrument_data(reference, band, multiplier, max_qty, max_notional, tick_class, data);
    update(2'd1, id, data);
  endfunction

  function automatic void account(bit [15:0] id, longint gross, int long_limit, int short_limit,
                                  bit reject_mode);
    bit [31:0] data[8];
    data = '{default: 0};
    data[0] = gross[31:0];
    data[1] = gross[63:32];
    data[2] = 32'(long_limit);
    data[3] = 32'(short_limit);
    data[4] = 32'h0001_0000 | 32'(reject_mode);
    update(2'd2, id, data);
  endfunction

  // Report in the build's packing, two beats on consecutive edges in the small build
  function automatic void report(bit [127:0] first, bit [127:0] second);
    if (LaneCount > 1) begin
      beat_t data;
      bit [Keep-1:0] keep;
      data = '0;
      data[255:0] = {second, first};
      keep = '0;
      keep[31:0] = '1;
      model.tick(edge_now, 1'b1);
      model.report(edge_now, data, keep, 1'b1);
      edge_now++;
    end else begin
      model.tick(edge_now, 1'b1);
      model.report(edge_now, beat_t'(first), '1, 1'b0);
      edge_now++;
      model.tick(edge_now, 1'b1);
      model.report(edge_now, beat_t'(second), '1, 1'b1);
      edge_now++;
    end
    settle();
  endfunction

  // Quote fill report
  function automatic void fill_report(bit [15:0] account_id, bit [31:0] instrument_id, bit sell,
                                      bit [15:0] qty, bit [31:0] version);
    bit [127:0] first;
    first = {32'd0, qty, 8'd0, 7'd0, sell, instrument_id, account_id, 8'd0, 8'd2};
    report(first, {96'h0, version});
  endfunction

  // Cases
  word_t words[$];
  word_t expected_words[$];
  beat_t beats[$];
  bit [Keep-1:0] keeps[$];
  bit [255:0] bitmap;
  bit [7:0] reasons[256];
  longint t;
  longint t_last;
  int seq;

  function automatic void clear_notice_fields();
    bitmap = '0;
    foreach (reasons[i]) reasons[i] = 8'h00;
  endfunction

  // Market-data record words and probes
  function automatic bit [63:0] md_record(int unsigned instrument, int price, bit clear = 1'b0);
    return {32'(price), 7'd0, clear, 24'(instrument)};
  endfunction

  // Idle until the next edge is target
  function automatic void idle_to(longint target, string what);
    check(edge_now <= target, $sformatf("%s: edge %0d already passed, now %0d", what, target,
                                        edge_now));
    if (edge_now < target) idle(int'(target - edge_now));
  endfunction

  // Word of the notice queue, counted from word 0 of its first notice
  function automatic word_t notice_word(int index);
    if (model.notice_q.size() <= index / LaneCount) return '0;
    return model.notice_q[index/LaneCount].data[128*(index%LaneCount)+:128];
  endfunction

  // Reason of the one entry of a message whose entry beat is accepted at t, 0 when it passed
  function automatic bit [7:0] md_probe(longint t, word_t entry, string what,
                                        bit [7:0] kind = 8'd4);
    word_t probe_words[$];
    word_t reason_word;
    probe_words = {header(kind, 0, 1, seq, 3, 32'h3d00 + 32'(seq)), entry};
    seq++;
    model.egress_q.delete();
    model.notice_q.delete();
    model.exp_audit_q.delete();
    idle_to(t - ((LaneCount > 1) ? 0 : 1), what);
    void'(send(probe_words));
    if (model.notice_q.size() == 0) return 8'h00;
    reason_word = notice_word(1);
    return reason_word[15:8];
  endfunction

  function automatic void md_expect(longint t, word_t entry, bit [7:0] reason, string what,
                                    bit [7:0] kind = 8'd4);
    bit [7:0] seen;
    seen = md_probe(t, entry, what, kind);
    check(seen == reason, $sformatf("%s: entry of the beat at edge %0d has reason %h, expected %h",
                                    what, t, seen, reason));
  endfunction

  // Reasons of the entries of one mass quote whose first entry beat is accepted at t. Entry j
  // travels in the beat accepted at t + (j + 1) / LaneCount in the large build and t + j in the
  // small build.
  function automatic void md_probe_all(longint t, word_t entries[$], string what,
                                       output bit [7:0] reasons[$]);
    word_t probe_words[$];
    probe_words = {header(4, 0, 16'(entries.size()), seq, 3, 32'h3d00 + 32'(seq))};
    foreach (entries[j]) probe_words.push_back(entries[j]);
    seq++;
    model.egress_q.delete();
    model.notice_q.delete();
    model.exp_audit_q.delete();
    idle_to(t - ((LaneCount > 1) ? 0 : 1), what);
    void'(send(probe_words));
    reasons.delete();
    foreach (entries[j]) begin
      word_t reason_word;
      int at;
      at = 1 + j;
      reason_word = notice_word(1 + at / 16);
      reasons.push_back((model.notice_q.size() == 0) ? 8'h00 : reason_word[8*(at%16)+:8]);
    end
  endfunction

  // Entries judged at t and at t + 1: early is put in every lane of the first entry beat, late
  // alone in the next beat
  function automatic void md_expect_pair(longint t, word_t early, word_t late, bit [7:0] early_reason,
                                         bit [7:0] late_reason, string what);
    word_t entries[$];
    bit [7:0] reasons[$];
    int first_beat;
    first_beat = (LaneCount > 1) ? LaneCount - 1 : 1;
    repeat (first_beat) entries.push_back(early);
    entries.push_back(late);
    md_probe_all(t, entries, what, reasons);
    check(reasons[0] == early_reason && reasons[first_beat] == late_reason, $sformatf(
          "%s: entries of the beats at %0d and %0d have reasons %h and %h, expected %h and %h",
          what, t, t + 1, reasons[0], reasons[first_beat], early_reason, late_reason));
  endfunction

  // A register as a read taken at edge a returns it
  function automatic bit [31:0] read_at(longint a, bit [11:0] addr, output bit [31:0] mask);
    bit [31:0] data;
    bit [1:0] resp;
    void'(model.csr_read(a, addr, data, mask, resp));
    return data;
  endfunction

  initial begin
    model = new();
    edge_now = 0;
    tod_now = 1000;
    failures = 0;
    checks = 0;
    seq = 100;

    // Init finished, two sessions, tick class 0 takes any price
    idle(4);
    csr(12'h018, 32'h3);
    csr(12'h040, 32'h7fff_ffff);
    csr(12'h044, 32'h0);
    csr(12'h048, 32'd300);
    csr(12'h04c, 32'h0000_0100);
    instrument(5, 1000, 50, 10, 1000, 64'd1_000_000_000, 0);
    instrument(6, 1000, 1000, 10, 1000, 64'd1_000_000_000, 1);
    instrument(7, 2000, 100, 10, 1000, 64'd1_000_000_000, 0);
    account(3, 64'd1_000_000_000, 10000, 10000, 1'b0);
    account(4, 64'd1_000_000_000, 10000, 10000, 1'b1);
    account(5, 64'd20_000, 10000, 10000, 1'b0);
    idle(4);

    // Registers that do not depend on traffic
    begin
      bit [31:0] data;
      bit [31:0] mask;
      bit [ 1:0] resp;
      void'(model.csr_read(edge_now, 12'h000, data, mask, resp));
      check(data == 32'h5054_5231 && mask == '1 && resp == 0, "ID");
      void'(model.csr_read(edge_now, 12'h004, data, mask, resp));
      check(data == ((LaneCount == 4) ? 32'h0200_0804 : 32'h0080_0201), $sformatf("BUILD %h", data
            ));
      void'(model.csr_read(edge_now, 12'h008, data, mask, resp));
      check(data == ((LaneCount == 4) ? 32'h4000_0400 : 32'h1000_0040), $sformatf("SIZE0 %h", data
            ));
      void'(model.csr_read(edge_now, 12'h00c, data, mask, resp));
      check(data == ((LaneCount == 4) ? 32'h0001_0000 : 32'h0000_2000), $sformatf("SIZE1 %h", data
            ));
      void'(model.csr_read(edge_now, 12'h038, data, mask, resp));
      check(resp == 2'b10, "unlisted address gives SLVERR");
      void'(model.csr_read(edge_now, 12'h018, data, mask, resp));
      check(data == 32'h3 && resp == 0, $sformatf("SESSION_ENABLE read back %h", data));
      void'(model.csr_read(edge_now, 12'h0a8, data, mask, resp));
      check(data == 6 && mask == '1, $sformatf("UPDATES_APPLIED %0d", data));
    end

    // Three-entry mass quote, entry 1 outside the collar, neutralize mode
    words = {
      header(4, 0, 3, seq, 3, 32'h1111),
      quote(5, 1000, 1002, 1, 1),
      quote(5, 1100, 1102, 1, 1),
      quote(7, 2000, 2004, 2, 2)
    };
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    expected_words = words;
    expected_words[2][127:96] = '0;
    pack(expected_words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0,
                    "collar neutralized");
    end
    clear_notice_fields();
    bitmap[1]  = 1'b1;
    reasons[1] = 8'h15;
    notice_words(words[0], bitmap, reasons, 3, 8'h00, 8'h01, expected_words);
    expect_notice(t_last + 7, expected_words, "collar notice");
    expect_quiet("collar");
    check(expected_words.size() == 2 && expected_words[1][31:0] == 32'h0015_0002,
          "notice word 1 starts with 0x02 0x00 0x15 0x00");

    // Collar inclusive: exactly band away passes, one more fails
    words = {header(4, 0, 2, seq, 3, 32'h1112), quote(5, 1050, 0, 1, 0), quote(5, 949, 0, 1, 0)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    expected_words = words;
    expected_words[2][127:96] = '0;
    pack(expected_words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0,
                    "collar edge");
    end
    clear_notice_fields();
    bitmap[1]  = 1'b1;
    reasons[1] = 8'h15;
    notice_words(words[0], bitmap, reasons, 2, 8'h00, 8'h01, expected_words);
    expect_notice(t_last + 7, expected_words, "collar edge notice");
    expect_quiet("collar edge");

    // Tick class 1: threshold 300, even prices from 300 up
    words = {
      header(4, 0, 3, seq, 3, 32'h1113),
      quote(6, 299, 0, 1, 0),
      quote(6, 300, 0, 1, 0),
      quote(6, 301, 0, 1, 0)
    };
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    expected_words = words;
    expected_words[3][127:96] = '0;
    pack(expected_words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0, "tick");
    end
    clear_notice_fields();
    bitmap[2]  = 1'b1;
    reasons[2] = 8'h16;
    notice_words(words[0], bitmap, reasons, 3, 8'h00, 8'h01, expected_words);
    expect_notice(t_last + 7, expected_words, "tick notice");
    expect_quiet("tick");

    // Reject-message mode, every entry passes: released at t_last + 6
    words = {
      header(4, 0, 2, seq, 4, 32'h2221), quote(5, 1000, 1001, 1, 1), quote(7, 2000, 2002, 1, 1)
    };
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    pack(words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t_last + 6, beats[b], keeps[b], b == beats.size() - 1, 1'b0, "held release");
    end
    expect_quiet("held release");

    // Reject-message mode, entry 1 fails: dropped, restored, then the fence
    begin
      longint headroom_before;
      longint fence_end;
      slot_t slot_before;
      slot_t slot_after;
      headroom_before = model.headroom(4);
      slot_before = model.slots[longint'({16'd4, 32'd5})];
      words = {
        header(4, 0, 2, seq, 4, 32'h2222), quote(5, 1010, 1012, 5, 5), quote(7, 2500, 2502, 1, 1)
      };
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      clear_notice_fields();
      bitmap[1]  = 1'b1;
      reasons[1] = 8'h15;
      notice_words(words[0], bitmap, reasons, 2, 8'h0b, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "entry drop notice");
      expect_quiet("entry drop");
      idle(8);
      check(model.headroom(4) == headroom_before, $sformatf(
            "restore headroom %0d, expected %0d", model.headroom(4), headroom_before));
      slot_after = model.slots[longint'({16'd4, 32'd5})];
      check(slot_after == slot_before && slot_after.bid_price == 1000 &&
              slot_after.multiplier == 10 && slot_after.version[7:0] == 0,
            "restore brings the whole quote back");
      fence_end = t_last + 5 + 16 + ((LaneCount == 1) ? 2 : 1);

      // Fenced right behind it
      words = {header(4, 0, 1, seq, 4, 32'h2223), quote(5, 1000, 1001, 1, 1)};
      t = send(words);
      seq++;
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(edge_now - 1 + 7, expected_words, "fence notice");
      expect_quiet("fence");

      // First beat at the last fenced edge, then after it
      idle(int'(fence_end - edge_now));
      words = {header(4, 0, 1, seq, 4, 32'h2224), quote(5, 1000, 1001, 1, 1)};
      t = send(words);
      seq++;
      check(t == fence_end, "fence edge reached");
      notice_words(words[0], bitmap, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(edge_now - 1 + 7, expected_words, "fence last edge notice");
      expect_quiet("fence last edge");
      words = {header(4, 0, 1, seq, 4, 32'h2225), quote(5, 1000, 1001, 1, 1)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      pack(words, beats, keeps);
      foreach (beats[b]) begin
        expect_egress(t_last + 6, beats[b], keeps[b], b == beats.size() - 1, 1'b0, "after fence");
      end
      expect_quiet("after fence");
    end


    // Sequence rule on session 1
    begin
      automatic int sequence_cases[5] = '{500, 503, 504, 502, 505};
      automatic bit passes[5] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
      foreach (sequence_cases[i]) begin
        words = {header(5, 1, 0, 32'(sequence_cases[i]), 3, 32'h0)};
        t = send(words);
        if (passes[i]) begin
          pack(words, beats, keeps);
          expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "sequence pass");
        end else begin
          clear_notice_fields();
          notice_words(words[0], bitmap, reasons, 0, 8'h04, 8'h02, expected_words);
          expect_notice(t + 7, expected_words, "sequence notice");
        end
        expect_quiet($sformatf("sequence %0d", sequence_cases[i]));
      end
    end

    // Gross limit: headroom exactly zero passes, then limit changes move headroom
    words = {header(4, 0, 1, seq, 5, 32'h3331), quote(5, 1000, 0, 2, 0)};
    t = send(words);
    seq++;
    check(model.headroom(5) == 0, $sformatf("headroom at the limit %0d", model.headroom(5)));
    check(model.exposure(5) == 20000, $sformatf("exposure %0d", model.exposure(5)));
    model.egress_q.delete();
    words = {header(4, 0, 2, seq, 5, 32'h3332), quote(7, 2000, 0, 1, 0), quote(5, 1000, 0, 1, 0)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    expected_words = words;
    expected_words[1][127:96] = '0;
    pack(expected_words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0, "gross");
    end
    clear_notice_fields();
    bitmap[0]  = 1'b1;
    reasons[0] = 8'h1b;
    notice_words(words[0], bitmap, reasons, 2, 8'h00, 8'h01, expected_words);
    expect_notice(t_last + 7, expected_words, "gross notice");
    expect_quiet("gross");
    check(model.headroom(5) == 10000, $sformatf("headroom after requote %0d", model.headroom(5)));
    account(5, 64'd30_000, 10000, 10000, 1'b0);
    check(model.headroom(5) == 20000, $sformatf("headroom after raise %0d", model.headroom(5)));
    account(5, 64'd5_000, 10000, 10000, 1'b0);
    check(model.headroom(5) == -5000, $sformatf("headroom after cut %0d", model.headroom(5)));
    words = {header(4, 0, 1, seq, 5, 32'h3333), quote(5, 1000, 0, 1, 0)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    clear_notice_fields();
    bitmap[0]  = 1'b1;
    reasons[0] = 8'h1b;
    notice_words(words[0], bitmap, reasons, 1, 8'h00, 8'h01, expected_words);
    expect_notice(t_last + 7, expected_words, "negative headroom notice");
    model.egress_q.delete();
    check(model.headroom(5) == 5000, $sformatf(
          "neutralized entry returns old %0d", model.headroom(5)));

    // Update queue of 8, SLVERR when full or kind 0, level in STATUS
    begin
      bit [31:0] data[8];
      bit [31:0] value;
      bit [31:0] mask;
      bit [1:0] resp;
      longint applied;
      data = '{default: 0};
      stage(16'd100, data, 1'b0);
      for (int i = 0; i < 8; i++) csr(12'h0a4, 32'd1, 2'b00, 1'b0);
      csr(12'h0a4, 32'd1, 2'b10, 1'b0);
      csr(12'h0a4, 32'd0, 2'b10, 1'b0);
      idle(4, 1'b0);
      void'(model.csr_read(edge_now, 12'h010, value, mask, resp));
      check(value[12:8] == 5'h18 && mask[12:8] == '1 && resp == 2'b00, $sformatf(
            "STATUS queue %h mask %h", value, mask));
      applied = model.updates_applied;

      // Full for a commit at the edge that applies one, free at the next edge
      csr(12'h0a4, 32'd1, 2'b10);
      csr(12'h0a4, 32'd1, 2'b00);
      idle(8);
      check(model.updates_applied == applied + 9, "one update per idle edge");
      csr(12'h0a4, 32'd0, 2'b10);
    end

    // Throttle on session 1: one message token per millisecond
    begin
      bit [31:0] data[8];
      data = '{default: 0};
      data[0] = 32'd1;
      data[1] = 32'd1000;
      data[2] = 32'd1;
      update(2'd3, 16'h0001, data);
      words = {header(5, 1, 0, 506, 3, 32'h0)};
      t = send(words);
      pack(words, beats, keeps);
      expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "throttle first");
      words = {header(5, 1, 0, 507, 3, 32'h0)};
      t = send(words);
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h07, 8'h02, expected_words);
      expect_notice(t + 7, expected_words, "throttle notice");
      tod_now += 1_000_000;
      words = {header(5, 1, 0, 508, 3, 32'h0)};
      t = send(words);
      pack(words, beats, keeps);
      expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "throttle refilled");
      expect_quiet("throttle");
    end

    // Execution reports on a fresh quote of account 3
    begin
      longint start;
      longint after_quote;
      bit [127:0] first;
      bit [127:0] second;
      bit [31:0] version;
      start = model.headroom(3);
      words = {header(4, 0, 1, seq, 3, 32'h4441), quote(7, 2000, 2010, 4, 3)};
      t = send(words);
      version = {24'(seq), 8'd0};
      seq++;
      model.egress_q.delete();
      after_quote = model.headroom(3);
      check(start - after_quote == 140300 - 80080, $sformatf(
            "quote replace delta %0d", start - after_quote));
      first  = {32'd2000, 16'd3, 8'd0, 8'd0, 32'd7, 16'd3, 8'd0, 8'd2};
      second = {96'h0, version};
      report(first, second);
      idle(9);
      check(model.headroom(3) == after_quote + 60000, "fill credit");
      check(model.slots[longint'({16'd3, 32'd7})].position == 3, "fill position");
      second = {96'h0, version - 32'd1};
      report(first, second);
      idle(9);
      check(model.headroom(3) == after_quote + 60000, "old version fill credits nothing");
      check(model.slots[longint'({16'd3, 32'd7})].position == 6, "old version fill moves position");
      first  = {32'd0, 16'd0, 8'd0, 8'd1, 32'd7, 16'd3, 8'd0, 8'd3};
      second = {96'h0, version};
      report(first, second);
      idle(9);
      check(model.headroom(3) == after_quote + 60000 + 60300, "cancel returns ask notional");
      check(model.exposure(3) + model.headroom(3) == 1_000_000_000, "headroom plus exposure");
    end

    // Framing: short tlast after the commit point aborts, before it drops whole
    begin
      int count;
      longint headroom_start;
      longint abort_start;
      count = 11 * LaneCount - 1;
      headroom_start = model.headroom(3);
      words = {header(4, 0, 16'(count), seq, 3, 32'h5551)};
      for (int j = 0; j < count; j++) words.push_back(quote(7, 2000, 0, 1, 0));
      t = send(words, 8);
      seq++;
      pack(words, beats, keeps);
      for (int b = 0; b < 8; b++) begin
        expect_egress(t + 12 + longint'(b), beats[b], keeps[b], 1'b0, 1'b0, "abort prefix");
      end
      expect_egress(t + 8 + 12, beats[8], keeps[8], 1'b1, 1'b1, "abort beat");
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 8 * LaneCount - 1, 8'h02, 8'h04, expected_words);
      expect_notice(t + 8 + 7, expected_words, "abort notice");
      expect_quiet("abort");
      check(model.headroom(3) == headroom_start, "abort restores headroom");

      // The abort fences account 3 through t + 39 (small) or t + 40 (large)
      abort_start = t;
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      notice_words(words[0], '0, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(t + 7, expected_words, "fence after abort");
      expect_quiet("fence after abort");

      // A fenced message keeps FENCE over its own framing error and sets no fence
      words = {header(4, 0, 16'(count), seq, 3, 32'h5551)};
      for (int j = 0; j < count; j++) words.push_back(quote(7, 2000, 0, 1, 0));
      t = send(words, 3);
      seq++;
      notice_words(words[0], '0, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(t + 3 + 7, expected_words, "fenced framing notice");
      expect_quiet("fenced framing");

      // Past the abort's fence, before the end of one the fenced message would have set
      idle(int'(abort_start + 41 - edge_now));
      words = {header(4, 0, 16'(count), seq, 3, 32'h5551)};
      for (int j = 0; j < count; j++) words.push_back(quote(7, 2000, 0, 1, 0));
      t = send(words, 3);
      seq++;
      check(t == abort_start + 41, "early framing case timing");
      notice_words(words[0], bitmap, reasons, 3 * LaneCount - 1, 8'h02, 8'h02, expected_words);
      expect_notice(t + 3 + 7, expected_words, "early framing notice");
      expect_quiet("early framing");

      // A framing drop after the first beat fences the account as well
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      notice_words(words[0], '0, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(t + 7, expected_words, "fence after framing drop");
      expect_quiet("fence after framing drop");
      idle(32);
    end

    // Long framing and a bad keep end the message at the beat that shows them
    begin
      int count;
      count = 3 * LaneCount - 1;
      words = {header(4, 0, 16'(count), seq, 3, 32'h5552)};
      for (int j = 0; j < count; j++) words.push_back(quote(7, 2000, 0, 1, 0));
      pack(words, beats, keeps);
      t = edge_now;
      for (int b = 0; b < 5; b++) begin
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, (b < 3) ? beats[b] : '0, '1, b == 4, 64'(tod_now));
        edge_now++;
      end
      settle();
      seq++;
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 2 * LaneCount - 1, 8'h02, 8'h02, expected_words);
      expect_notice(t + 2 + 7, expected_words, "long framing notice");
      expect_quiet("long framing");

      words[0][63:32] = seq;
      words[0][79:64] = 16'd4;
      pack(words, beats, keeps);
      t = edge_now;
      for (int b = 0; b < 3; b++) begin
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, beats[b], (b == 1) ? keeps[b] >> 1 : keeps[b], b == 2,
                      64'(tod_now));
        edge_now++;
      end
      settle();
      seq++;
      notice_words(words[0], bitmap, reasons, LaneCount - 1, 8'h02, 8'h02, expected_words);
      expect_notice(t + 1 + 7, expected_words, "keep framing notice");
      expect_quiet("keep framing");

      // and so does a reject-mode framing drop
      words = {header(4, 0, 1, seq, 4, 32'h5553), quote(5, 1000, 1001, 1, 1)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      notice_words(words[0], '0, reasons, 0, 8'h08, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "reject-mode framing fence");
      expect_quiet("reject-mode framing fence");
    end

    idle(32);

    // Single orders, duplicate and unknown client ids
    words = {header(1, 0, 1, seq, 3, 32'h77), order(7, 2000, 5, 1'b0)};
    t = send(words);
    seq++;
    pack(words, beats, keeps);
    foreach (beats[b]) begin
      expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0,
                    "new order");
    end
    expect_quiet("new order");
    words[0][63:32] = seq;
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    clear_notice_fields();
    notice_words(words[0], bitmap, reasons, 0, 8'h09, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "duplicate");
    expect_quiet("duplicate");
    words = {header(2, 0, 0, seq, 3, 32'h78)};
    t = send(words);
    seq++;
    notice_words(words[0], bitmap, reasons, 0, 8'h0a, 8'h02, expected_words);
    expect_notice(t + 7, expected_words, "unknown id");
    expect_quiet("unknown id");

    // A single order dropped for its entry: reason 0 in neutralize mode, ENTRY in reject mode
    words = {header(1, 0, 1, seq, 3, 32'h79), order(7, 2000, 2000, 1'b0)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    clear_notice_fields();
    bitmap[0]  = 1'b1;
    reasons[0] = 8'h14;
    notice_words(words[0], bitmap, reasons, 1, 8'h00, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "neutralize order drop");
    expect_quiet("neutralize order drop");
    words = {header(1, 0, 1, seq, 4, 32'h7a), order(7, 2000, 2000, 1'b1)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    notice_words(words[0], bitmap, reasons, 1, 8'h0b, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "reject order drop");
    expect_quiet("reject order drop");

    // A new order one beat back counts as open for a cancel and makes a new order a duplicate,
    // whatever its own outcome
    words = {header(1, 0, 1, seq, 4, 32'h7b), order(7, 2000, 2000, 1'b1)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    notice_words(words[0], bitmap, reasons, 1, 8'h0b, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "order ahead of a cancel");
    expect_quiet("order ahead of a cancel");
    words = {header(2, 0, 0, seq, 4, 32'h7b)};
    t = send(words);
    seq++;
    pack(words, beats, keeps);
    expect_egress(t + 6, beats[0], keeps[0], 1'b1, 1'b0, "cancel right behind a dropped order");
    expect_quiet("cancel right behind a dropped order");
    words = {header(1, 0, 1, seq, 4, 32'h7c), order(7, 2000, 2000, 1'b1)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    notice_words(words[0], bitmap, reasons, 1, 8'h0b, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "order ahead of a new order");
    expect_quiet("order ahead of a new order");
    words = {header(1, 0, 1, seq, 4, 32'h7c), order(7, 2000, 1, 1'b1)};
    t = send(words);
    t_last = edge_now - 1;
    seq++;
    clear_notice_fields();
    notice_words(words[0], bitmap, reasons, 0, 8'h09, 8'h02, expected_words);
    expect_notice(t_last + 7, expected_words, "new order right behind its key");
    expect_quiet("new order right behind its key");
    idle(2);
    words = {header(2, 0, 0, seq, 4, 32'h7c)};
    t = send(words);
    seq++;
    notice_words(words[0], bitmap, reasons, 0, 8'h0a, 8'h02, expected_words);
    expect_notice(t + 7, expected_words, "cancel two beats behind a dropped order");
    expect_quiet("cancel two beats behind a dropped order");
    bitmap[0]  = 1'b1;
    reasons[0] = 8'h14;

    // and it sets no fence
    words = {header(5, 0, 0, seq, 4, 32'h0)};
    t = send(words);
    seq++;
    pack(words, beats, keeps);
    expect_egress(t + 6, beats[0], keeps[0], 1'b1, 1'b0, "no fence after order drop");
    expect_quiet("no fence after order drop");

    // Open-order set of 4: a fifth new order in one set gets CAPACITY, the four stay open
    begin
      int set_bits;
      bit [31:0] clients[5];
      set_bits = (LaneCount == 4) ? 12 : 9;
      foreach (clients[k]) begin
        clients[k] = (32'(k + 1) << set_bits) | ((32'h155 ^ 32'(k + 1) ^ 32'd3) & 32'h1ff);
        check(
            ((clients[k] ^ (clients[k] >> set_bits) ^ 32'd3) & ((32'd1 << set_bits) - 1)) ==
                  32'h155,
            $sformatf("client %h outside the chosen set", clients[k]));
      end
      foreach (clients[k]) begin
        words = {header(1, 0, 1, seq, 3, clients[k]), order(7, 2000, 1, 1'b1)};
        t = send(words);
        t_last = edge_now - 1;
        seq++;
        if (k < 4) begin
          pack(words, beats, keeps);
          foreach (beats[b]) begin
            expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0,
                          "order into the set");
          end
        end else begin
          clear_notice_fields();
          bitmap[0]  = 1'b1;
          reasons[0] = 8'h18;
          notice_words(words[0], bitmap, reasons, 1, 8'h00, 8'h02, expected_words);
          expect_notice(t_last + 7, expected_words, "order set full");
        end
        expect_quiet($sformatf("order %0d into one set", k));
      end
      words = {header(1, 0, 1, seq, 3, clients[3]), order(7, 2000, 1, 1'b1)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h09, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "duplicate in a full set");
      expect_quiet("duplicate in a full set");
    end

    // Fills while a reject-mode message is undecided: the replaced quote's fill moves the
    // position only, another slot's fill credits headroom, and the drop keeps both
    begin
      bit [31:0] version_bid;
      bit [31:0] version_other;
      longint start;
      longint key_bid;
      longint key_other;
      int count;
      key_bid = longint'({16'd4, 32'd7});
      key_other = longint'({16'd4, 32'd6});
      count = 16 * LaneCount - 1;
      words = {
        header(4, 0, 2, seq, 4, 32'h8881), quote(7, 2000, 0, 20, 0), quote(6, 1000, 0, 10, 0)
      };
      t = send(words);
      version_bid = {24'(seq), 8'd0};
      version_other = {24'(seq), 8'd1};
      seq++;
      model.egress_q.delete();
      start = model.headroom(4);
      words = {header(4, 0, 16'(count), seq, 4, 32'h8882)};
      for (int j = 0; j < count - 1; j++) words.push_back(quote(7, 2000, 0, 5, 0));
      words.push_back(quote(7, 2500, 0, 5, 0));
      seq++;
      pack(words, beats, keeps);
      foreach (beats[b]) begin
        if (b == 2) begin
          fill_report(4, 7, 1'b0, 8, version_bid);
          fill_report(4, 6, 1'b0, 4, version_other);
        end
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, beats[b], keeps[b], b == beats.size() - 1, 64'(tod_now));
        edge_now++;
        tod_now += 3;
      end
      settle();
      idle(20);
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h0b,
            "undecided message dropped with ENTRY");
      model.notice_q.delete();
      expect_quiet("fills during a doomed message");
      check(model.headroom(4) == start + 40000, $sformatf(
            "headroom %0d after the drop, expected %0d", model.headroom(4), start + 40000));
      check(
          model.slots[key_bid].position == 8 && model.slots[key_bid].bid_quantity == 20 &&
            model.slots[key_bid].version == version_bid && model.slots[key_bid].notional == 400000,
          "replaced quote's quantities and notional back with the fill's position");
      check(model.slots[key_other].bid_quantity == 6, "credited fill lowers the live bid");
    end

    // Marker rule: an update committed at c reaches a message starting at c + 2 or later
    begin
      bit [31:0] data[8];
      longint commit_edge;
      instrument_data(1000, 200, 10, 1000, 64'd1_000_000_000, 0, data);
      stage(16'd5, data);
      commit_edge = edge_now;
      csr(12'h0a4, 32'd1);
      words = {header(4, 0, 1, seq, 3, 32'h6661), quote(5, 1100, 0, 1, 0)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      check(t == commit_edge + 1, "marker case timing");
      clear_notice_fields();
      bitmap[0]  = 1'b1;
      reasons[0] = 8'h15;
      notice_words(words[0], bitmap, reasons, 1, 8'h00, 8'h01, expected_words);
      expect_notice(t_last + 7, expected_words, "before marker");
      model.egress_q.delete();
      words = {header(4, 0, 1, seq, 3, 32'h6662), quote(5, 1100, 0, 1, 0)};
      t = send(words);
      seq++;
      pack(words, beats, keeps);
      foreach (beats[b]) begin
        expect_egress(t + 12 + longint'(b), beats[b], keeps[b], b == beats.size() - 1, 1'b0,
                      "after marker");
      end
      expect_quiet("marker");
    end

    // Kill all: message at k + 4 rejected, one mass cancel per enabled session
    begin
      longint kill_edge;
      kill_edge = edge_now;
      csr(12'h020, 32'h1);
      idle(2);

      // First beat at k + 3 is not rejected, at k + 4 it is
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      check(t == kill_edge + 3, "kill case timing, k + 3");
      pack(words, beats, keeps);
      expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "message at k + 3");
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      check(t == kill_edge + 4, "kill case timing");
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h06, 8'h02, expected_words);
      expect_notice(t + 7, expected_words, "kill notice");
      idle(6);
      idle(1, 1'b0);
      for (int s = 0; s < 2; s++) begin
        beat_t data;
        exp_beat_t beat;
        data = '0;
        data[127:0] = header(5, 8'(s), 0, 0, 16'hffff, 0);
        data[95:80] = 16'h8000;
        check(model.egress_q.size() > 0, "mass cancel predicted");
        if (model.egress_q.size() > 0) begin
          beat = model.egress_q.pop_front();
          check(beat.data == data && beat.keep == Keep'(16'hffff) && beat.last, $sformatf(
                "mass cancel %0d: %h", s, beat.data));
          check(beat.due == kill_edge + 8 + longint'(s) + 12 && beat.deadline == 0, $sformatf(
                "mass cancel %0d enters at k + %0d, expected k + %0d", s, beat.due - 12 - kill_edge,
                8 + s));
        end
      end
      expect_quiet("kill");
      csr(12'h020, 32'h0);
      idle(4);
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      pack(words, beats, keeps);
      expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "after unkill");
      expect_quiet("unkill");
    end

    // Quote-slot sets by the hash, worked by hand for each build
    begin
      ptr_model scratch;
      longint keys[5];
      bit wide_build;
      scratch = new();
      wide_build = LaneCount == 4;
      check(scratch.slot_set(16'd1, 32'd0) == (wide_build ? 32'h2000 : 32'h400),
            "slot set of account 1");
      check(scratch.slot_set(16'h21, wide_build ? 32'h3fff : 32'h7ff
            ) == (wide_build ? 32'h1eff : 32'h3df), "slot set of account 0x21");
      check(scratch.slot_set(16'd0, wide_build ? 32'h4005 : 32'h805) == 32'd5,
            "instrument bits above the set");
      check(scratch.slot_set(16'h3f, 32'd0) == (wide_build ? 32'h3f00 : 32'h7e0),
            "slot set of account 0x3f");
      foreach (keys[k]) begin
        keys[k] = longint'({16'(k), 32'(scratch.slot_set(16'(k), 32'd9))});
        check(scratch.slot_set(16'(k), keys[k][31:0]) == 32'd9, "key in set 9");
      end
      for (int k = 0; k < 4; k++) begin
        check(!scratch.set_full(keys[4]), $sformatf("set 9 full after %0d slots", k));
        scratch.put_slot(keys[k], scratch.empty_slot());
      end
      check(scratch.set_full(keys[4]), "set 9 full after 4 slots");
      scratch.put_slot(keys[0], scratch.empty_slot());
      check(scratch.set_full(keys[4]), "rewrite keeps set 9 full");
      scratch.drop_slot(keys[2]);
      check(!scratch.set_full(keys[4]), "freed slot makes room in set 9");
    end

    // Reports apply between the beats of r + 8 and r + 9, and an entry of a fenced message at
    // r + 7 or r + 8 still leaves the report only the position
    begin
      bit [31:0] version;
      longint start;
      longint r;
      longint key;
      key = longint'({16'd6, 32'd7});
      account(6, 64'd1_000_000_000, 10000, 10000, 1'b1);
      words = {header(4, 0, 1, seq, 6, 32'h9991), quote(7, 2000, 0, 4, 0)};
      t = send(words);
      version = {24'(seq), 8'd0};
      seq++;
      model.egress_q.delete();
      idle(40);
      start = model.headroom(6);
      fill_report(6, 7, 1'b0, 1, version);
      r = edge_now - 1;
      idle(8);
      check(model.headroom(6) == start, "report applied before r + 9");
      idle(1);
      check(model.headroom(6) == start + 20000 && model.slots[key].bid_quantity == 3,
            "report applied at r + 9");

      // Doom a message of account 6, then fill against fenced messages
      words = {header(4, 0, 1, seq, 6, 32'h9992), quote(5, 1400, 0, 1, 0)};
      t = send(words);
      seq++;
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h0b,
            "doomed message dropped for its entry");
      model.notice_q.delete();
      idle(8);

      // Fill A at r1 ahead of a fenced entry at r1 + 3, fill B at r2 = r1 + 5 with one at r2 + 4
      start = model.headroom(6);
      fill_report(6, 7, 1'b0, 1, version);
      r = edge_now - 1;
      idle(int'(r + 3 - edge_now) - (LaneCount == 1 ? 1 : 0));
      words = {header(4, 0, 1, seq, 6, 32'h9993), quote(7, 2000, 0, 9, 0)};
      t = send(words);
      seq++;
      r = r + 5;
      idle(int'(r - (LaneCount == 1 ? 1 : 0) - edge_now));
      fill_report(6, 7, 1'b0, 1, version);
      idle(int'(r + 4 - edge_now) - (LaneCount == 1 ? 1 : 0));
      words = {header(4, 0, 1, seq, 6, 32'h9994), quote(7, 2000, 0, 9, 0)};
      t = send(words);
      seq++;
      idle(12);
      check(model.headroom(6) == start + 20000 && model.slots[key].bid_quantity == 2 &&
              model.slots[key].position == 3,
            "fill ahead of a fenced entry takes the live quote, one behind it the position only");
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h08 &&
              model.notice_q[$].data[87:80] == 8'h08, "both fenced");
      model.notice_q.delete();
      expect_quiet("reports and fences");

      // A packet of the wrong shape is counted and changes nothing
      start = model.counters[CountReportsUnknown];
      model.tick(edge_now, 1'b1);
      model.report(edge_now, '0, '1, LaneCount == 1 ? 1'b1 : 1'b1);
      edge_now++;
      settle();
      idle(10);
      check(model.counters[CountReportsUnknown] == start + 1, "malformed report counted");

      // Peek at a quiet point
      idle(40);
      csr(12'h300, 32'd6);
      csr(12'h304, 32'd7);
      csr(12'h308, 32'd1);
      begin
        bit [31:0] data;
        bit [31:0] mask;
        bit [ 1:0] resp;
        void'(model.csr_read(edge_now, 12'h30c, data, mask, resp));
        check(mask[0] == 1'b1 && data[0] == 1'b1, "peek busy right after the start");
        idle(70);
        void'(model.csr_read(edge_now, 12'h30c, data, mask, resp));
        check(mask[1:0] == 2'b11 && data[1:0] == 2'b10, "peek found the slot and is done");
        void'(model.csr_read(edge_now, 12'h32c, data, mask, resp));
        check(mask == '1 && data == 32'd2, "peek live quantities");
        void'(model.csr_read(edge_now, 12'h310, data, mask, resp));
        check(mask == '1 && data == 32'(model.headroom(6)), "peek headroom");
        void'(model.csr_read(edge_now, 12'h328, data, mask, resp));
        check(data == 32'd3, "peek position");
      end
    end

    // A freed way stays taken for new keys until r + 11
    begin
      ptr_model scratch;
      longint keys[5];
      scratch = new();
      foreach (keys[k]) keys[k] = longint'({16'(k), 32'(scratch.slot_set(16'(k), 32'd9))});
      for (int k = 0; k < 4; k++) scratch.put_slot(keys[k], scratch.empty_slot());
      scratch.now = 100;
      scratch.free_way(keys[2], 100);
      scratch.now = 110;
      check(scratch.set_full(keys[4]), "freed way taken at r + 10");
      check(!scratch.set_full(keys[2]), "freed way kept for its own key");
      scratch.now = 111;
      check(!scratch.set_full(keys[4]), "freed way free at r + 11");
    end

    // Write pool: every entry on one slot keeps the count at 5 x LaneCount + 1, distinct slots
    // in one bank that the lanes keep reading pass the hold
    begin
      ptr_model_pool pool;
      int banks[LaneCount];
      pool_write_t writes[$];
      pool_write_t write;
      int steady;
      pool = new();
      foreach (banks[lane]) banks[lane] = 1;
      steady = 0;
      for (longint x = 0; x < 60; x++) begin
        pool.step(x);
        if (x >= 20 && pool.count_after[x] == 5 * LaneCount + 1) steady++;
        pool.beat_reads(x, banks);
        writes.delete();
        for (int lane = 0; lane < LaneCount; lane++) begin
          write.key  = 77;
          write.bank = 1;
          writes.push_back(write);
        end
        pool.beat_writes(x, writes);
      end
      check(steady == 40, $sformatf("one-slot count steady at 5 x LaneCount + 1 in %0d of 40 edges",
                                    steady));
      pool.clear();
      for (longint x = 0; x < 60; x++) begin
        pool.step(x);
        pool.beat_reads(x, banks);
        writes.delete();
        for (int lane = 0; lane < LaneCount; lane++) begin
          write.key  = 1000 + x * LaneCount + lane;
          write.bank = 1;
          writes.push_back(write);
        end
        pool.beat_writes(x, writes);
      end
      check(pool.hold(60), "distinct slots in a bank read every cycle hold the ingress");

      // 4 x LaneCount + 8 hot slots in a bank read every cycle never hold, one more does
      for (int extra = 0; extra < 2; extra++) begin
        int ring;
        bit held;
        ring = 4 * LaneCount + 8 + extra;
        held = 1'b0;
        pool.clear();
        for (longint x = 0; x < 200; x++) begin
          pool.step(x);
          if (pool.hold(x)) held = 1'b1;
          pool.beat_reads(x, banks);
          writes.delete();
          for (int lane = 0; lane < LaneCount; lane++) begin
            write.key  = 2000 + (x * LaneCount + lane) % ring;
            write.bank = 1;
            writes.push_back(write);
          end
          pool.beat_writes(x, writes);
        end
        check(held == (extra == 1), $sformatf("%0d hot slots in a read bank: hold %0b", ring, held));
      end
    end

    // A single-order report sees the orders with l <= r - 3, and a fill takes at most the open
    // quantity
    begin
      bit [127:0] first;
      longint unknown;
      longint okey;
      idle(32);
      okey = longint'({16'd3, 32'h7d});
      words = {header(1, 0, 1, seq, 3, 32'h7d), order(7, 2000, 5, 1'b0)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      unknown = model.counters[CountReportsUnknown];
      first = {32'd2000, 16'd9, 8'd1, 8'd0, 32'd7, 16'd3, 8'd0, 8'd2};
      report(first, {96'h0, 32'h7d});
      idle(12);
      check(model.counters[CountReportsUnknown] == unknown + 1,
            "fill right behind its new order finds no order");
      check(model.orders.exists(okey), "order stays open after a fill that did not see it");
      report(first, {96'h0, 32'h7d});
      idle(12);
      check(model.counters[CountReportsUnknown] == unknown + 1, "later fill finds its order");
      check(!model.orders.exists(okey), "fill above the open quantity removes the order");

      // A slot that an order creates has its version closed, so the order's cancel frees it
      instrument(8, 2000, 100, 10, 1000, 64'd1_000_000_000, 0);
      idle(4);
      check(!model.slots.exists(longint'({16'd3, 32'd8})), "no slot before the order");
      words = {header(1, 0, 1, seq, 3, 32'h7e), order(8, 2000, 5, 1'b0)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      idle(4);
      check(model.slots.exists(longint'({16'd3, 32'd8})), "order creates its slot");
      check(model.slots[longint'({16'd3, 32'd8})].version_closed, "order slot version closed");
      first = {32'd2000, 16'd0, 8'd1, 8'd0, 32'd8, 16'd3, 8'd0, 8'd3};
      report(first, {96'h0, 32'h7e});
      idle(12);
      check(model.counters[CountReportsUnknown] == unknown + 1, "order cancel finds its order");
      check(!model.slots.exists(longint'({16'd3, 32'd8})), "order cancel frees the order's slot");
    end

    // An all-scope unkill while the pin is high has no effect
    begin
      ptr_model_kill_state kills;
      kill_event_t kill_in;
      kills = new();
      kill_in = '{set_edge: 0, kill: 1'b1, scope: 2'd0, session: 8'd0, account: 16'd0,
                  from_pin: 1'b1, from_watchdog: 1'b0};
      kills.apply(kill_in);
      kill_in.from_pin = 1'b0;
      kills.apply(kill_in);
      kill_in.kill = 1'b0;
      kills.apply(kill_in);
      kill_in.from_pin = 1'b1;
      kills.apply(kill_in);
      check(kills.all(), "host kill stays after an unkill while the pin is high");
      kill_in.from_pin = 1'b0;
      kills.apply(kill_in);
      check(!kills.all(), "unkill with the pin low clears the host kill");
    end

    // Only a write that changes WATCHDOG_PERIOD restarts the count
    begin
      longint start;
      csr(RegWatchdogPeriod, 32'd0);
      start = model.watchdog_start;
      idle(3);
      csr(RegWatchdogPeriod, 32'd0);
      check(model.watchdog_start == start, "same period keeps the count");
      csr(RegWatchdogPeriod, 32'd100000);
      check(model.watchdog_start == edge_now - 1, "new period restarts the count");
      csr(RegWatchdogPeriod, 32'd0);
    end


    // SIDE: a new order with side byte 2 is dropped for its entry, a replace with side byte 2
    // is UNKNOWN_ID, a quote report with side byte 2 is unknown and a single-order report ignores
    // its side byte
    begin
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      longint unknown;
      longint okey;
      longint start;
      longint key;
      slot_t prior;
      idle(40);
      words = {header(1, 0, 1, seq, 3, 32'h1c01), order_side(7, 2000, 5, 8'd2)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      clear_notice_fields();
      bitmap[0]  = 1'b1;
      reasons[0] = 8'h1c;
      notice_words(words[0], bitmap, reasons, 1, 8'h00, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "SIDE drop, neutralize");
      expect_quiet("SIDE drop, neutralize");
      check(!model.orders.exists(longint'({16'd3, 32'h1c01})), "SIDE order not open");
      words = {header(1, 0, 1, seq, 4, 32'h1c02), order_side(7, 2000, 5, 8'hff)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      notice_words(words[0], bitmap, reasons, 1, 8'h0b, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "SIDE drop, reject mode");
      expect_quiet("SIDE drop, reject mode");

      // An open buy of 5, replaced with side byte 2 and then with side byte 0
      okey = longint'({16'd3, 32'h1c03});
      words = {header(1, 0, 1, seq, 3, 32'h1c03), order(7, 2000, 5, 1'b0)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      idle(4);
      words = {header(3, 0, 1, seq, 3, 32'h1c03), order_side(7, 2000, 6, 8'd2)};
      t = send(words);
      t_last = edge_now - 1;
      seq++;
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h0a, 8'h02, expected_words);
      expect_notice(t_last + 7, expected_words, "replace with side byte 2");
      expect_quiet("replace with side byte 2");
      check(model.orders[okey].quantity == 5, "order kept after a refused replace");
      idle(4);
      words = {header(3, 0, 1, seq, 3, 32'h1c03), order_side(7, 2000, 6, 8'd0)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      expect_quiet("replace with side byte 0");
      check(model.orders[okey].quantity == 6, "replace with side byte 0 accepted");

      // A quote fill with side byte 2 is counted and changes nothing
      idle(20);
      words = {header(4, 0, 1, seq, 3, 32'h1c04), quote(5, 1000, 1002, 7, 7)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      idle(20);
      key = longint'({16'd3, 32'd5});
      prior = model.slots[key];
      unknown = model.counters[CountReportsUnknown];
      start = model.headroom(3);
      report(report_word(8'd2, 16'd3, 32'd5, 8'd2, 8'd0, 16'd3), {96'h0, prior.version});
      idle(12);
      check(model.counters[CountReportsUnknown] == unknown + 1, "quote report side 2 unknown");
      check(model.slots[key] == prior && model.headroom(3) == start,
            "quote report side 2 changes nothing");

      // An order fill with side byte 7 acts on the order's own side
      report(report_word(8'd2, 16'd3, 32'd99, 8'd7, 8'd1, 16'd2), {96'h0, 32'h1c03});
      idle(12);
      check(model.counters[CountReportsUnknown] == unknown + 1, "order report side 7 found");
      check(model.orders[okey].quantity == 4 &&
              model.slots[longint'({16'd3, 32'd7})].open_buy >= 4,
            "order fill with side byte 7 takes from the buy");
      check(model.headroom(3) == start + 2 * 2000 * 10, "order fill credit");

      // The audit reason set has bit 12 for SIDE
      check(model.exp_audit_q.size() > 0, "audit records kept");
    end

    // KILL writes of scope 3, of a session or account past the counts, kill or unkill, are
    // refused with SLVERR and counted, and change no kill state
    begin
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      longint refused;
      longint changed;
      refused = model.counters[CountKillsRefused];
      changed = model.kill_change_edge;
      csr(12'h020, 32'h7, 2'b10);
      csr(12'h020, 32'h6, 2'b10);
      csr(12'h020, {16'd0, 8'(SessionCount), 8'h03}, 2'b10);
      csr(12'h020, {16'(AccountCount), 8'd0, 8'h05}, 2'b10);
      void'(model.csr_read(edge_now, 12'h22c, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(refused + 4),
            "KILLS_REFUSED read at a refusal's edge returns the count before it");
      csr(12'h020, {16'(AccountCount), 8'd0, 8'h04}, 2'b10);
      csr(12'h020, {16'(AccountCount - 1), 8'd0, 8'h04}, 2'b00);
      check(model.counters[CountKillsRefused] == refused + 5, "five refused kill writes");
      check(model.kill_change_edge == edge_now - 1, "the unkill in range is taken");
      check(!model.kill_now.any(), "no kill set by a refused write");
      void'(model.csr_read(edge_now, 12'h22c, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(refused + 5),
            "KILLS_REFUSED counts a refusal from the edge after it");
      idle(4);
      void'(model.csr_read(edge_now, 12'h22c, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(refused + 5),
            $sformatf("KILLS_REFUSED %0d", read_data));
      idle(8);
    end

    // A restored quote is live: a fill on its version returns notional at its own prices and
    // multiplier. An aborted message whose new quote was filled ends with headroom equal to the
    // gross limit less the exposure of the account's slots.
    begin
      int count;
      longint key;
      slot_t prior;
      slot_t after;
      bit [31:0] new_version;
      longint start;
      idle(64);
      key = longint'({16'd3, 32'd7});
      words = {header(4, 0, 1, seq, 3, 32'h2a01), quote(7, 2000, 2002, 10, 10)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      idle(20);
      prior = model.slots[key];
      count = 20 * LaneCount - 1;
      words = {header(4, 0, 16'(count), seq, 3, 32'h2a02), quote(7, 2010, 2012, 4, 4)};
      for (int j = 1; j < count; j++) words.push_back(quote(5, 1000, 0, 1, 0));
      new_version = {24'(seq), 8'd0};
      seq++;
      pack(words, beats, keeps);
      for (int b = 0; b < 19; b++) begin
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, beats[b], keeps[b], b == 18, 64'(tod_now));
        if (LaneCount > 1 && b == 1) begin
          beat_t data;
          bit [Keep-1:0] keep;
          data = '0;
          data[255:0] = {96'h0, new_version, report_word(8'd2, 16'd3, 32'd7, 8'd0, 8'd0, 16'd3)};
          keep = '0;
          keep[31:0] = '1;
          model.report(edge_now, data, keep, 1'b1);
        end
        if (b == 1 && LaneCount == 1) begin
          model.report(edge_now, beat_t'(report_word(8'd2, 16'd3, 32'd7, 8'd0, 8'd0, 16'd3)), '1,
                       1'b0);
        end
        if (b == 2 && LaneCount == 1) begin
          model.report(edge_now, beat_t'({96'h0, new_version}), '1, 1'b1);
        end
        edge_now++;
        tod_now += 3;
      end
      settle();
      idle(30);
      check(model.notice_q.size() > 0 && model.notice_q[0].data[95:88] == 8'h04,
            "short framing after the commit point aborts");
      model.notice_q.delete();
      model.egress_q.delete();
      after = model.slots[key];
      check(after.bid_price == prior.bid_price && after.ask_price == prior.ask_price &&
              after.bid_quantity == prior.bid_quantity && after.multiplier == prior.multiplier &&
              after.notional == prior.notional && after.version == prior.version &&
              after.version_closed == prior.version_closed,
            "aborted message's quote taken back whole");
      check(after.position == prior.position + 3, "fill on the aborted quote moved the position");
      check(model.headroom(3) == 1_000_000_000 - model.exposure(3), $sformatf(
            "headroom %0d after the abort, gross less exposure %0d", model.headroom(3),
            1_000_000_000 - model.exposure(3)));

      // Now a fill on the restored version takes from its live bid at 2000 x 10
      idle(64);
      start = model.headroom(3);
      fill_report(3, 7, 1'b0, 4, prior.version);
      idle(12);
      check(model.slots[key].bid_quantity == prior.bid_quantity - 4, "fill lowers restored bid");
      check(model.headroom(3) == start + 4 * 2000 * 10, $sformatf(
            "fill on the restored quote returns %0d", model.headroom(3) - start));
    end

    // A slot created by a doomed reject-mode message gets an empty quote with its version closed
    // back, and keeps the position a fill gave it meanwhile
    begin
      int count;
      longint key;
      slot_t after;
      idle(64);
      instrument(9, 2000, 100, 10, 1000, 64'd1_000_000_000, 0);
      idle(4);
      key = longint'({16'd4, 32'd9});
      check(!model.slots.exists(key), "no slot before the doomed message");
      count = 20 * LaneCount - 1;
      words = {header(4, 0, 16'(count), seq, 4, 32'h2b01), quote(9, 2000, 0, 4, 0)};
      for (int j = 1; j < count - 1; j++) words.push_back(quote(5, 1000, 0, 1, 0));
      words.push_back(quote(5, 1400, 0, 1, 0));
      seq++;
      pack(words, beats, keeps);
      foreach (beats[b]) begin
        if (b == 4) fill_report(4, 9, 1'b1, 2, 32'h1234);
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, beats[b], keeps[b], b == beats.size() - 1, 64'(tod_now));
        edge_now++;
        tod_now += 3;
      end
      settle();
      idle(30);
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h0b,
            "doomed message dropped with ENTRY");
      model.notice_q.delete();
      expect_quiet("created slot");
      check(model.slots.exists(key), "created slot with a position stays");
      after = model.slots[key];
      check(after.position == -2 && after.bid_quantity == 0 && after.notional == 0 &&
              after.version == 0 && after.version_closed && after.bid_price == 0 &&
              after.multiplier == 0, "created slot gets an empty quote, version closed");
      check(model.headroom(4) == 1_000_000_000 - model.exposure(4), "headroom gross less exposure");
    end


    // Open-order bank queues: a copy read at every edge takes nothing, so seven writes hold the
    // ingress from the cycle after the edge that leaves seven, and one edge without a read
    // lets the copy drop to six
    begin
      ptr_model_order_banks banks;
      bit held[longint];
      banks = new();
      for (longint x = 0; x < 40; x++) begin
        if (x <= 22) banks.read(0, 2, x);
        if (x >= 10 && x < 17) banks.write(2, x);
        banks.step(x);
        held[x+1] = banks.hold(x + 1);
      end
      check(!held[16] && held[17], "first copy holds from the cycle after its seventh write");
      check(held[23] && !held[24], "first copy drains at the first edge it is not read");
      check(banks.level[2][1] == 0, "second copy took one write per edge");
      check(banks.level[2][0] == 0, "first copy empty after seven free edges");

      // Writes and reads come from the model: a new order reads the first copy at f + 1 and
      // writes at l + 6, a fill that found its order reads the second copy at r + 1 and writes
      // at r + 5
      banks = new();
      banks.write(1, 5);
      banks.write(1, 5);
      banks.read(0, 1, 6);
      banks.step(5);
      banks.step(6);
      check(banks.level[1][0] == 2 && banks.level[1][1] == 1,
            "two writes at one edge, one taken by the copy that was not read");
    end

    // Instrument store: a lane that reads a new row of a bank every cycle writes none of its
    // updates, so seven updates for that bank hold the ingress, and the same instrument read
    // again is no new row
    begin
      ptr_model_instrument_store table_store;
      int reads[LaneCount];
      int first_hold;
      table_store = new();
      first_hold = -1;
      for (longint n = 0; n < 40; n++) begin
        foreach (reads[lane]) reads[lane] = -1;
        if (n < 30) reads[0] = (n % 2 == 0) ? 8 : 12;
        table_store.beat_reads(n, reads);
        if (n >= 2 && n < 9) table_store.add_update(0, n);
        table_store.step(n);
        if (first_hold < 0 && table_store.hold_certain(n)) first_hold = int'(n);
      end
      // The seventh update joins at edge 8, and the hold reads the levels after that edge
      check(first_hold == 8, $sformatf("store hold certain from cycle %0d, expected 8", first_hold));
      check(table_store.level_after[38] == 0, "store drains once the lane stops reading new rows");
      table_store.clear();
      for (longint n = 0; n < 20; n++) begin
        foreach (reads[lane]) reads[lane] = -1;
        reads[0] = 8;
        table_store.beat_reads(n, reads);
        if (n >= 2 && n < 9) table_store.add_update(0, n);
        table_store.step(n);
      end
      check(table_store.level_max <= 1, $sformatf(
            "the same row read again lets the lane write, store at most %0d", table_store.level_max));
    end

    // Mass cancels: an all-scope kill at k, the same again at k + 1 and an account kill at
    // k + 2 wait from k + 6, k + 7 and k + 8. The second all-scope kill finds its cancels waiting
    // and adds none. The sessions go first at k + 8 and k + 9, then the account over both
    // sessions, and the ingress is held from the cycle at k + 7 to the one at k + 11.
    begin
      longint kill_edge;
      automatic int expected_session[4] = '{0, 1, 0, 1};
      automatic bit [15:0] expected_account[4] = '{16'hffff, 16'hffff, 16'd3, 16'd3};
      idle(64);
      kill_edge = edge_now;
      csr(12'h020, 32'h1);
      csr(12'h020, 32'h1);
      csr(12'h020, {16'd3, 8'd0, 8'h05});
      idle(20);
      check(model.egress_q.size() == 4, $sformatf("%0d mass cancels, expected 4",
                                                  model.egress_q.size()));
      for (int i = 0; i < 4 && model.egress_q.size() > 0; i++) begin
        exp_beat_t beat;
        beat = model.egress_q.pop_front();
        check(beat.due == kill_edge + 8 + i + 12 && beat.data[15:8] == 8'(expected_session[i]) &&
                beat.data[79:64] == expected_account[i] && beat.data[95:80] == 16'h8000,
              $sformatf("mass cancel %0d: due k + %0d, session %0d, account %h", i,
                        beat.due - kill_edge, beat.data[15:8], beat.data[79:64]));
      end
      for (int c = 5; c <= 13; c++) begin
        check(model.hold_certain_at.exists(kill_edge + c) &&
                model.hold_certain_at[kill_edge+c] == (c >= 7 && c <= 11), $sformatf(
              "mass-cancel hold in the cycle from k + %0d", c));
      end
      model.exp_audit_q.delete();
      csr(12'h020, 32'h0);
      csr(12'h020, {16'd3, 8'd0, 8'h04});
      idle(8);

      // Behind a message that ends at k + 8 the first cancel enters at k + 9
      kill_edge = edge_now;
      csr(12'h020, {16'd0, 8'd1, 8'h03});
      idle(6);
      words = {header(4, 0, 16'(2 * LaneCount - 1), seq, 3, 32'h5c01)};
      for (int j = 0; j < 2 * LaneCount - 1; j++) words.push_back(quote(5, 1000, 0, 1, 0));
      t = send(words);
      seq++;
      check(t == kill_edge + 7 && edge_now - 1 == kill_edge + 8, "message from k + 7 to k + 8");
      model.egress_q.delete();
      model.notice_q.delete();
      idle(6);
      check(model.egress_q.size() == 1 && model.egress_q[0].due == kill_edge + 9 + 12,
            "session cancel enters at k + 9 behind the message");
      model.egress_q.delete();
      model.exp_audit_q.delete();
      csr(12'h020, {16'd0, 8'd1, 8'h02});
      idle(8);
    end

    // A message that starts after the kill and is still open at k + 8 is aborted there
    begin
      longint kill_edge;
      int count;
      idle(40);
      kill_edge = edge_now;
      csr(12'h020, {16'd0, 8'd1, 8'h03});
      count = 12 * LaneCount - 1;
      words = {header(4, 0, 16'(count), seq, 3, 32'h5d01)};
      for (int j = 0; j < count; j++) words.push_back(quote(5, 1000, 0, 1, 0));
      t = send(words);
      seq++;
      check(t == kill_edge + 1, "message from k + 1");
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h06 &&
              model.notice_q[0].data[95:88] == 8'h04, $sformatf(
            "message open at k + 8 aborted with KILL, notice %h", model.notice_q[0].data[127:0]));
      check(model.notice_q.size() > 0 && model.notice_q[0].due == kill_edge + 8 + 7,
            "abort notice at k + 15");
      model.notice_q.delete();
      model.egress_q.delete();
      model.exp_audit_q.delete();
      csr(12'h020, {16'd0, 8'd1, 8'h02});
      idle(64);
    end

    // Replace window: a fill of the replaced order with r = l + 2 refuses the replace with
    // UNKNOWN_ID, one with r = l + 3 sees it and takes from the new quantity
    begin
      longint okey;
      longint l;
      bit [127:0] fill_word;
      okey = longint'({16'd3, 32'h3e01});
      words = {header(1, 0, 1, seq, 3, 32'h3e01), order(7, 2000, 10, 1'b0)};
      t = send(words);
      seq++;
      model.egress_q.delete();
      idle(8);
      fill_word = report_word(8'd2, 16'd3, 32'd7, 8'd0, 8'd1, 16'd3);
      follow_now = 1'b0;
      words = {header(3, 0, 1, seq, 3, 32'h3e01), order(7, 2000, 12, 1'b0)};
      t = send(words);
      l = edge_now - 1;
      seq++;
      if (LaneCount > 1) idle(1);
      report(fill_word, {96'h0, 32'h3e01});
      check(edge_now - 1 == l + 2, "fill at l + 2");
      follow_now = 1'b1;
      idle(12);
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h0a, 8'h02, expected_words);
      expect_notice(l + 7, expected_words, "replace met by a fill at l + 2");
      expect_quiet("replace met by a fill at l + 2");
      check(model.orders[okey].quantity == 7, $sformatf(
            "fill takes from the order as it was, %0d left", model.orders[okey].quantity));
      idle(8);
      follow_now = 1'b0;
      words = {header(3, 0, 1, seq, 3, 32'h3e01), order(7, 2000, 12, 1'b0)};
      t = send(words);
      l = edge_now - 1;
      seq++;
      idle((LaneCount > 1) ? 2 : 1);
      report(fill_word, {96'h0, 32'h3e01});
      check(edge_now - 1 == l + 3, "fill at l + 3");
      follow_now = 1'b1;
      idle(12);
      model.egress_q.delete();
      expect_quiet("replace ahead of a fill at l + 3");
      check(model.orders[okey].quantity == 9, $sformatf(
            "fill takes from the replaced order, %0d left", model.orders[okey].quantity));
    end


    // Free slots: a new key takes the lowest way with no slot or an empty slot, not one touched
    // by the four beats before it, and an empty slot not while a report of its set may still
    // move it. The empty slot it takes is gone.
    begin
      ptr_model scratch;
      longint keys[5];
      longint other;
      int taken_index;
      slot_t empty;
      scratch = new();
      foreach (keys[k]) keys[k] = longint'({16'(k), 32'(scratch.slot_set(16'(k), 32'd9))});
      scratch.now = 90;
      for (int k = 0; k < 4; k++) scratch.put_slot(keys[k], scratch.empty_slot());
      check(scratch.pick_way(keys[4], 100, 0) < 0, "set of four live slots is full");
      empty = scratch.empty_slot();
      empty.version_closed = 1'b1;
      scratch.slots[keys[2]] = empty;
      check(scratch.pick_way(keys[4], 100, 0) == 2, "empty slot's way taken");
      scratch.slots[keys[1]] = empty;
      check(scratch.pick_way(keys[4], 100, 0) == 1, "lowest empty way taken");
      scratch.touch_way(keys[1], 96, 0);
      check(scratch.pick_way(keys[4], 100, 0) == 2, "way touched at t - 4 skipped");
      check(scratch.pick_way(keys[4], 101, 0) == 1, "way touched at t - 5 taken");
      if (LaneCount > 1) begin
        scratch.touch_way(keys[1], 101, 0);
        check(scratch.pick_way(keys[4], 101, 1) == 2, "way touched by an earlier lane skipped");
        check(scratch.pick_way(keys[4], 106, 0) == 1, "touch of the same beat, five beats on");
      end
      scratch.note_set_report(keys[3], 120);
      check(scratch.pick_way(keys[4], 130, 0) < 0 && scratch.pick_way(keys[4], 123, 0) < 0,
            "empty slots kept while a report of the set is at t - 10 to t - 3");
      check(scratch.pick_way(keys[4], 122, 0) == 1 && scratch.pick_way(keys[4], 131, 0) == 1,
            "empty slots free outside the report window");
      scratch.now = 131;
      scratch.way_choice[keys[4]] = 1;
      scratch.put_slot(keys[4], scratch.empty_slot());
      check(!scratch.slots.exists(keys[1]) && scratch.slot_way[keys[4]] == 1,
            "the empty slot taken over is gone");

      // A taker that only touches leaves the way with no slot. The way's index is taken ahead,
      // because Verilator cannot type a method call inside exists().
      other = longint'({16'd5, 32'(scratch.slot_set(16'd5, 32'd9))});
      scratch.now = 200;
      scratch.touch_way(other, 200, 0);
      taken_index = scratch.way_index(other, 2);
      check(!scratch.slots.exists(keys[2]) && !scratch.slots.exists(other) &&
                !scratch.way_owner.exists(taken_index),
            "an entry that writes nothing takes the empty slot and leaves its way with no slot");
      check(scratch.pick_way(keys[2], 204, 0) < 0 && scratch.pick_way(other, 204, 0) == 2,
            "the old key has no slot and the touched way is kept for the taker");
      check(scratch.pick_way(keys[2], 205, 0) == 2, "the way is free five beats on");
    end

    // Restore timing: a reject-mode mass quote of account 4 whose entries all requote one slot
    // is taken back two undo rows per cycle from d + 1, the newest first. A fill naming the
    // version that a row still to be written holds finds the message undecided and moves the
    // position only, and a fill after the last restore write acts on the old quote.
    begin
      int count;
      int rows;
      longint key;
      longint d;
      longint start;
      slot_t original;
      bit [31:0] doomed;
      int mid_entry;
      idle(64);
      check(model.slots[longint'({16'd4, 32'd5})].bid_quantity >= 1, "a live bid on account 4's slot");
      key = longint'({16'd4, 32'd5});
      original = model.slots[key];
      count = 40;
      words = {header(4, 0, 16'(count), seq, 4, 32'h7e01)};
      for (int j = 0; j < count - 1; j++) words.push_back(quote(5, 1000, 1001, 2, 2));
      words.push_back(quote(5, 1300, 1301, 2, 2));
      doomed = {24'(seq), 8'd0};
      seq++;
      pack(words, beats, keeps);
      rows = (LaneCount > 1) ? beats.size() : beats.size() - 1;
      mid_entry = (LaneCount > 1) ? 4 * (rows - 4) - 2 : rows - 5;
      t = edge_now;
      foreach (beats[b]) begin
        bit [127:0] fill_word;
        fill_word = report_word(8'd2, 16'd4, 32'd5, 8'd0, 8'd0, 16'd1);
        model.tick(edge_now, 1'b1);
        model.ingress(edge_now, beats[b], keeps[b], b == beats.size() - 1, 64'(tod_now));

        // A fill with its last beat at the message's last beat, r = d - 5
        if (LaneCount > 1 && b == beats.size() - 1) begin
          beat_t data;
          bit [Keep-1:0] keep;
          data = '0;
          data[255:0] = {96'h0, doomed[31:8], 8'(mid_entry), fill_word};
          keep = '0;
          keep[31:0] = '1;
          model.report(edge_now, data, keep, 1'b1);
        end
        if (LaneCount == 1 && b == beats.size() - 2) model.report(edge_now, beat_t'(fill_word), '1, 1'b0);
        if (LaneCount == 1 && b == beats.size() - 1) begin
          model.report(edge_now, beat_t'({96'h0, doomed[31:8], 8'(mid_entry)}), '1, 1'b1);
        end
        edge_now++;
        tod_now += 3;
      end
      t_last = edge_now - 1;
      d = t_last + 5;
      settle();
      model.notice_q.delete();
      model.egress_q.delete();
      idle(int'(d - edge_now) + 1);
      check(model.takebacks.size() == 1 && model.takebacks[0].unread == rows, $sformatf(
            "take-back of %0d rows waits until d + 1", rows));
      idle(1);
      check(model.takebacks.size() == 1 && model.takebacks[0].unread == rows - 2,
            "two rows read in the cycle that ends at d + 2");
      idle(4);
      check(model.slots[key].position == original.position + 1, $sformatf(
            "fill on the undecided version %h moves the position", {doomed[31:8], 8'(mid_entry)}));
      idle(int'(rows / 2) + 4);
      check(model.takebacks.size() == 0, "take-back done");
      check(model.slots[key].bid_price == original.bid_price &&
              model.slots[key].bid_quantity == original.bid_quantity &&
              model.slots[key].version == original.version &&
              model.slots[key].notional == original.notional, "old quote back after the last row");
      check(model.headroom(4) == 1_000_000_000 - model.exposure(4), "headroom gross less exposure");

      // After the restore a fill of the old version acts on the old quote
      idle(64);
      start = model.headroom(4);
      fill_report(4, 5, 1'b0, 1, original.version);
      idle(12);
      check(model.headroom(4) == start + longint'(original.bid_price) * longint'(original.multiplier),
            "fill of the restored version credits one lot");
    end


    // A cancel at r that empties a slot frees it, and a new order of the beat at r + 7 on it
    // creates it again holding no quote
    begin
      longint key;
      longint r;
      bit [31:0] version;
      slot_t after;
      idle(64);
      key = longint'({16'd3, 32'd9});
      words = {header(4, 0, 1, seq, 3, 32'h8f01), quote(9, 2000, 0, 1, 0)};
      t = send(words);
      version = {24'(seq), 8'd0};
      seq++;
      model.egress_q.delete();
      idle(20);
      check(model.slots.exists(key) && model.slots[key].multiplier == 10, "quote on instrument 9");
      report(report_word(8'd3, 16'd3, 32'd9, 8'd0, 8'd0, 16'd0), {96'h0, version});
      r = edge_now - 1;
      idle((LaneCount > 1) ? 6 : 5);
      words = {header(1, 0, 1, seq, 3, 32'h8f02), order(9, 2000, 4, 1'b0)};
      t = send(words);
      seq++;
      check(edge_now - 1 == r + 7, "order entry at r + 7");
      model.egress_q.delete();
      idle(12);
      check(model.slots.exists(key), "slot created again by the order");
      after = model.slots[key];
      check(after.open_buy == 4 && after.bid_quantity == 0 && after.bid_price == 0 &&
              after.multiplier == 0 && after.version == 0 && after.version_closed,
            "the order's slot holds no quote");
    end

    // A message killed at k + 8 six beats after its start is dropped whole, not aborted, and
    // still fences its account
    begin
      longint kill_edge;
      int count;
      idle(40);
      kill_edge = edge_now;
      csr(12'h020, {16'd0, 8'd1, 8'h03});
      idle(1);
      count = 12 * LaneCount - 1;
      words = {header(4, 0, 16'(count), seq, 3, 32'h8f03)};
      for (int j = 0; j < count; j++) words.push_back(quote(5, 1000, 0, 1, 0));
      t = send(words);
      seq++;
      check(t == kill_edge + 2, "message from k + 2");
      check(model.notice_q.size() > 0 && model.notice_q[0].data[87:80] == 8'h06 &&
              model.notice_q[0].data[95:88] == 8'h02, "killed six beats in, dropped whole");
      foreach (model.egress_q[i]) check(model.egress_q[i].message < 0, "nothing of it on egress");
      model.egress_q.delete();
      model.notice_q.delete();
      check(model.fence_until.exists(3) && model.fence_until[3] >= kill_edge + 8 + 5 + 16,
            "the kill drop fences the account");
      model.exp_audit_q.delete();
      csr(12'h020, {16'd0, 8'd1, 8'h02});
      idle(64);
    end


    // Write pool: a report or peek that reads the report copy of a bank keeps that copy's entry
    // pending for the cycle, so the entry drains one cycle later
    begin
      ptr_model_pool pool;
      pool_write_t writes[$];
      pool_write_t write;
      int banks[LaneCount];
      foreach (banks[lane]) banks[lane] = -1;
      for (int read_bank = 0; read_bank < 2; read_bank++) begin
        pool = new();
        write.key = 5;
        write.bank = 1;
        writes = {write};
        for (longint x = 0; x < 10; x++) begin
          if (x == 0) pool.beat_writes(-1, writes);
          if (read_bank == 1 && x == 6) pool.report_read(6, 1);
          pool.step(x);
          pool.beat_reads(x, banks);
        end
        check(pool.count_after[6] == read_bank && pool.count_after[7] == 0, $sformatf(
              "entry written at 5 drains at %0d with the report copy %s", 6 + read_bank,
              read_bank ? "read at 6" : "free"));
      end
    end


    // Mass-cancel groups: with account 3 served last, account kills of 3 and 20 and a session
    // kill of session 1 go as account 20, then the session group, then account 3
    begin
      longint kill_edge;
      automatic int expected_session[5] = '{0, 1, 1, 0, 1};
      automatic bit [15:0] expected_account[5] = '{16'd20, 16'd20, 16'hffff, 16'd3, 16'd3};
      idle(64);
      model.egress_q.delete();
      kill_edge = edge_now;
      csr(12'h020, {16'd3, 8'd0, 8'h05});
      csr(12'h020, {16'd20, 8'd0, 8'h05});
      csr(12'h020, {16'd0, 8'd1, 8'h03});
      idle(20);
      check(model.egress_q.size() == 5, $sformatf("%0d mass cancels, expected 5",
                                                  model.egress_q.size()));
      for (int i = 0; i < 5 && model.egress_q.size() > 0; i++) begin
        exp_beat_t beat;
        beat = model.egress_q.pop_front();
        check(beat.t_first == kill_edge + 8 + i && beat.data[15:8] == 8'(expected_session[i]) &&
                beat.data[79:64] == expected_account[i], $sformatf(
              "mass cancel %0d: enters at k + %0d, session %0d, account %h", i,
              beat.t_first - kill_edge, beat.data[15:8], beat.data[79:64]));
      end
      model.exp_audit_q.delete();
      csr(12'h020, {16'd3, 8'd0, 8'h04});
      csr(12'h020, {16'd20, 8'd0, 8'h04});
      csr(12'h020, {16'd0, 8'd1, 8'h02});
      idle(8);
    end


    // Restore parity: with one row left, the take-back whose fence ends first shares its cycle
    // with the newest unread row of the next one only when that row has the other parity
    for (int parity = 0; parity < 2; parity++) begin
      ptr_model scratch;
      ptr_model_takeback long_back;
      ptr_model_takeback short_back;
      scratch = new();
      long_back = new();
      long_back.id = 1;
      long_back.join_edge = 10;
      long_back.fence_end = 100;
      for (int i = 0; i < 6; i++) begin
        ptr_model_undo_row row;
        row = new();
        row.number = i;
        row.add(longint'({16'd1, 32'(i)}), scratch.empty_slot());
        long_back.rows.push_back(row);
      end
      long_back.unread = 6;
      short_back = new();
      short_back.id = 2;
      short_back.join_edge = 10;
      short_back.fence_end = 50;
      begin
        ptr_model_undo_row row;
        row = new();
        row.number = 6 + parity;
        row.add(longint'({16'd2, 32'd0}), scratch.empty_slot());
        short_back.rows.push_back(row);
      end
      short_back.unread = 1;
      scratch.takebacks = {long_back, short_back};
      scratch.pool.step(10);
      scratch.restore_step(10);
      check(short_back.unread == 0 && long_back.unread == ((parity == 0) ? 5 : 6), $sformatf(
            "one-row take-back with row %0d: the long one keeps %0d rows", 6 + parity,
            long_back.unread));
      scratch.pool.step(11);
      scratch.restore_step(11);
      check(long_back.unread == ((parity == 0) ? 3 : 4), "then two rows of the long one");
    end

    // Kill abort at k + 8 of a neutralize message that started at k + 1. With no beat taken at
    // k + 8 the framer ends it with a zero-keep beat due at k + 20. A beat taken at k + 8 reveals
    // the abort itself and leaves as received, its crossed entries not judged. Either way the
    // entries of the first seven beats are judged and the notice is due at k + 15.
    for (int taken_at_abort = 0; taken_at_abort < 2; taken_at_abort++) begin
      longint kill_edge;
      longint entries_before;
      int count;
      int judged;
      word_t message_words[$];
      idle(64);
      expect_quiet("before the kill abort");
      model.exp_audit_q.delete();
      count = 12 * LaneCount - 1;
      judged = 7 * LaneCount - 1;
      message_words = {header(4, 0, 16'(count), seq, 3, 32'h8f20)};
      for (int j = 0; j < count; j++) begin
        if (taken_at_abort == 1 && j + 1 >= 7 * LaneCount && j + 1 < 8 * LaneCount)
          message_words.push_back(quote(5, 1010, 1000, 1, 1));
        else message_words.push_back(quote(5, 1000, 0, 1, 0));
      end
      entries_before = model.counters[CountEntryIn];
      kill_edge = edge_now;
      csr(12'h020, {16'd0, 8'd1, 8'h03});
      t = send(message_words, -1, (taken_at_abort == 1) ? -1 : 7, 4);
      seq++;
      idle(30);
      check(t == kill_edge + 1, "kill abort case timing");
      pack(message_words, beats, keeps);
      for (int b = 0; b < 7; b++) begin
        expect_egress(t + 12 + longint'(b), beats[b], keeps[b], 1'b0, 1'b0, "before the abort");
      end
      if (taken_at_abort == 1) begin
        expect_egress(kill_edge + 20, beats[7], keeps[7], 1'b1, 1'b1, "revealing beat at k + 8");
      end else begin
        expect_egress(kill_edge + 20, '0, '0, 1'b1, 1'b1, "zero-keep beat at k + 8");
      end
      check(model.egress_q.size() == 1 && model.egress_q[0].message < 0 &&
              model.egress_q[0].t_first == kill_edge + 9, "mass cancel behind the abort at k + 9");
      model.egress_q.delete();
      clear_notice_fields();
      notice_words(message_words[0], bitmap, reasons, judged, 8'h06, 8'h04, expected_words);
      expect_notice(kill_edge + 15, expected_words, "kill abort notice");
      check(model.counters[CountEntryIn] - entries_before == judged, $sformatf(
            "%0d entries judged, expected %0d", model.counters[CountEntryIn] - entries_before,
            judged));
      check(model.fence_until.exists(3) && model.fence_until[3] ==
              kill_edge + 13 + 16 + (count + LaneCount - 1) / LaneCount,
            "the kill abort fences from d = k + 13");
      expect_quiet("kill abort");
      model.exp_audit_q.delete();
      csr(12'h020, {16'd0, 8'd1, 8'h02});
      idle(64);
    end

    // An unkill at u reaches new messages at u + 4: a message at u + 3 is still killed
    begin
      longint unkill_edge;
      idle(8);
      csr(12'h020, {16'd0, 8'd0, 8'h03});
      idle(40);
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
      unkill_edge = edge_now;
      csr(12'h020, {16'd0, 8'd0, 8'h02});
      idle(2);
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      check(t == unkill_edge + 3, "message at u + 3");
      clear_notice_fields();
      notice_words(words[0], bitmap, reasons, 0, 8'h06, 8'h02, expected_words);
      expect_notice(t + 7, expected_words, "killed at u + 3");
      words = {header(5, 0, 0, seq, 3, 32'h0)};
      t = send(words);
      seq++;
      check(t == unkill_edge + 4, "message at u + 4");
      idle(16);
      pack(words, beats, keeps);
      expect_egress(t + 12, beats[0], keeps[0], 1'b1, 1'b0, "passes at u + 4");
      expect_quiet("unkill edge");
      model.exp_audit_q.delete();
    end

    // Write pool: a report writes its own slot at r + 12, behind the entry writes of that edge,
    // and a report whose key has no slot writes nothing. Neither pauses the pool check.
    begin
      longint quote_key;
      longint report_key;
      longint r;
      idle(64);
      quote_key = longint'({16'd3, 32'd5});
      report_key = longint'({16'd3, 32'd7});
      words = {header(4, 0, 1, seq, 3, 32'h8f10), quote(7, 2000, 0, 1, 0)};
      t = send(words);
      seq++;
      idle(40);
      check(model.slots.exists(report_key), "slot of account 3 on instrument 7");
      report(report_word(8'd1, 16'd3, 32'd7, 8'd0, 8'd0, 16'd0), {96'h0, 32'h0});
      r = edge_now - 1;
      idle((LaneCount > 1) ? 5 : 4);
      words = {header(4, 0, 1, seq, 3, 32'h8f11), quote(5, 1000, 0, 1, 0)};
      t = send(words);
      seq++;
      check(edge_now - 1 == r + 6, "quote entry at r + 6");
      idle(7);
      check(model.pool.count_after[r+11] == 1 && model.pool.count_after[r+12] == 2 &&
              model.pool.count_after[r+13] == 0, $sformatf(
            "pool count %0d, %0d and %0d after r + 11 to r + 13, expected 1, 2 and 0",
            model.pool.count_after[r+11], model.pool.count_after[r+12],
            model.pool.count_after[r+13]));
      check(model.pool.entry_key[0] == model.pool_write_of(quote_key).key &&
              model.pool.entry_key[1] == model.pool_write_of(report_key).key,
            "the entry write takes pool entry 0 and the report write entry 1");
      check(model.hold_possible_at.exists(r + 12) && !model.hold_possible_at[r+12],
            "the pool check runs through the report");

      check(!model.slots.exists(longint'({16'd3, 32'd200})), "no slot on instrument 200");
      report(report_word(8'd2, 16'd3, 32'd200, 8'd0, 8'd0, 16'd1), {96'h0, 32'h0});
      r = edge_now - 1;
      idle(16);
      check(model.pool.count_after[r+12] == 0, $sformatf(
            "a report for no slot writes nothing, count %0d after r + 12",
            model.pool.count_after[r+12]));
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
    end

    // An account commit with a long or short limit of 2^31 or more gets SLVERR, queues nothing
    // and is counted, also against a full queue
    begin
      bit [31:0] data[8];
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      longint refused;
      int level;
      refused = model.counters[CountLimitsRefused];
      data = '{default: 0};
      data[0] = 32'd1_000_000;
      data[4] = 32'h0001_0000;
      data[2] = 32'h8000_0000;
      data[3] = 32'd100;
      stage(16'd9, data);
      level = model.update_q.size();
      csr(12'h0a4, 32'd2, 2'b10);
      check(model.update_q.size() == level, "a long limit of 2^31 queues nothing");
      data[2] = 32'd100;
      data[3] = 32'hffff_ffff;
      stage(16'd9, data);
      csr(12'h0a4, 32'd2, 2'b10);
      check(model.counters[CountLimitsRefused] == refused + 2, "two refused limits counted");
      void'(model.csr_read(edge_now, 12'h230, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(refused + 2),
            "LIMITS_REFUSED counts a refusal from the edge after it");
      idle(4);
      void'(model.csr_read(edge_now, 12'h230, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(refused + 2),
            $sformatf("LIMITS_REFUSED %0d", read_data));

      // Limits just below 2^31 are taken, and an instrument word 2 with bit 31 is no limit
      data[3] = 32'h7fff_ffff;
      stage(16'd9, data);
      csr(12'h0a4, 32'd2, 2'b00);
      data = '{default: 0};
      data[2] = 32'hffff_000a;
      data[5] = 32'h0001_0000;
      stage(16'd9, data);
      csr(12'h0a4, 32'd1, 2'b00);
      idle(8);
      check(model.accounts.exists(9) && model.accounts[9].short_limit == 32'h7fff_ffff,
            "account 9 with a short limit of 2^31 - 1");

      // Against a full queue the refusal still counts: the ingress is held so nothing applies
      data = '{default: 0};
      data[5] = 32'h0001_0000;
      stage(16'd10, data, 1'b0);
      for (int i = 0; i < UpdateQueueDepth; i++) csr(12'h0a4, 32'd1, 2'b00, 1'b0);
      data[2] = 32'h8000_0000;
      stage(16'd10, data, 1'b0);
      csr(12'h0a4, 32'd2, 2'b10, 1'b0);
      csr(12'h0a4, 32'd1, 2'b10, 1'b0);
      check(model.counters[CountLimitsRefused] == refused + 3, "refused limit against a full queue");
      idle(24);
      check(model.update_q.size() == 0, "the queued updates applied");
    end

    // A fill past 2^31 - 1 or -2^31 leaves the position at the bound and counts once, also when
    // it moves only the position
    begin
      longint key;
      longint saturated;
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      key = longint'({16'd3, 32'd5});
      check(model.slots.exists(key), "slot of account 3 on instrument 5");
      saturated = model.counters[CountFillsSaturated];
      model.slots[key].position = PositionMax - 10;
      fill_report(16'd3, 32'd5, 1'b0, 16'd10, 32'hdead_0000);
      idle(12);
      check(model.slots[key].position == PositionMax &&
              model.counters[CountFillsSaturated] == saturated, "a fill onto the bound saturates nothing");
      fill_report(16'd3, 32'd5, 1'b0, 16'd1, 32'hdead_0000);
      idle(12);
      check(model.slots[key].position == PositionMax &&
              model.counters[CountFillsSaturated] == saturated + 1, "a fill past 2^31 - 1");
      fill_report(16'd3, 32'd5, 1'b1, 16'd65535, 32'hdead_0000);
      idle(12);
      check(model.slots[key].position == PositionMax - 65535, "an ask fill from the bound");
      model.slots[key].position = PositionMin + 3;
      fill_report(16'd3, 32'd5, 1'b1, 16'd4, 32'hdead_0000);
      idle(12);
      check(model.slots[key].position == PositionMin &&
              model.counters[CountFillsSaturated] == saturated + 2, "a fill past -2^31");
      idle(40);
      void'(model.csr_read(edge_now, 12'h234, read_data, read_mask, read_resp));
      check(read_resp == 2'b00 && read_mask == '1 && read_data == 32'(saturated + 2),
            $sformatf("FILLS_SATURATED %0d", read_data));
      model.slots[key].position = 0;
    end

    // Audit: the record FIFO of 8, the room rule against the tail and the error halt
    begin
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      longint drops;
      int first;
      idle(64);
      model.egress_q.delete();
      model.notice_q.delete();

      // The earlier cases ran without the audit port, so their records are left out
      model.audit.incoming.delete();
      csr(12'h100, 32'h0);
      csr(12'h104, 32'h0001_0000);
      csr(12'h108, 32'h0);
      csr(12'h10c, 32'd4096);
      csr(12'h114, 32'h0);
      csr(12'h100, 32'h1);
      audit_master_on = 1'b1;
      idle(4);

      // One-beat messages on consecutive edges make one record per edge, while the writer
      // takes two edges per 32-byte record. Record k starts at E + 2k and leaves at E + 2k + 2,
      // so before edge E + n the FIFO holds n - floor((n - 1) / 2) records until it is full:
      // records 0 to 13 get in, and from then on every other one finds 8 records.
      first = model.audit.next_number;
      for (int i = 0; i < 24; i++) begin
        words = {header(5, 0, 0, seq, 3, 32'h7a00 + i)};
        void'(send(words));
        seq++;
      end
      idle(64);
      for (int i = 0; i < 24; i++) begin
        bit want_dropped;
        want_dropped = i >= 14 && (i % 2 == 0);
        check((model.audit.fate[first+i] == ptr_model_audit::FateDropped) == want_dropped,
              $sformatf("record %0d of 24 one-beat messages %s", i,
                        want_dropped ? "dropped for a full FIFO" : "written"));
      end
      drops = model.audit.drops;
      check(drops == 5, $sformatf("%0d records dropped for a full FIFO, expected 5", drops));
      check(model.audit.head == 32'(32 * 19), $sformatf("head %0d after 19 records",
                                                        model.audit.head));
      void'(model.csr_read(edge_now, 12'h118, read_data, read_mask, read_resp));
      check(read_mask == '1 && read_data == 32'(drops), $sformatf("AUDIT_DROPS %0d", read_data));
      void'(model.csr_read(edge_now, 12'h110, read_data, read_mask, read_resp));
      check(read_mask == '1 && read_data == 32'(32 * 19), $sformatf("AUDIT_HEAD %0d", read_data));

      // A ring of 256 bytes with the tail at 0 takes seven 32-byte records, the eighth would
      // leave less than 16 bytes free. Once the tail moves up, the next record fits again.
      csr(12'h100, 32'h0);
      csr(12'h10c, 32'd256);
      csr(12'h100, 32'h1);
      idle(4);
      check(model.audit.head == 0 && model.audit.write_offset == 0, "AUDIT_SIZE resets the head");
      first = model.audit.next_number;
      for (int i = 0; i < 9; i++) begin
        words = {header(5, 0, 0, seq, 3, 32'h7b00 + i)};
        void'(send(words));
        seq++;
        idle(4);
      end
      idle(16);
      for (int i = 0; i < 9; i++) begin
        check((model.audit.fate[first+i] == ptr_model_audit::FateDropped) == (i >= 7),
              $sformatf("record %0d of a 256-byte ring %s", i, (i >= 7) ? "dropped" : "written"));
      end
      check(model.audit.drops == drops + 2, "two records dropped for want of room");
      csr(12'h114, 32'd64);
      idle(1);
      words = {header(5, 0, 0, seq, 3, 32'h7b10)};
      void'(send(words));
      seq++;
      idle(16);
      check(model.audit.fate[first+9] == ptr_model_audit::FateComplete &&
              model.audit.head == 32'd0, $sformatf(
            "the record after the tail moved is written, head %0d", model.audit.head));
      drops = model.audit.drops;

      // SLVERR on a response: that record and those in flight are dropped, the head stays, every
      // record taken while the error is set is dropped, and after the clear the writer starts
      // again at the head
      csr(12'h100, 32'h0);
      csr(12'h10c, 32'd4096);
      csr(12'h114, 32'h0);
      csr(12'h100, 32'h1);
      idle(4);
      first = model.audit.next_number;
      for (int i = 0; i < 3; i++) begin
        words = {header(5, 0, 0, seq, 3, 32'h7c00 + i)};
        void'(send(words));
        seq++;
        idle(16);
      end
      audit_fail_next = 2'b10;
      for (int i = 3; i < 6; i++) begin
        words = {header(5, 0, 0, seq, 3, 32'h7c00 + i)};
        void'(send(words));
        seq++;
        idle(16);
      end
      idle(16);
      check(model.audit.fate[first+3] == ptr_model_audit::FateDropped &&
              model.audit.fate[first+4] == ptr_model_audit::FateDropped &&
              model.audit.fate[first+5] == ptr_model_audit::FateDropped,
            "the failed record and those after it dropped");
      check(model.audit.head == 32'd96 && model.audit.drops == drops + 3,
            $sformatf("head %0d and %0d drops after SLVERR", model.audit.head,
                      model.audit.drops - drops));
      void'(model.csr_read(edge_now, 12'h100, read_data, read_mask, read_resp));
      check(read_mask == 32'h3 && read_data == 32'h3, $sformatf("AUDIT_CONTROL 0x%0h", read_data));
      csr(12'h100, 32'h1);
      words = {header(5, 0, 0, seq, 3, 32'h7c06)};
      void'(send(words));
      seq++;
      idle(16);
      check(model.audit.fate[first+6] == ptr_model_audit::FateComplete &&
              model.audit.head == 32'd128, $sformatf(
            "after the clear the writer starts at the head, head %0d", model.audit.head));
      void'(model.csr_read(edge_now, 12'h100, read_data, read_mask, read_resp));
      check(read_mask == 32'h3 && read_data == 32'h1, $sformatf("AUDIT_CONTROL 0x%0h", read_data));
      check(model.audit.errors == 0, "the audit port followed the plan");
      audit_master_on = 1'b0;
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
    end

    // Kill and update-queue fields change one edge after their event, and a read taken at edge a
    // sees them as they stood after a - 1
    begin
      bit [31:0] read_data;
      bit [31:0] read_mask;
      bit [1:0] read_resp;
      bit [31:0] data[8];
      longint k;
      longint w;
      longint applied;
      int level;
      csr(12'h030, 32'd9);
      void'(model.csr_read(edge_now, 12'h034, read_data, read_mask, read_resp));
      check(read_mask == 32'h1 && read_data == 32'h0, "KILL_QUERY_RESULT of account 9 before a kill");
      csr(12'h020, {16'd9, 8'd0, 8'h05});
      k = edge_now - 1;
      void'(model.csr_read(k + 1, 12'h034, read_data, read_mask, read_resp));
      check(read_mask == 32'h1 && read_data == 32'h0, "KILL_QUERY_RESULT read at k + 1 before the kill");
      void'(model.csr_read(k + 1, 12'h010, read_data, read_mask, read_resp));
      check(read_mask[1] && !read_data[1], "STATUS.kill read at k + 1 before the kill");
      idle(1);
      void'(model.csr_read(k + 2, 12'h034, read_data, read_mask, read_resp));
      check(read_mask == 32'h1 && read_data == 32'h1, "KILL_QUERY_RESULT read at k + 2 shows the kill");
      void'(model.csr_read(k + 2, 12'h010, read_data, read_mask, read_resp));
      check(read_mask[1] && read_data[1], "STATUS.kill read at k + 2 shows the kill");
      csr(12'h030, 32'd10);
      void'(model.csr_read(edge_now, 12'h034, read_data, read_mask, read_resp));
      check(read_mask == 32'h1 && read_data == 32'h0, "KILL_QUERY_RESULT follows the query write");
      csr(12'h030, 32'd9);
      csr(12'h020, {16'd9, 8'd0, 8'h04});
      k = edge_now - 1;
      void'(model.csr_read(k + 1, 12'h034, read_data, read_mask, read_resp));
      check(read_data == 32'h1, "KILL_QUERY_RESULT read at u + 1 before the unkill");
      idle(1);
      void'(model.csr_read(k + 2, 12'h034, read_data, read_mask, read_resp));
      check(read_data == 32'h0, "KILL_QUERY_RESULT read at u + 2 shows the unkill");

      // A commit shows in the level to a read taken an edge later, and an applied update in
      // UPDATES_APPLIED likewise
      idle(40);
      data = '{default: 0};
      data[5] = 32'h0001_0000;
      stage(16'd11, data, 1'b0);
      level = model.update_q.size();
      applied = model.updates_applied;
      model.tick(edge_now, 1'b0);
      check(model.csr_write(edge_now, 12'h0a4, 32'd1) == 2'b00, "commit taken");
      w = edge_now;
      edge_now++;
      void'(model.csr_read(w + 1, 12'h010, read_data, read_mask, read_resp));
      check(read_mask[12:8] == '1 && int'(read_data[11:8]) == level + 1,
            $sformatf("STATUS level %0d read at w + 1", read_data[11:8]));
      idle(1, 1'b0);
      model.tick(edge_now, 1'b1);
      check(model.updates_applied == applied + 1 && edge_now == w + 2, "update applied at w + 2");
      void'(model.csr_read(edge_now, 12'h0a8, read_data, read_mask, read_resp));
      check(read_mask == '1 && read_data == 32'(applied), "UPDATES_APPLIED read at the edge it moves");
      void'(model.csr_read(edge_now, 12'h010, read_data, read_mask, read_resp));
      check(int'(read_data[11:8]) == level + 1, "STATUS level read at the edge an update applies");
      edge_now++;
      void'(model.csr_read(edge_now, 12'h0a8, read_data, read_mask, read_resp));
      check(read_mask == '1 && read_data == 32'(applied + 1), "UPDATES_APPLIED an edge later");
      idle(64);
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
    end

    // Egress path: a dropped beat leaves the count at its due edge t + L, a beat the framer
    // discards leaves it at t + L too, and the hold is certain from EgressBeats - 32 beats on
    begin
      longint base;
      longint held_at[longint];
      int beats;
      idle(64);
      base = model.egress_held(edge_now - 1);
      words = {header(4, 8'hee, 2, seq, 3, 32'h9e01), quote(5, 1000, 1002, 1, 1),
               quote(5, 1000, 1002, 1, 1)};
      beats = (3 + LaneCount - 1) / LaneCount;
      t = send(words);
      seq++;
      for (longint c = t; c <= t + LatencyL + beats; c++) begin
        while (edge_now - 1 < c) idle(1);
        held_at[c] = model.egress_held(c);
      end
      check(held_at[t+LatencyL-1] == base + beats && held_at[t+LatencyL] == base + beats - 1 &&
              held_at[t+LatencyL+beats-1] == base, $sformatf(
            "dropped beats leave at t + L: %0d, %0d and %0d over %0d", held_at[t+LatencyL-1],
            held_at[t+LatencyL], held_at[t+LatencyL+beats-1], base));
      idle(40);
      base = model.egress_held(edge_now - 1);
      words = {header(9, 0, 2, seq, 3, 32'h9e02), quote(5, 1000, 1002, 1, 1),
               quote(5, 1000, 1002, 1, 1)};
      t = send(words);
      seq++;
      held_at.delete();
      for (longint c = t; c <= t + LatencyL + beats; c++) begin
        while (edge_now - 1 < c) idle(1);
        held_at[c] = model.egress_held(c);
      end
      check(held_at[t+LatencyL-1] == base + beats && held_at[t+LatencyL] == base + beats - 1 &&
              held_at[t+LatencyL+beats-1] == base, $sformatf(
            "a type error's beats leave at t + L: %0d, %0d and %0d over %0d",
            held_at[t+LatencyL-1], held_at[t+LatencyL], held_at[t+LatencyL+beats-1], base));
      idle(8);

      // Held beats up to the hold, then transferred
      base = model.egress_held(edge_now - 1);
      while (model.egress_held(edge_now - 1) < longint'(EgressBeats) - 32) begin
        words = {header(4, 0, 16'd255, seq, 3, 32'h9e03)};
        for (int j = 0; j < 255; j++) words.push_back(quote(5, 1000, 1002, 1, 1));
        void'(send(words));
        seq++;
      end
      idle(2);
      check(model.hold_certain_at.exists(edge_now - 3) && model.hold_certain_at[edge_now-3] &&
              model.hold_reason_at[edge_now-3] == " egress path",
            $sformatf("egress hold with %0d beats held", model.egress_held(edge_now - 3)));
      repeat (int'(model.egress_held(edge_now - 1) - base)) model.note_egress_transfer(edge_now);
      idle(4);
      check(model.hold_certain_at.exists(edge_now - 1) && !model.hold_certain_at[edge_now-1],
            "no egress hold once the beats are transferred");
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
    end

    // Message and entry counts move at t_last + 6
    begin
      longint messages;
      longint entries;
      messages = model.count_after(CountMsgIn, edge_now + 1000);
      entries = model.count_after(CountEntryIn, edge_now + 1000);
      void'(send({header(4, 0, 16'd1, seq, 3, 32'h9e04), quote(5, 1000, 1002, 1, 1)}));
      seq++;
      t_last = edge_now - 1;
      check(model.count_after(CountMsgIn, t_last + 5) == messages &&
              model.count_after(CountMsgIn, t_last + 6) == messages + 1 &&
              model.count_after(CountEntryIn, t_last + 5) == entries &&
              model.count_after(CountEntryIn, t_last + 6) == entries + 1, $sformatf(
            "MSG_IN and ENTRY_IN at t_last + 6: %0d and %0d after t_last + 5, from %0d and %0d",
            model.count_after(CountMsgIn, t_last + 5), model.count_after(CountEntryIn, t_last + 5),
            messages, entries));
      idle(12);
    end

    // Market data with the short counter of the test build, a unit of 16 cycles saturating at
    // 63, from a reset, which acts as a clear at r - 1
    begin
      localparam bit [7:0] Reference = 8'h1d;
      localparam bit [7:0] Collar = 8'h15;
      localparam bit [7:0] Quantity = 8'h14;
      longint r;
      longint m;
      longint e;
      longint w;
      longint count_before;
      longint drops_before;
      bit [31:0] data;
      bit [31:0] mask;
      bit [31:0] words_md[8];
      bit [7:0] reasons_seen[$];
      word_t entries_md[$];

      model.md_counter(4, 63);
      model.reset();
      idle(1);
      r = model.md.reset_clear + 1;
      check(r == edge_now + 1, $sformatf("internal reset ends at %0d, two edges after %0d", r,
                                         edge_now - 1));
      check(!model.md_ready_expected(r) && !model.md_ready_expected(r + 128) &&
              model.md_ready_expected(r + 129), "md_tready_o high from r + 129 after a reset");
      check(model.md.counter(r) == 0 && model.md.counter(r + 15) == 0 &&
              model.md.counter(r + 16) == 1, "the age counter is 0 at r and 1 after one unit");

      csr(12'h018, 32'h3);
      csr(12'h040, 32'h7fff_ffff);
      csr(12'h044, 32'h0);
      instrument_data(2000, 100, 10, 1000, 64'd1_000_000_000, 0, words_md);
      words_md[5][24] = 1'b1;
      update(3'd1, 7, words_md);
      instrument(8, 2000, 100, 10, 1000, 64'd1_000_000_000, 0);
      account(3, 64'd1_000_000_000, 10000, 10000, 1'b0);
      words_md = '{default: 0};
      words_md[0] = 32'd2;
      update(3'd4, 0, words_md);
      idle(4);

      // No record since the reset: a present side fails REFERENCE, after QUANTITY and only on
      // present sides, and an instrument with its bit clear ignores the word
      count_before = model.count_after(CountMdReference, edge_now + 1000);
      t = edge_now + 2;
      md_expect(t, quote(7, 2000, 2004, 1, 1), Reference, "no record since the reset");
      check(model.count_after(CountMdReference, t + 5) == count_before &&
              model.count_after(CountMdReference, t + 6) == count_before + 1,
            "MD_REFERENCE counts at t + 6");
      check(model.exp_audit_q.size() == 1 && model.exp_audit_q[0].data[192+13],
            "the audit reason set has bit 13 for REFERENCE");
      md_expect(edge_now + 2, quote(7, 2000, 2004, 0, 0), 8'h00, "a pull on a stale instrument");
      md_expect(edge_now + 2, quote(7, 2000, 2004, 1001, 1), Quantity,
                "QUANTITY comes before REFERENCE");
      md_expect(edge_now + 2, quote(8, 2000, 2004, 1, 1), 8'h00, "collar source bit clear");
      md_expect(edge_now + 2, order(7, 2000, 5, 1'b0), Reference, "a new order on a stale price",
                8'd1);

      // The example of the specification: a record accepted at m with C = 40 is seen from the
      // beat at m + 1, fresh while C is 42 or less with a maximum age of 2
      m = r + 40 * 16 + 3;
      md_at[m] = md_record(7, 5000);
      count_before = model.count_after(CountMdRecords, m + 1000);
      md_expect_pair(m, quote(7, 5050, 5060, 1, 1), quote(7, 5050, 5060, 1, 1), Reference, 8'h00,
                     "a record is seen from the beat after the one at its edge");
      check(model.count_after(CountMdRecords, m) == count_before &&
              model.count_after(CountMdRecords, m + 1) == count_before + 1,
            "MD_RECORDS counts at m + 1");
      md_expect_pair(r + 43 * 16 - 1, quote(7, 5050, 5060, 1, 1), quote(7, 5050, 5060, 1, 1),
                     8'h00, Reference, "fresh up to C = 42, stale at 43");

      // A later record is not seen by the beat at its own edge
      words_md = '{default: 0};
      words_md[0] = 32'd100;
      update(3'd4, 0, words_md);
      m = edge_now + 6;
      md_at[m] = md_record(7, 6000);
      md_expect_pair(m, quote(7, 6050, 6060, 1, 1), quote(7, 6050, 6060, 1, 1), Collar, 8'h00,
                     "the beat at the record's edge sees the older price");

      // A record with the clear flag makes the word invalid, and records past the table are
      // dropped and counted apart
      drops_before = model.count_after(CountMdDrops, edge_now + 1000);
      m = edge_now + 6;
      md_at[m] = md_record(7, 6000, 1'b1);
      md_at[m+1] = md_record(InstrumentCount, 6000);
      md_at[m+2] = md_record(32'hff_ffff, 6000);
      md_expect_pair(m, quote(7, 6050, 6060, 1, 1), quote(7, 6050, 6060, 1, 1), 8'h00, Reference,
                     "a record with the clear flag");
      idle(2);
      check(model.count_after(CountMdDrops, m + 2) == drops_before + 1 &&
              model.count_after(CountMdDrops, m + 3) == drops_before + 2,
            "records past the instrument count are dropped and counted at m + 1");
      md_at[edge_now + 1] = md_record(7, 6000);
      idle(4);

      // Peek with the ingress idle reads at w + 2, shows the records up to w and clears busy
      // at w + 5
      csr(12'h410, 32'd7);
      w = edge_now;
      md_at[w] = md_record(7, 6100);
      md_at[w+1] = md_record(7, 6200);
      csr(12'h414, 32'd1);
      for (longint a = w + 1; a <= w + 5; a++) begin
        idle_to(a, "peek reads");
        data = read_at(a, 12'h418, mask);
        check(data[0] == (a <= w + 4) && mask[0], $sformatf(
              "market-data peek started at %0d: busy %0b at %0d", w, data[0], a));
      end
      data = read_at(edge_now, 12'h418, mask);
      check(data[2:1] == 2'b01, $sformatf("peek valid and not saturated, status %h", data));
      data = read_at(edge_now, 12'h41c, mask);
      check(data == 32'd6100, $sformatf("peek price %0d, expected the record at w", data));
      data = read_at(edge_now, 12'h420, mask);
      check(data == 32'(model.md.counter(w + 1) - model.md.counter(w)), $sformatf(
            "peek age %0d", data));

      // A peek that waits for lane 0: a mass quote whose entry beats keep lane 0 reading from
      // w + 1 to w + 4 moves its read to w + 5. Starts at or before w + 7 are ignored.
      idle(4);
      entries_md.delete();
      repeat (4 * LaneCount) entries_md.push_back(quote(8, 2000, 2004, 1, 1));
      words = {header(4, 0, 16'(entries_md.size()), seq, 3, 32'h3e00)};
      foreach (entries_md[j]) words.push_back(entries_md[j]);
      seq++;
      pack(words, beats, keeps);
      w = edge_now + 1;
      md_at[w+3] = md_record(7, 6300);
      md_at[w+4] = md_record(7, 6400);
      foreach (beats[b]) begin
        model.tick(edge_now, 1'b1);
        md_edge();
        model.ingress(edge_now, beats[b], keeps[b], b == beats.size() - 1, 64'(tod_now));
        if (edge_now == w || edge_now == w + 3) void'(model.csr_write(edge_now, 12'h414, 32'd1));
        edge_now++;
        tod_now += 3;
        settle();
      end
      idle_to(w + 7, "second peek");
      data = read_at(edge_now, 12'h418, mask);
      check(data[0], "peek held by lane 0 still busy at w + 7");
      csr(12'h414, 32'd1);
      data = read_at(edge_now, 12'h418, mask);
      check(!data[0], $sformatf("peek held by lane 0 clear at w + 8, status %h", data));
      data = read_at(edge_now, 12'h41c, mask);
      check(data == 32'd6300, $sformatf("peek price %0d, expected the record at x - 2", data));
      csr(12'h414, 32'd1);
      data = read_at(edge_now, 12'h418, mask);
      check(data[0], "a start after busy cleared is taken");
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();
      idle(8);

      // Clear applied at e: records up to e + 1 erased, md_tready_o low from e + 2 to e + 129,
      // MD_CLEARS at e + 1, and the counter restarts
      count_before = model.count_after(CountMdClears, edge_now + 1000);
      e = edge_now + 2;
      md_at[e] = md_record(7, 7100);
      md_at[e+1] = md_record(7, 7000);
      csr(12'h0a4, 32'd5);
      idle(2);
      check(model.md.clear_edges[$] == e, $sformatf("clear applied at %0d, expected %0d",
                                                    model.md.clear_edges[$], e));
      check(model.md_ready_expected(e + 1) && !model.md_ready_expected(e + 2) &&
              !model.md_ready_expected(e + 129) && model.md_ready_expected(e + 130),
            "md_tready_o low from e + 2 to e + 129");
      check(model.count_after(CountMdClears, e) == count_before &&
              model.count_after(CountMdClears, e + 1) == count_before + 1,
            "MD_CLEARS counts at e + 1");
      check(model.md.counter(e + 1) == 0, "the counter restarts at e + 1");
      md_expect_pair(e + 2, quote(7, 7050, 7060, 1, 1), quote(7, 7050, 7060, 1, 1), Reference,
                     Reference, "records up to e + 1 are erased");
      md_at[e+130] = md_record(7, 7000);
      md_expect_pair(e + 131, quote(7, 7050, 7060, 1, 1), quote(7, 7050, 7060, 1, 1), 8'h00,
                     8'h00, "a record after the sweep");

      // Saturation at C = 63: every price is stale, and the peek says so
      m = e + 1 + 62 * 16;
      md_at[m] = md_record(7, 7000);
      md_expect_pair(e + 1 + 63 * 16 - 1, quote(7, 7050, 7060, 1, 1), quote(7, 7050, 7060, 1, 1),
                     8'h00, Reference, "a fresh price is stale once the counter saturates");
      csr(12'h414, 32'd1);
      idle(6);
      data = read_at(edge_now, 12'h418, mask);
      check(data[2:0] == 3'b110, $sformatf("saturated peek status %h", data));
      data = read_at(edge_now, 12'h420, mask);
      check(data == 32'd1, $sformatf("saturated peek age %0d", data));
      csr(12'h410, 32'(InstrumentCount));
      csr(12'h414, 32'd1);
      idle(6);
      data = read_at(edge_now, 12'h418, mask);
      check(data[2:0] == 3'b100, $sformatf("peek past the table, status %h", data));
      data = read_at(edge_now, 12'h41c, mask);
      check(data == 0, "peek past the table reads price 0");
      model.egress_q.delete();
      model.notice_q.delete();
      model.exp_audit_q.delete();

      // The build's own counter: a unit of 16,384 cycles up to 2^31 - 1
      model.md_counter(14, 64'h7fff_ffff);
      check(model.md.counter(e + 16384) == 0 && model.md.counter(e + 1 + 16384) == 1,
            "the age unit is 16,384 cycles");
      model.md_counter(4, 63);
    end

    $display("model unit: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "model unit: %0d failures", failures);
    $finish;
  end

endmodule

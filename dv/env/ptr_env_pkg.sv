// Behavioral models of the world around the gate

// Class members are set and read through handles and virtual interfaces, which lint does not follow,
// and the constants cover the whole register map even where no test uses them yet
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
// Constructor arguments are named after the members they set
/* verilator lint_off VARHIDDEN */
// The package holds every model class
/* verilator lint_off DECLFILENAME */
package ptr_env_pkg;
  timeunit 1ps; timeprecision 1ps;

  import ptr_cfg_pkg::*;

  // Stream geometry and timing
  localparam int unsigned KeepWidth = DataWidth / 8;
  localparam int unsigned WordBits = 128;
  localparam int unsigned EgressDepth = 16384 / KeepWidth;
  localparam int unsigned InitLimit = (LaneCount > 1) ? 20000 : 5000;
  localparam longint LatencyL = 12;
  localparam longint LatencyM = 6;
  localparam int unsigned NoticeDelay = 7;
  // Models drive their inputs 10 ps after an edge, so every process at the edge still sees the
  // values of the cycle that ends there
  localparam int unsigned DriveDelay = 10;
  localparam int unsigned ReleaseDelay = 5;
  localparam int unsigned ResetStep = 100;

  // Message types
  localparam int unsigned TypeNewOrder = 1;
  localparam int unsigned TypeCancel = 2;
  localparam int unsigned TypeReplace = 3;
  localparam int unsigned TypeMassQuote = 4;
  localparam int unsigned TypeMassCancel = 5;

  // Message reasons
  localparam int unsigned ReasonNone = 'h00;
  localparam int unsigned ReasonType = 'h01;
  localparam int unsigned ReasonLength = 'h02;
  localparam int unsigned ReasonSession = 'h03;
  localparam int unsigned ReasonSequence = 'h04;
  localparam int unsigned ReasonAccount = 'h05;
  localparam int unsigned ReasonKill = 'h06;
  localparam int unsigned ReasonThrottle = 'h07;
  localparam int unsigned ReasonFence = 'h08;
  localparam int unsigned ReasonDuplicate = 'h09;
  localparam int unsigned ReasonUnknownId = 'h0a;
  localparam int unsigned ReasonEntry = 'h0b;

  // Entry reasons
  localparam int unsigned ReasonInstrument = 'h10;
  localparam int unsigned ReasonRestricted = 'h11;
  localparam int unsigned ReasonCrossed = 'h12;
  localparam int unsigned ReasonLocked = 'h13;
  localparam int unsigned ReasonQuantity = 'h14;
  localparam int unsigned ReasonCollar = 'h15;
  localparam int unsigned ReasonTick = 'h16;
  localparam int unsigned ReasonNotional = 'h17;
  localparam int unsigned ReasonCapacity = 'h18;
  localparam int unsigned ReasonLong = 'h19;
  localparam int unsigned ReasonShort = 'h1a;
  localparam int unsigned ReasonGross = 'h1b;
  localparam int unsigned ReasonSide = 'h1c;
  localparam int unsigned ReasonReference = 'h1d;

  // Notice flags
  localparam int unsigned NoticeNeutralized = 1;
  localparam int unsigned NoticeDropped = 2;
  localparam int unsigned NoticeAborted = 4;

  // Register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegBuild = 12'h004;
  localparam bit [11:0] RegSize0 = 12'h008;
  localparam bit [11:0] RegSize1 = 12'h00c;
  localparam bit [11:0] RegStatus = 12'h010;
  localparam bit [11:0] RegControl = 12'h014;
  localparam bit [11:0] RegSessionEnable = 12'h018;
  localparam bit [11:0] RegSeqResync = 12'h01c;
  localparam bit [11:0] RegKill = 12'h020;
  localparam bit [11:0] RegKillState = 12'h024;
  localparam bit [11:0] RegWatchdogPeriod = 12'h028;
  localparam bit [11:0] RegHeartbeat = 12'h02c;
  localparam bit [11:0] RegTickThreshold0 = 12'h040;
  localparam bit [11:0] RegTickShift0 = 12'h044;
  localparam bit [11:0] RegStageIndex = 12'h080;
  localparam bit [11:0] RegStageData0 = 12'h084;
  localparam bit [11:0] RegCommit = 12'h0a4;
  localparam bit [11:0] RegUpdatesApplied = 12'h0a8;
  localparam bit [11:0] RegAuditControl = 12'h100;
  localparam bit [11:0] RegAuditBaseLow = 12'h104;
  localparam bit [11:0] RegAuditBaseHigh = 12'h108;
  localparam bit [11:0] RegAuditSize = 12'h10c;
  localparam bit [11:0] RegAuditHead = 12'h110;
  localparam bit [11:0] RegAuditTail = 12'h114;
  localparam bit [11:0] RegAuditDrops = 12'h118;
  localparam bit [11:0] RegMsgIn = 12'h200;
  localparam bit [11:0] RegMsgPassed = 12'h204;
  localparam bit [11:0] RegMsgDropped = 12'h208;
  localparam bit [11:0] RegMsgAborted = 12'h20c;
  localparam bit [11:0] RegEntryIn = 12'h210;
  localparam bit [11:0] RegEntryRejected = 12'h214;
  localparam bit [11:0] RegNotices = 12'h218;
  localparam bit [11:0] RegReportsIn = 12'h21c;
  localparam bit [11:0] RegReportsUnknown = 12'h220;
  localparam bit [11:0] RegFramingErrors = 12'h224;
  localparam bit [11:0] RegStallCycles = 12'h228;
  localparam bit [11:0] RegKillsRefused = 12'h22c;
  localparam bit [11:0] RegPeekAccount = 12'h300;
  localparam bit [11:0] RegPeekInstrument = 12'h304;
  localparam bit [11:0] RegPeekStart = 12'h308;
  localparam bit [11:0] RegPeekStatus = 12'h30c;
  localparam bit [11:0] RegPeekHeadroomLow = 12'h310;
  localparam bit [11:0] RegPeekNotionalLow = 12'h318;
  localparam bit [11:0] RegPeekOpenLow = 12'h320;
  localparam bit [11:0] RegPeekPosition = 12'h328;
  localparam bit [11:0] RegPeekLive = 12'h32c;
  localparam bit [11:0] RegPeekOpenBuy = 12'h330;
  localparam bit [11:0] RegPeekOpenSell = 12'h334;
  localparam bit [11:0] RegPeekVersion = 12'h338;
  localparam bit [11:0] RegPeekFlags = 12'h33c;
  localparam bit [11:0] RegMdRecords = 12'h400;
  localparam bit [11:0] RegMdDrops = 12'h404;
  localparam bit [11:0] RegMdClears = 12'h408;
  localparam bit [11:0] RegMdReference = 12'h40c;
  localparam bit [11:0] RegMdPeekInstrument = 12'h410;
  localparam bit [11:0] RegMdPeekStart = 12'h414;
  localparam bit [11:0] RegMdPeekStatus = 12'h418;
  localparam bit [11:0] RegMdPeekPrice = 12'h41c;
  localparam bit [11:0] RegMdPeekAge = 12'h420;
  localparam int unsigned PeekPollLimit = 40;
  // A market-data peek waits for a cycle in which lane 0 reads nothing, which can take a whole
  // mass quote of 257 beats
  localparam int unsigned MdPeekPollLimit = 400;
  // Up to this many keys every slot field is peeked, and the testbench compares each with the model
  localparam int FullPeekLimit = 200;

  localparam bit [31:0] IdValue = 32'h5054_5231;

  // Update kinds
  localparam int unsigned KindInstrument = 1;
  localparam int unsigned KindAccount = 2;
  localparam int unsigned KindThrottle = 3;
  localparam int unsigned KindMdMaxAge = 4;
  localparam int unsigned KindMdClear = 5;

  // Market-data records: 24-bit instrument, flags with the clear in bit 0, signed price
  localparam int unsigned MdInstrumentLimit = 1 << 24;
  localparam int unsigned MdFlagClear = 0;
  localparam longint MdSweepEdges = 128;
  localparam int unsigned MdUnitLog2Default = 14;
  localparam longint MdStampLimitDefault = 64'h7fff_ffff;

  // Kill scopes
  localparam int unsigned ScopeAll = 0;
  localparam int unsigned ScopeSession = 1;
  localparam int unsigned ScopeAccount = 2;

  // Account modes
  localparam bit ModeNeutralize = 1'b0;
  localparam bit ModeReject = 1'b1;

  typedef bit [WordBits-1:0] word_t;
  typedef bit [DataWidth-1:0] data_t;
  typedef bit [KeepWidth-1:0] keep_t;

  typedef struct {
    data_t data;
    keep_t keep;
    bit    last;
    bit    user;
    int    gap;
    int    msg_id;
  } beat_t;

  typedef enum int {
    FrameOk,
    FrameShort,
    FrameLong,
    FrameKeep
  } frame_e;

  // Message as built by the trading engine
  class ptr_msg;
    int unsigned msg_type;
    int unsigned session;
    int unsigned count;
    int unsigned seq_num;
    int unsigned account;
    int unsigned flags;
    int unsigned client;
    word_t entries[$];
    bit count_fixed;
    bit seq_fixed;

    frame_e frame;
    int frame_beat;
    int extra_beats;
    int gap_before;
    int gap_inside;

    int id;
    longint first_edge;
    longint last_edge;
    int beats_accepted;

    function new(int unsigned msg_type = TypeMassQuote, int unsigned session = 0,
                 int unsigned account = 0);
      this.msg_type = msg_type;
      this.session = session;
      this.account = account;
      frame = FrameOk;
      extra_beats = 1;
      first_edge = -1;
      last_edge = -1;
    endfunction

    function void add_quote(int unsigned instrument, int bid_price, int ask_price,
                            int unsigned bid_qty, int unsigned ask_qty);
      word_t word;
      word[31:0] = instrument;
      word[63:32] = bid_price;
      word[95:64] = ask_price;
      word[111:96] = bid_qty[15:0];
      word[127:112] = ask_qty[15:0];
      entries.push_back(word);
    endfunction

    function void add_order(int unsigned instrument, int price, int unsigned qty, int unsigned side,
                            int unsigned order_flags = 0, int unsigned reserved = 0);
      word_t word;
      word[31:0]   = instrument;
      word[63:32]  = price;
      word[79:64]  = qty[15:0];
      word[87:80]  = side[7:0];
      word[95:88]  = order_flags[7:0];
      word[127:96] = reserved;
      entries.push_back(word);
    endfunction

    function int unsigned entry_count();
      return count_fixed ? count : entries.size();
    endfunction

    function word_t header();
      word_t word;
      word[7:0] = msg_type[7:0];
      word[15:8] = session[7:0];
      word[31:16] = 16'(entry_count());
      word[63:32] = seq_num;
      word[79:64] = account[15:0];
      word[95:80] = flags[15:0];
      word[127:96] = client;
      return word;
    endfunction

    function int positions();
      return 1 + entries.size();
    endfunction

    function int beat_count();
      return (positions() + LaneCount - 1) / LaneCount;
    endfunction

    // Beats as presented at the ingress, framing errors included
    function void to_beats(ref beat_t beats[$]);
      int total = beat_count();
      for (int b = 0; b < total; b++) begin
        beat_t beat;
        beat.data = '0;
        beat.keep = '0;
        beat.user = 1'b0;
        beat.msg_id = id;
        beat.gap = (b == 0) ? gap_before : gap_inside;
        for (int lane = 0; lane < LaneCount; lane++) begin
          int p = b * LaneCount + lane;
          if (p < positions()) begin
            beat.data[lane*WordBits+:WordBits] = (p == 0) ? header() : entries[p-1];
            beat.keep[lane*16+:16] = '1;
          end
        end
        beat.last = (b == total - 1);
        if (frame == FrameKeep && b == frame_beat) begin
          if (b == total - 1) beat.keep[KeepWidth-1] = ~beat.keep[KeepWidth-1];
          else beat.keep[KeepWidth-2] = 1'b0;
          if (beat.keep == '0) beat.keep[1] = 1'b1;
        end
        if (frame == FrameShort && b == frame_beat) begin
          beat.last = 1'b1;
          beats.push_back(beat);
          return;
        end
        if (frame == FrameLong && b == total - 1) beat.last = 1'b0;
        beats.push_back(beat);
      end
      if (frame == FrameLong) begin
        for (int x = 0; x < extra_beats; x++) begin
          beat_t beat;
          beat.data = {KeepWidth{8'h5a}};
          beat.keep = '1;
          beat.user = 1'b0;
          beat.msg_id = id;
          beat.gap = gap_inside;
          beat.last = (x == extra_beats - 1);
          beats.push_back(beat);
        end
      end
    endfunction
  endclass

  // Message or notice as seen at an output stream
  class ptr_rx_msg;
    beat_t beats[$];
    longint first_edge;
    longint last_edge;
    bit aborted;
    bit matched;

    function word_t word(int p);
      if (p / LaneCount >= beats.size()) return '0;
      return beats[p/LaneCount].data[(p%LaneCount)*WordBits+:WordBits];
    endfunction

    function word_t header();
      return word(0);
    endfunction

    // Notice fields
    function int unsigned reason();
      word_t word0 = header();
      return 32'(word0[87:80]);
    endfunction

    function int unsigned notice_flags();
      word_t word0 = header();
      return 32'(word0[95:88]);
    endfunction

    function int word_count();
      int words = 0;
      foreach (beats[b]) begin
        for (int lane = 0; lane < LaneCount; lane++) if (beats[b].keep[lane*16]) words++;
      end
      return words;
    endfunction

    // Entries judged: the whole count when the notice has room for it, else the most that fit.
    // A short notice of an aborted message can fit several counts, and the scoreboard checks
    // its bytes exactly in any case.
    function int judged();
      word_t word0 = header();
      int count = 32'(word0[31:16]);
      int words = word_count() - 1;
      if (count > 256) count = 256;
      for (int n = count; n > 0; n--) begin
        if ((((n + 7) / 8 + n) + 15) / 16 == words) return n;
      end
      return 0;
    endfunction

    // Byte i of the string after word 0
    function bit [7:0] notice_byte(int i);
      word_t word_i = word(1 + i / 16);
      return word_i[(i%16)*8+:8];
    endfunction

    function bit entry_rejected(int j);
      bit [7:0] bitmap_byte;
      if (j >= judged()) return 1'b0;
      bitmap_byte = notice_byte(j / 8);
      return bitmap_byte[j%8];
    endfunction

    function int unsigned entry_reason(int j);
      int n = judged();
      if (j >= n) return 0;
      return 32'(notice_byte((n + 7) / 8 + j));
    endfunction
  endclass

  function automatic bit same_message(word_t a, word_t b);
    return a[79:0] == b[79:0] && a[127:96] == b[127:96];
  endfunction

  // Trading engine: builds messages and drives the ingress
  class ptr_engine;
    virtual ptr_tb_stream_if vif;
    beat_t queue[$];
    ptr_msg sent[$];
    ptr_msg by_id[int];
    int unsigned next_sequence[int];
    int next_id;
    int gap_inside_max;
    int gap_between_max;
    int min_gap;
    longint beats_accepted;
    bit loaded;
    int idle_left;

    function new(virtual ptr_tb_stream_if vif);
      this.vif = vif;
    endfunction

    function void set_full_load();
      gap_inside_max  = 0;
      gap_between_max = 0;
    endfunction

    function void set_gaps(int inside_max, int between_max);
      gap_inside_max  = inside_max;
      gap_between_max = between_max;
    endfunction

    function ptr_msg make(int unsigned msg_type, int unsigned session, int unsigned account);
      ptr_msg msg = new(msg_type, session, account);
      return msg;
    endfunction

    // Queue a message, drawing gaps unless the caller set them
    function void send(ptr_msg msg, bit keep_gaps = 0);
      beat_t beats[$];
      if (!keep_gaps) begin
        msg.gap_before = (gap_between_max > 0) ? $urandom_range(gap_between_max) : 0;
        msg.gap_inside = (gap_inside_max > 0) ? $urandom_range(gap_inside_max) : 0;
        if (msg.gap_before < min_gap) msg.gap_before = min_gap;
      end
      msg.id = next_id++;
      if (!next_sequence.exists(msg.session)) next_sequence[msg.session] = 1;
      if (!msg.seq_fixed) msg.seq_num = next_sequence[msg.session];
      next_sequence[msg.session] = msg.seq_num + 1;
      sent.push_back(msg);
      by_id[msg.id] = msg;
      msg.to_beats(beats);
      foreach (beats[i]) queue.push_back(beats[i]);
    endfunction

    function ptr_msg mass_quote(int unsigned session, int unsigned account);
      return make(TypeMassQuote, session, account);
    endfunction

    function ptr_msg new_order(int unsigned session, int unsigned account, int unsigned client,
                               int unsigned instrument, int price, int unsigned qty,
                               int unsigned side);
      ptr_msg msg = make(TypeNewOrder, session, account);
      msg.client = client;
      msg.add_order(instrument, price, qty, side);
      return msg;
    endfunction

    function ptr_msg replace(int unsigned session, int unsigned account, int unsigned client,
                             int unsigned instrument, int price, int unsigned qty,
                             int unsigned side);
      ptr_msg msg = make(TypeReplace, session, account);
      msg.client = client;
      msg.add_order(instrument, price, qty, side);
      return msg;
    endfunction

    function ptr_msg cancel(int unsigned session, int unsigned account, int unsigned client);
      ptr_msg msg = make(TypeCancel, session, account);
      msg.client = client;
      return msg;
    endfunction

    function ptr_msg mass_cancel(int unsigned session, int unsigned account);
      return make(TypeMassCancel, session, account);
    endfunction

    function void flush();
      queue.delete();
      loaded = 1'b0;
    endfunction

    function bit idle();
      return queue.size() == 0;
    endfunction

    task wait_idle();
      while (queue.size() != 0) @(posedge vif.clk);
      @(posedge vif.clk);
    endtask

    task wait_accepted(ptr_msg msg, int beats = 1);
      while (msg.beats_accepted < beats) @(posedge vif.clk);
    endtask

    task run(virtual ptr_tb_ctrl_if ctrl);
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= 1'b0;
      forever begin
        bit accepted;
        @(posedge vif.clk);
        accepted = vif.tvalid === 1'b1 && vif.tready === 1'b1 && loaded;
        #(DriveDelay);
        if (accepted) begin
          beat_t  done = queue.pop_front();
          ptr_msg msg = by_id[done.msg_id];
          if (msg.beats_accepted == 0) msg.first_edge = ctrl.edge_count;
          msg.last_edge = ctrl.edge_count;
          msg.beats_accepted++;
          beats_accepted++;
          loaded = 1'b0;
        end
        if (ctrl.rst_n !== 1'b1) begin
          vif.tvalid = 1'b0;
          continue;
        end
        if (!loaded && queue.size() > 0) begin
          loaded = 1'b1;
          idle_left = queue[0].gap;
        end
        if (loaded && idle_left == 0) begin
          vif.tvalid = 1'b1;
          vif.tdata  = queue[0].data;
          vif.tkeep  = queue[0].keep;
          vif.tlast  = queue[0].last;
        end else begin
          vif.tvalid = 1'b0;
          vif.tdata  = '0;
          vif.tkeep  = '0;
          vif.tlast  = 1'b0;
          if (loaded) idle_left--;
        end
      end
    endtask
  endclass

  // Egress TCP engine and notice sink
  class ptr_stream_sink;
    virtual ptr_tb_stream_if vif;
    virtual ptr_tb_ctrl_if ctrl;
    bit has_abort;
    int ready_percent;
    ptr_rx_msg current;
    ptr_rx_msg kept[$];
    ptr_rx_msg aborted[$];
    word_t stream[$];
    longint beats;

    function new(virtual ptr_tb_stream_if vif, virtual ptr_tb_ctrl_if ctrl, bit has_abort);
      this.vif = vif;
      this.ctrl = ctrl;
      this.has_abort = has_abort;
      ready_percent = 100;
    endfunction

    function void clear();
      current = null;
      kept.delete();
      aborted.delete();
      stream.delete();
    endfunction

    // Messages as the receiver keeps them, aborted ones discarded
    function ptr_rx_msg find(word_t header, bit include_aborted = 0);
      foreach (kept[i]) begin
        if (!kept[i].matched && same_message(kept[i].header(), header)) return kept[i];
      end
      if (include_aborted)
        foreach (aborted[i]) begin
          if (!aborted[i].matched && same_message(aborted[i].header(), header)) return aborted[i];
        end
      return null;
    endfunction

    task run();
      vif.tready <= 1'b1;
      forever begin
        bit taken;
        beat_t beat;
        @(posedge vif.clk);
        taken = vif.tvalid === 1'b1 && vif.tready === 1'b1;
        beat.data = vif.tdata;
        beat.keep = vif.tkeep;
        beat.last = vif.tlast;
        beat.user = has_abort ? vif.tuser : 1'b0;
        beat.gap = 0;
        beat.msg_id = 0;
        #(DriveDelay);
        if (ctrl.rst_n !== 1'b1) current = null;
        else if (taken) begin
          if (current == null) begin
            current = new();
            current.first_edge = ctrl.edge_count;
          end
          current.beats.push_back(beat);
          beats++;
          if (beat.last) begin
            current.last_edge = ctrl.edge_count;
            current.aborted   = beat.user;
            if (beat.user) aborted.push_back(current);
            else begin
              kept.push_back(current);
              foreach (current.beats[b]) begin
                for (int lane = 0; lane < LaneCount; lane++) begin
                  if (current.beats[b].keep[lane*16])
                    stream.push_back(current.beats[b].data[lane*WordBits+:WordBits]);
                end
              end
            end
            current = null;
          end
        end
        vif.tready = ($urandom_range(99) < ready_percent);
      end
    endtask
  endclass

  // Exchange side: execution reports against what left the gate
  typedef enum int {
    ShapeOk,
    ShapeBadLast,
    ShapeBadKeep
  } report_shape_e;

  typedef struct {
    bit [255:0] data;
    int delay;
    report_shape_e shape;
  } report_t;

  typedef struct {
    int unsigned session;
    int unsigned account;
    int unsigned instrument;
    int bid_price;
    int ask_price;
    int unsigned bid_qty;
    int unsigned ask_qty;
    int unsigned version;
    bit acked;
  } live_quote_t;

  typedef struct {
    int unsigned session;
    int unsigned account;
    int unsigned client;
    int unsigned instrument;
    int price;
    int unsigned qty;
    int unsigned side;
  } live_order_t;

  localparam int unsigned ReportBeats = (LaneCount > 1) ? 1 : 2;
  localparam keep_t ReportKeep = (LaneCount > 1) ? keep_t'(32'hffff_ffff) : '1;

  class ptr_exchange;
    virtual ptr_tb_report_if vif;
    virtual ptr_tb_ctrl_if ctrl;
    report_t queue[$];
    live_quote_t book[longint];
    live_order_t orders[longint];
    int delay_max;
    longint sent;
    longint taken_edges[$];
    bit loaded;
    int beat_index;
    int idle_left;

    function new(virtual ptr_tb_report_if vif, virtual ptr_tb_ctrl_if ctrl);
      this.vif  = vif;
      this.ctrl = ctrl;
      delay_max = 8;
    endfunction

    function report_t build(int unsigned report_type, int unsigned session, int unsigned account,
                            int unsigned instrument, int unsigned side, int unsigned kind,
                            int unsigned qty, int price, int unsigned reference_id);
      report_t report;
      report.data = '0;
      report.data[7:0] = report_type[7:0];
      report.data[15:8] = session[7:0];
      report.data[31:16] = account[15:0];
      report.data[63:32] = instrument;
      report.data[71:64] = side[7:0];
      report.data[79:72] = kind[7:0];
      report.data[95:80] = qty[15:0];
      report.data[127:96] = price;
      report.data[159:128] = reference_id;
      report.data[255:160] = {3{32'hdead_beef}};
      report.delay = (delay_max > 0) ? $urandom_range(delay_max) : 0;
      report.shape = ShapeOk;
      return report;
    endfunction

    function void push(report_t report);
      queue.push_back(report);
    endfunction

    // Track the live quotes of every mass quote and the open orders of every order that left whole
    function void observe(ptr_rx_msg msg);
      word_t header = msg.header();
      int unsigned count = 32'(header[31:16]);
      int unsigned msg_type = 32'(header[7:0]);
      if (msg.aborted) return;
      if (msg_type == TypeNewOrder || msg_type == TypeReplace) begin
        word_t entry = msg.word(1);
        live_order_t order;
        order.session = 32'(header[15:8]);
        order.account = 32'(header[79:64]);
        order.client = header[127:96];
        order.instrument = entry[31:0];
        order.price = entry[63:32];
        order.qty = 32'(entry[79:64]);
        order.side = 32'(entry[80]);
        orders[64'({header[79:64], header[127:96]})] = order;
        return;
      end
      // The exchange answers a cancel and a mass cancel with cancel reports
      if (msg_type == TypeCancel) begin
        longint key = 64'({header[79:64], header[127:96]});
        if (orders.exists(key)) begin
          live_order_t order = orders[key];
          push(build(3, order.session, order.account, order.instrument, order.side, 1, 0,
                     order.price, order.client));
          orders.delete(key);
        end
        return;
      end
      if (msg_type == TypeMassCancel) begin
        longint keys[$];
        foreach (book[key]) keys.push_back(key);
        foreach (keys[i]) begin
          longint key = keys[i];
          live_quote_t quote = book[key];
          if (quote.account != 32'(header[79:64]) || quote.session != 32'(header[15:8])) continue;
          push(build(3, quote.session, quote.account, quote.instrument, 0, 0, 0, quote.bid_price,
                     quote.version));
          push(build(3, quote.session, quote.account, quote.instrument, 1, 0, 0, quote.ask_price,
                     quote.version));
          book.delete(key);
        end
        return;
      end
      if (msg_type != TypeMassQuote) return;
      for (int j = 0; j < count; j++) begin
        word_t entry = msg.word(j + 1);
        live_quote_t quote;
        longint key = 64'({header[79:64], entry[31:0]});
        quote.session = 32'(header[15:8]);
        quote.account = 32'(header[79:64]);
        quote.instrument = entry[31:0];
        quote.bid_price = entry[63:32];
        quote.ask_price = entry[95:64];
        quote.bid_qty = 32'(entry[111:96]);
        quote.ask_qty = 32'(entry[127:112]);
        quote.version = {header[55:32], 8'(j)};
        quote.acked = 1'b0;
        book[key] = quote;
      end
    endfunction

    // Acks, partial fills and cancels against random live quotes
    function void random_activity(int reports);
      longint keys[$];
      foreach (book[key]) keys.push_back(key);
      if (keys.size() == 0) return;
      repeat (reports) begin
        longint key = keys[$urandom_range(keys.size()-1)];
        live_quote_t quote = book[key];
        int unsigned side = $urandom_range(1);
        int unsigned live = (side != 0) ? quote.ask_qty : quote.bid_qty;
        int price = (side != 0) ? quote.ask_price : quote.bid_price;
        int unsigned pick = $urandom_range(9);
        if (!quote.acked || pick < 2) begin
          push(build(
               1, quote.session, quote.account, quote.instrument, side, 0, 0, price, quote.version
               ));
          quote.acked = 1'b1;
        end else if (pick < 7 && live > 0) begin
          int unsigned qty = $urandom_range(live, 1);
          push(build(
               2, quote.session, quote.account, quote.instrument, side, 0, qty, price, quote.version
               ));
          if (side != 0) quote.ask_qty -= qty;
          else quote.bid_qty -= qty;
        end else if (pick < 9) begin
          push(build(
               3, quote.session, quote.account, quote.instrument, side, 0, 0, price, quote.version
               ));
          if (side != 0) quote.ask_qty = 0;
          else quote.bid_qty = 0;
        end else begin
          push(build(
               4,
               quote.session,
               quote.account,
               quote.instrument,
               side,
               0,
               0,
               price,
               quote.version - 1
               ));
        end
        book[key] = quote;
      end
    endfunction

    // A report of the wrong shape, which the gate counts and discards
    function void malformed(report_shape_e shape);
      report_t report = build(2, 0, 0, 0, 0, 0, 1, 0, 0);
      report.shape = shape;
      push(report);
    endfunction

    // Partial fills and cancels of random open single orders
    function void random_order_activity(int reports);
      longint keys[$];
      foreach (orders[key]) keys.push_back(key);
      repeat (reports) begin
        longint key;
        live_order_t order;
        if (keys.size() == 0) return;
        key = keys[$urandom_range(keys.size()-1)];
        if (!orders.exists(key)) continue;
        order = orders[key];
        if ($urandom_range(2) != 0 && order.qty > 1) begin
          int unsigned qty = $urandom_range(order.qty - 1, 1);
          push(build(2, order.session, order.account, order.instrument, order.side, 1, qty,
                     order.price, order.client));
          order.qty -= qty;
          orders[key] = order;
        end else begin
          push(build(3, order.session, order.account, order.instrument, order.side, 1, 0,
                     order.price, order.client));
          orders.delete(key);
        end
      end
    endfunction

    function bit idle();
      return queue.size() == 0 && !loaded;
    endfunction

    // Beat b of a report in the build's packing, with the requested shape fault
    function void report_beat(report_t report, int b, output data_t data, output keep_t keep,
                              output bit last);
      data = '0;
      if (ReportBeats == 1) data = data_t'(report.data);
      else data = data_t'((b == 0) ? report.data[127:0] : report.data[255:128]);
      keep = ReportKeep;
      last = (b == ReportBeats - 1);
      case (report.shape)
        ShapeBadLast: last = (ReportBeats == 1) ? 1'b0 : (b == 0);
        ShapeBadKeep: if (b == ReportBeats - 1) keep[KeepWidth-1] = ~keep[KeepWidth-1];
        default: ;
      endcase
      if (report.shape == ShapeBadLast && ReportBeats == 1 && b == 1) last = 1'b1;
    endfunction

    // Beats a report takes, one more after a missing tlast in the large build
    function int report_length(report_t report);
      if (report.shape == ShapeBadLast && ReportBeats == 1) return 2;
      if (report.shape == ShapeBadLast) return 1;
      return ReportBeats;
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      forever begin
        bit taken;
        @(posedge vif.clk);
        taken = vif.tvalid === 1'b1 && vif.tready === 1'b1 && loaded;
        #(DriveDelay);
        if (taken && loaded) begin
          beat_index++;
          if (beat_index == report_length(queue[0])) begin
            void'(queue.pop_front());
            loaded = 1'b0;
            sent++;
            taken_edges.push_back(ctrl.edge_count);
          end
        end
        if (ctrl.rst_n !== 1'b1) begin
          vif.tvalid = 1'b0;
          continue;
        end
        if (!loaded && queue.size() > 0) begin
          loaded = 1'b1;
          beat_index = 0;
          idle_left = queue[0].delay;
        end
        if (loaded && idle_left == 0) begin
          data_t data;
          keep_t keep;
          bit last;
          report_beat(queue[0], beat_index, data, keep, last);
          vif.tvalid = 1'b1;
          vif.tdata  = data;
          vif.tkeep  = keep;
          vif.tlast  = last;
        end else begin
          vif.tvalid = 1'b0;
          vif.tlast  = 1'b0;
          if (loaded) idle_left--;
        end
      end
    endtask
  endclass

  // Market-data handler: records sent as ready allows, records placed at an exact edge, and
  // random traffic
  typedef struct {
    int unsigned instrument;
    int price;
    bit clear;
    bit [6:0] other_flags;
    longint accept_edge;
    int id;
  } md_send_t;

  typedef struct {
    longint taken_at;
    int unsigned instrument;
    int price;
    bit clear;
  } md_taken_t;

  class ptr_md_source;
    virtual ptr_tb_md_if vif;
    virtual ptr_tb_ctrl_if ctrl;
    md_send_t queue[$];
    md_send_t timed[$];
    md_taken_t taken[$];
    longint taken_count;
    longint last_taken;
    int errors;
    int next_id;

    // Random traffic: bursts at one record per cycle, prices drawn from a range
    bit random_on;
    int unsigned valid_percent;
    int unsigned burst_max;
    int unsigned clear_percent;
    int unsigned unknown_percent;
    int unsigned random_instruments[$];
    int price_low;
    int price_high;
    int burst_left;

    // The record on the port, and the edge the port is driven for
    bit on_port;
    bit port_timed;
    md_send_t port;
    longint driven_for;
    bit timed_done[int];
    bit timed_taken[int];

    function new(virtual ptr_tb_md_if vif, virtual ptr_tb_ctrl_if ctrl);
      this.vif = vif;
      this.ctrl = ctrl;
      taken_count = 0;
      last_taken = -1;
      errors = 0;
      next_id = 0;
      random_on = 1'b0;
      burst_left = 0;
      on_port = 1'b0;
      port_timed = 1'b0;
      driven_for = -1;
      price_low = 800;
      price_high = 1200;
    endfunction

    static function bit [63:0] record_data(md_send_t record);
      return {record.price, record.other_flags, record.clear, record.instrument[23:0]};
    endfunction

    function md_send_t make(int unsigned instrument, int price, bit clear, longint accept_edge);
      md_send_t record;
      record.instrument = instrument;
      record.price = price;
      record.clear = clear;
      record.other_flags = '0;
      record.accept_edge = accept_edge;
      record.id = next_id++;
      return record;
    endfunction

    // Queue a record, sent back to back with the others as ready allows
    function void push(int unsigned instrument, int price, bit clear = 0);
      queue.push_back(make(instrument, price, clear, -1));
    endfunction

    // Present a record so that it is accepted at exactly accept_edge, which must lie after the
    // edge the port is already driven for (edge_now() + 2 always does). The test fails when
    // md_tready_o is low there. Returns after that edge.
    task send_at(longint accept_edge, int unsigned instrument, int price, bit clear = 0);
      md_send_t record;
      int at;
      if (accept_edge <= driven_for) begin
        errors++;
        $error("[market data] a record for edge %0d asked for when the port is driven for edge %0d",
               accept_edge, driven_for);
        return;
      end
      foreach (timed[i]) begin
        if (timed[i].accept_edge == accept_edge) begin
          errors++;
          $error("[market data] two records asked for edge %0d", accept_edge);
          return;
        end
      end
      record = make(instrument, price, clear, accept_edge);
      at = timed.size();
      foreach (timed[i]) begin
        if (timed[i].accept_edge > accept_edge) begin
          at = i;
          break;
        end
      end
      timed.insert(at, record);
      wait (timed_done.exists(record.id));
      timed_done.delete(record.id);
    endtask

    // Random traffic until stop_random. An empty instrument list draws from the whole table.
    function void set_random(int unsigned valid_percent, int unsigned burst_max,
                             int unsigned clear_percent, int unsigned unknown_percent,
                             int unsigned instruments[$]);
      this.valid_percent = valid_percent;
      this.burst_max = (burst_max == 0) ? 1 : burst_max;
      this.clear_percent = clear_percent;
      this.unknown_percent = unknown_percent;
      random_instruments = instruments;
      burst_left = 0;
      random_on = 1'b1;
    endfunction

    function void stop_random();
      random_on  = 1'b0;
      burst_left = 0;
    endfunction

    function md_send_t random_record();
      md_send_t record;
      int unsigned instrument;
      if ($urandom_range(99) < unknown_percent) begin
        instrument = $urandom_range(MdInstrumentLimit - 1, InstrumentCount);
      end else if (random_instruments.size() > 0) begin
        instrument = random_instruments[$urandom_range(random_instruments.size()-1)];
      end else begin
        instrument = $urandom_range(InstrumentCount - 1);
      end
      record = make(instrument, $urandom_range(price_high - price_low) + price_low,
                    $urandom_range(99) < clear_percent, -1);
      record.other_flags = 7'($urandom);
      return record;
    endfunction

    // A burst starts in an idle cycle with the valid chance and lasts 1 to burst_max records
    function void random_step();
      if (!random_on || queue.size() != 0) return;
      if (burst_left == 0) begin
        if ($urandom_range(99) >= valid_percent) return;
        burst_left = $urandom_range(burst_max, 1);
      end
      queue.push_back(random_record());
      burst_left--;
    endfunction

    function bit idle();
      return queue.size() == 0 && timed.size() == 0 && !on_port;
    endfunction

    // Wait until every queued and timed record is taken. Random traffic keeps the source busy,
    // so stop it first.
    task wait_idle();
      while (!idle()) @(posedge vif.clk);
      @(posedge vif.clk);
    endtask

    function longint last_accept_edge();
      return last_taken;
    endfunction

    function void flush();
      queue.delete();
      foreach (timed[i]) timed_done[timed[i].id] = 1'b1;
      timed.delete();
      on_port = 1'b0;
      burst_left = 0;
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      forever begin
        bit accepted;
        longint n;
        @(posedge vif.clk);
        accepted = vif.tvalid === 1'b1 && vif.tready === 1'b1;
        #(DriveDelay);
        n = ctrl.edge_count;

        // The record presented in the cycle that ended at edge n
        if (on_port) begin
          if (accepted) begin
            md_taken_t record;
            record = '{
                taken_at: n,
                instrument: port.instrument,
                price: port.price,
                clear: port.clear
            };
            taken.push_back(record);
            if (taken.size() > 4096) void'(taken.pop_front());
            taken_count++;
            last_taken = n;
            if (port_timed) timed_done[port.id] = 1'b1;
            else void'(queue.pop_front());
          end else if (port_timed) begin
            errors++;
            $error("[market data] record for instrument %0d not accepted at edge %0d",
                   port.instrument, n);
            timed_done[port.id] = 1'b1;
          end
        end
        on_port = 1'b0;
        while (timed.size() > 0 && timed[0].accept_edge <= n + 1 &&
               !(timed[0].accept_edge == n + 1 && ctrl.rst_n === 1'b1)) begin
          errors++;
          $error("[market data] record for edge %0d could not be presented", timed[0].accept_edge);
          timed_done[timed[0].id] = 1'b1;
          void'(timed.pop_front());
        end
        driven_for = n + 1;
        if (ctrl.rst_n !== 1'b1) begin
          vif.tvalid = 1'b0;
          continue;
        end

        // A timed record takes its cycle, ahead of the queue
        random_step();
        if (timed.size() > 0 && timed[0].accept_edge == n + 1) begin
          port = timed.pop_front();
          port_timed = 1'b1;
          on_port = 1'b1;
        end else if (queue.size() > 0) begin
          port = queue[0];
          port_timed = 1'b0;
          on_port = 1'b1;
        end
        vif.tvalid = on_port;
        vif.tdata  = on_port ? record_data(port) : '0;
      end
    endtask
  endclass

  // One peek as read from the block
  typedef struct {
    bit answered;
    bit found;
    longint headroom;
    longint unsigned notional;
    longint unsigned open_notional;
    int position;
    int unsigned live_bid;
    int unsigned live_ask;
    int unsigned open_buy;
    int unsigned open_sell;
    int unsigned version;
    bit closed;
  } peek_t;

  // One market-data peek as read from the block
  typedef struct {
    bit answered;
    bit valid;
    bit saturated;
    int price;
    int unsigned age;
  } md_peek_t;

  // Host: AXI4-Lite master with independent read and write channels
  class ptr_host;
    virtual ptr_tb_csr_if vif;
    bit write_busy;
    bit read_busy;
    int commits;
    int commit_refusals;
    bit [1:0] last_commit_resp;

    function new(virtual ptr_tb_csr_if vif);
      this.vif = vif;
    endfunction

    task idle_bus();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1'b0;
    endtask

    task reg_write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
      bit aw_done;
      bit w_done;
      #(DriveDelay);
      while (write_busy) begin
        @(posedge vif.clk);
        #(DriveDelay);
      end
      write_busy  = 1'b1;
      vif.awvalid = 1'b1;
      vif.awaddr  = addr;
      vif.awprot  = 3'($urandom);
      vif.wvalid  = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = 4'hf;
      vif.bready  = 1'b0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) aw_done = 1'b1;
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1) w_done = 1'b1;
        #(DriveDelay);
        if (aw_done) vif.awvalid = 1'b0;
        if (w_done) vif.wvalid = 1'b0;
      end
      vif.bready = 1'b1;
      do @(posedge vif.clk); while (vif.bvalid !== 1'b1);
      resp = vif.bresp;
      #(DriveDelay);
      vif.bready = 1'b0;
      write_busy = 1'b0;
    endtask

    task reg_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      #(DriveDelay);
      while (read_busy) begin
        @(posedge vif.clk);
        #(DriveDelay);
      end
      read_busy   = 1'b1;
      vif.arvalid = 1'b1;
      vif.araddr  = addr;
      vif.arprot  = 3'($urandom);
      vif.rready  = 1'b1;
      do @(posedge vif.clk); while (vif.arready !== 1'b1);
      #(DriveDelay);
      vif.arvalid = 1'b0;

      // The response comes at a later edge than the address
      do @(posedge vif.clk); while (vif.rvalid !== 1'b1);
      data = vif.rdata;
      resp = vif.rresp;
      #(DriveDelay);
      vif.rready = 1'b0;
      read_busy  = 1'b0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit [1:0] resp;
      reg_write(addr, data, resp);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      reg_read(addr, data, resp);
    endtask

    task stage(int unsigned index, bit [31:0] words[8], int used);
      write(RegStageIndex, index);
      for (int i = 0; i < used; i++) write(RegStageData0 + 12'(4 * i), words[i]);
    endtask

    // Queue the staged update, retrying while the queue is full
    task commit_staged(int unsigned kind, bit retry = 1);
      bit [1:0] resp;
      forever begin
        reg_write(RegCommit, kind, resp);
        last_commit_resp = resp;
        if (resp == 2'b00) break;
        commit_refusals++;
        if (!retry) return;
        repeat (4) @(posedge vif.clk);
      end
      commits++;
    endtask

    task commit(int unsigned kind, int unsigned index, bit [31:0] words[8], int used,
                bit retry = 1);
      stage(index, words, used);
      commit_staged(kind, retry);
    endtask

    function void instr_words(ref bit [31:0] words[8], input int ref_price, int unsigned band,
                              int unsigned multiplier, int unsigned max_qty,
                              longint unsigned max_notional, int unsigned tick_class,
                              bit restricted, bit configured, bit md_collar = 0);
      words[0] = ref_price;
      words[1] = band;
      words[2] = {max_qty[15:0], multiplier[15:0]};
      words[3] = max_notional[31:0];
      words[4] = max_notional[63:32];
      words[5] = {7'b0, md_collar, 7'b0, configured, 7'b0, restricted, 6'b0, tick_class[1:0]};
    endfunction

    // With md_collar set the collar is measured from the market-data price
    task cfg_instr(int unsigned id, int ref_price, int unsigned band, int unsigned multiplier,
                   int unsigned max_qty, longint unsigned max_notional, int unsigned tick_class,
                   bit restricted, bit configured = 1, bit md_collar = 0);
      bit [31:0] words[8];
      instr_words(words, ref_price, band, multiplier, max_qty, max_notional, tick_class, restricted,
                  configured, md_collar);
      commit(KindInstrument, id, words, 6);
    endtask

    // Maximum age of a market-data price, in units of the age counter
    task cfg_md_max_age(int unsigned age);
      bit [31:0] words[8];
      words[0] = {1'b0, age[30:0]};
      commit(KindMdMaxAge, 0, words, 1);
    endtask

    // Sweep of the market-data table, which takes no staged index or data
    task md_clear();
      commit_staged(KindMdClear);
    endtask

    // Market-data peek of one instrument. The scoreboard compares every read with the model.
    task md_peek(int unsigned instrument, output md_peek_t result);
      bit [31:0] value;
      bit [1:0] resp;
      result = '{default: 0};
      reg_write(RegMdPeekInstrument, instrument, resp);
      if (resp != 2'b00) return;
      reg_write(RegMdPeekStart, 1, resp);
      if (resp != 2'b00) return;
      for (int poll = 0; poll < MdPeekPollLimit; poll++) begin
        reg_read(RegMdPeekStatus, value, resp);
        if (resp != 2'b00) return;
        if (!value[0]) break;
        if (poll == MdPeekPollLimit - 1) return;
      end
      result.valid = value[1];
      result.saturated = value[2];
      reg_read(RegMdPeekPrice, value, resp);
      if (resp != 2'b00) return;
      result.price = value;
      reg_read(RegMdPeekAge, value, resp);
      if (resp != 2'b00) return;
      result.age = value;
      result.answered = 1'b1;
    endtask

    // Market-data counters, each read through the register path
    task md_counters(output bit [31:0] records, output bit [31:0] drops, output bit [31:0] clears,
                     output bit [31:0] reference);
      read(RegMdRecords, records);
      read(RegMdDrops, drops);
      read(RegMdClears, clears);
      read(RegMdReference, reference);
    endtask

    task cfg_acct(int unsigned id, longint unsigned gross_limit, int unsigned long_limit,
                  int unsigned short_limit, bit mode, bit configured = 1);
      bit [31:0] words[8];
      words[0] = gross_limit[31:0];
      words[1] = gross_limit[63:32];
      words[2] = long_limit;
      words[3] = short_limit;
      words[4] = {15'b0, configured, 15'b0, mode};
      commit(KindAccount, id, words, 5);
    endtask

    task cfg_throttle(bit is_account, int unsigned id, int unsigned msgs_per_ms,
                      int unsigned entries_per_ms, bit enabled = 1);
      bit [31:0] words[8];
      words[0] = msgs_per_ms;
      words[1] = entries_per_ms;
      words[2] = {31'b0, enabled};
      commit(KindThrottle, {16'b0, is_account, id[14:0]}, words, 3);
    endtask

    task kill(int unsigned scope, int unsigned session = 0, int unsigned account = 0);
      write(RegKill, {account[15:0], session[7:0], 5'b0, scope[1:0], 1'b1});
    endtask

    task unkill(int unsigned scope, int unsigned session = 0, int unsigned account = 0);
      write(RegKill, {account[15:0], session[7:0], 5'b0, scope[1:0], 1'b0});
    endtask

    task set_tick_class(int unsigned tick_class, int unsigned threshold, int unsigned low_shift,
                        int unsigned high_shift);
      write(RegTickThreshold0 + 12'(8 * tick_class), threshold);
      write(RegTickShift0 + 12'(8 * tick_class), {19'b0, high_shift[4:0], 3'b0, low_shift[4:0]});
    endtask

    task enable_sessions(bit [31:0] mask);
      write(RegSessionEnable, mask);
    endtask

    task set_control(bit reject_locked);
      write(RegControl, {31'b0, reject_locked});
    endtask

    // Read a 64-bit pair, low word first
    task read_pair(bit [11:0] addr, output longint unsigned value, output bit ok);
      bit [31:0] low;
      bit [31:0] high;
      bit [1:0] resp_low;
      bit [1:0] resp_high;
      reg_read(addr, low, resp_low);
      reg_read(addr + 12'd4, high, resp_high);
      value = {high, low};
      ok = resp_low == 2'b00 && resp_high == 2'b00;
    endtask

    // Peek one account's headroom and one slot; with full clear, only the exposure fields
    task peek(int unsigned account, int unsigned instrument, output peek_t result,
              input bit full = 1);
      bit [31:0] value;
      bit [1:0] resp;
      bit ok;
      longint unsigned pair;
      result = '{default: 0};
      reg_write(RegPeekAccount, account, resp);
      if (resp != 2'b00) return;
      reg_write(RegPeekInstrument, instrument, resp);
      if (resp != 2'b00) return;
      reg_write(RegPeekStart, 1, resp);
      if (resp != 2'b00) return;
      for (int poll = 0; poll < PeekPollLimit; poll++) begin
        reg_read(RegPeekStatus, value, resp);
        if (resp != 2'b00) return;
        if (!value[0]) break;
        if (poll == PeekPollLimit - 1) return;
      end
      result.found = value[1];
      read_pair(RegPeekHeadroomLow, pair, ok);
      if (!ok) return;
      result.headroom = longint'(pair);
      read_pair(RegPeekNotionalLow, result.notional, ok);
      if (!ok) return;
      read_pair(RegPeekOpenLow, result.open_notional, ok);
      if (!ok) return;
      if (full) begin
        reg_read(RegPeekPosition, value, resp);
        result.position = value;
        reg_read(RegPeekLive, value, resp);
        result.live_bid = 32'(value[15:0]);
        result.live_ask = 32'(value[31:16]);
        reg_read(RegPeekOpenBuy, value, resp);
        result.open_buy = value;
        reg_read(RegPeekOpenSell, value, resp);
        result.open_sell = value;
        reg_read(RegPeekVersion, value, resp);
        result.version = value;
        reg_read(RegPeekFlags, value, resp);
        result.closed = value[0];
      end
      result.answered = 1'b1;
    endtask

    task wait_init(int limit);
      bit [31:0] status;
      for (int i = 0; i < limit; i += 64) begin
        read(RegStatus, status);
        if (status[0]) return;
        repeat (64) @(posedge vif.clk);
      end
      $error("STATUS.init_done did not rise");
    endtask
  endclass

  // Host memory answering the audit master
  typedef struct {
    longint unsigned addr;
    int beats;
  } burst_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0]  strb;
    bit         last;
  } audit_beat_t;

  class ptr_dma_mem;
    virtual ptr_tb_audit_if vif;
    virtual ptr_tb_ctrl_if ctrl;
    bit [7:0] mem[longint unsigned];
    burst_t bursts[$];
    audit_beat_t early[$];
    int responses;
    int ready_percent;
    int beat_in_burst;
    int errors;
    longint records_beats;
    longint burst_count;

    // Data may come before its address when set, so wready is not held back by awready
    bit early_data;

    // Holds wready low, to keep a burst outstanding
    bit w_hold;

    // Ring window that every burst must stay inside, none when the size is 0
    longint unsigned ring_base;
    longint unsigned ring_size;

    function new(virtual ptr_tb_audit_if vif, virtual ptr_tb_ctrl_if ctrl);
      this.vif = vif;
      this.ctrl = ctrl;
      ready_percent = 100;
    endfunction

    function void fail(string text);
      errors++;
      $error("[audit memory] edge %0d: %s", ctrl.edge_count, text);
    endfunction

    function void check_burst(burst_t burst);
      longint unsigned last_byte = burst.addr + 64'(16 * burst.beats) - 1;
      if (burst.addr[3:0] != 0)
        fail($sformatf("burst address 0x%0h not 16-byte aligned", burst.addr));
      if (burst.addr[63:12] != last_byte[63:12])
        fail($sformatf(
             "burst at 0x%0h of %0d beats crosses a 4 KB boundary", burst.addr, burst.beats));
      if (ring_size != 0 && (burst.addr < ring_base || last_byte >= ring_base + ring_size))
        fail($sformatf("burst at 0x%0h of %0d beats leaves the ring", burst.addr, burst.beats));
    endfunction

    function void write_beat(audit_beat_t beat);
      longint unsigned addr = bursts[0].addr + 16 * beat_in_burst;
      for (int i = 0; i < 16; i++) if (beat.strb[i]) mem[addr+64'(i)] = beat.data[8*i+:8];
      records_beats++;
      beat_in_burst++;
      if ((beat_in_burst == bursts[0].beats) != beat.last) fail("wlast does not match awlen");
      if (beat_in_burst == bursts[0].beats) begin
        void'(bursts.pop_front());
        beat_in_burst = 0;
        responses++;
      end
    endfunction

    task run();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.bresp   <= 2'b00;
      forever begin
        @(posedge vif.clk);
        if (ctrl.rst_n !== 1'b1) begin
          bursts.delete();
          early.delete();
          burst_count = 0;
          responses = 0;
          beat_in_burst = 0;
        end else begin
          if (vif.bvalid === 1'b1 && vif.bready === 1'b1) responses--;
          if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
            burst_t burst;
            burst.addr  = vif.awaddr;
            burst.beats = int'(vif.awlen) + 1;
            if (vif.awburst != 2'b01 || vif.awsize != 3'd4) fail("burst not INCR of 16-byte beats");
            check_burst(burst);
            bursts.push_back(burst);
            burst_count++;
          end
          if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
            audit_beat_t beat;
            beat.data = vif.wdata;
            beat.strb = vif.wstrb;
            beat.last = vif.wlast === 1'b1;
            early.push_back(beat);
          end
          while (early.size() > 0 && bursts.size() > 0) write_beat(early.pop_front());
          if (early.size() > 0 && !early_data) fail("write data without a burst address");
        end
        #(DriveDelay);
        vif.awready = ($urandom_range(99) < ready_percent);
        vif.wready = (bursts.size() > 0 || early_data) && !w_hold &&
            ($urandom_range(99) < ready_percent);
        vif.bvalid = (responses > 0);
        vif.bresp = 2'b00;
      end
    endtask
  endclass

  // Host side of the audit ring: takes records from tail to head and matches each one with the
  // model's next record. A model record passed over is one that the gate dropped, so the drop
  // counter must equal the records passed over once the ring is quiet.
  class ptr_audit_ring;
    ptr_host host;
    ptr_dma_mem dma;
    ptr_model_pkg::ptr_model model;
    bit enabled;
    bit consume;
    longint unsigned base;
    int unsigned size;
    int unsigned tail;
    int matched;
    int passed_over;
    int errors;
    int model_resets;

    function new(ptr_host host, ptr_dma_mem dma);
      this.host = host;
      this.dma  = dma;
      consume   = 1'b1;
    endfunction

    function void fail(string text);
      errors++;
      $error("[audit ring] %s", text);
    endfunction

    function bit [7:0] ring_byte(int unsigned offset);
      longint unsigned addr = base + 64'((offset) % size);
      return dma.mem.exists(addr) ? dma.mem[addr] : 8'h00;
    endfunction

    static function int unsigned record_length(int unsigned count);
      return (count > 176) ? 64 : (count > 48) ? 48 : 32;
    endfunction

    // Follow the ring registers as the model holds them, so a test that programs the ring
    // itself is checked as well. A reset empties the ring and the model's records.
    function void follow_registers();
      if (model == null) return;
      if (model.reset_calls != model_resets) begin
        model_resets = model.reset_calls;
        enabled = 1'b0;
      end
      if (enabled || !model.reg_audit_control[0] || model.reg_audit_size < 256) return;
      enabled = 1'b1;
      base = {model.reg_audit_base_high, model.reg_audit_base_low[31:4], 4'h0};
      size = model.reg_audit_size;
      tail = model.reg_audit_tail;
      matched = 0;
      passed_over = 0;
      dma.ring_base = base;
      dma.ring_size = 64'(size);
    endfunction

    // Program and enable a ring with no traffic in flight
    task start(longint unsigned ring_base, int unsigned ring_size);
      host.write(RegAuditControl, 0);
      host.write(RegAuditBaseLow, ring_base[31:0]);
      host.write(RegAuditBaseHigh, ring_base[63:32]);
      host.write(RegAuditSize, ring_size);
      host.write(RegAuditTail, 0);
      model.exp_audit_q.delete();
      enabled = 1'b0;
      host.write(RegAuditControl, 1);
      follow_registers();
    endtask

    // Records the model dropped, or made with audit off, are passed over. The next one must be
    // the record seen, and a search keeps the rest aligned when it is not.
    function bit written_fate(int number);
      return model.audit.fate.exists(number) &&
          model.audit.fate[number] inside {ptr_model_pkg::ptr_model_audit::FatePending,
                                           ptr_model_pkg::ptr_model_audit::FateWritten,
                                           ptr_model_pkg::ptr_model_audit::FateComplete};
    endfunction

    function void pass_dropped();
      while (model.exp_audit_q.size() > 0 && !written_fate(model.exp_audit_q[0].number)) begin
        if (model.audit.fate.exists(model.exp_audit_q[0].number) &&
            model.audit.fate[model.exp_audit_q[0].number] ==
            ptr_model_pkg::ptr_model_audit::FateDropped)
          passed_over++;
        void'(model.exp_audit_q.pop_front());
      end
    endfunction

    function void check_record(bit [511:0] seen, int unsigned length, int unsigned offset);
      bit [511:0] mask;
      int found = -1;
      pass_dropped();
      for (int i = 0; i < model.exp_audit_q.size(); i++) begin
        bit [511:0] want = model.exp_audit_q[i].data;
        if (want[143:64] == seen[143:64] && want[191:160] == seen[191:160]) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("record at offset %0d matches no message: %h", offset, seen[255:0]));
        return;
      end
      if (found > 0) begin
        fail($sformatf("record at offset %0d is not the next one the model writes: %0d passed over",
                       offset, found));
        passed_over += found;
        repeat (found) void'(model.exp_audit_q.pop_front());
      end
      begin
        ptr_model_pkg::exp_audit_t want = model.exp_audit_q.pop_front();
        mask = '0;
        for (int b = 0; b < 8 * int'(length); b++) mask[b] = 1'b1;
        if (!want.time_known) mask[63:0] = '0;
        if (want.length != length) begin
          fail($sformatf(
               "record at offset %0d is %0d bytes, expected %0d", offset, length, want.length));
        end else if ((seen & mask) != (want.data & mask)) begin
          fail($sformatf(
               "record at offset %0d differs\n  seen     %h\n  expected %h",
               offset,
               seen & mask,
               want.data & mask
               ));
        end
        matched++;
      end
    endfunction

    // Take every record up to the head and hand the space back
    task take();
      bit [31:0] head;
      follow_registers();
      if (!enabled) return;
      host.read(RegAuditHead, head);
      if (head >= size || head[3:0] != 0) begin
        fail($sformatf("AUDIT_HEAD 0x%0h outside a ring of %0d bytes", head, size));
        return;
      end
      while (tail != head) begin
        bit [511:0] seen;
        int unsigned length;
        int unsigned used = (head - tail + size) % size;
        for (int b = 0; b < 32; b++) seen[8*b+:8] = ring_byte(tail + b);
        length = record_length(32'(seen[95:80]));
        if (length > used) begin
          fail($sformatf(
               "record at offset %0d of %0d bytes runs past the head at %0d", tail, length, head));
          break;
        end
        for (int b = 32; b < 64; b++)
        seen[8*b+:8] = (b < int'(length)) ? ring_byte(tail + b) : 8'h00;
        check_record(seen, length, tail);
        tail = (tail + length) % size;
      end
      if (consume) host.write(RegAuditTail, tail);
    endtask

    // With the ring quiet, every model record not found in it must be counted as dropped
    task final_check(int quiet = 64);
      bit [31:0] head;
      bit [31:0] drops;
      bit [31:0] seen_head = 32'hffff_ffff;
      int still = 0;
      follow_registers();
      if (!enabled) return;
      while (still < quiet) begin
        host.read(RegAuditHead, head);
        if (head == seen_head) still += 8;
        else still = 0;
        seen_head = head;
        repeat (8) @(posedge dma.vif.clk);
      end
      take();
      pass_dropped();
      if (model.exp_audit_q.size() != 0)
        fail($sformatf("%0d records that the model writes are not in the ring",
                       model.exp_audit_q.size()));
      host.read(RegAuditDrops, drops);
      if (drops != 32'(model.audit.drops))
        fail($sformatf("AUDIT_DROPS %0d, the model drops %0d", drops, model.audit.drops));
      $display("[audit ring] %0d records matched, %0d passed over, %0d dropped by the count of AUDIT_DROPS",
               matched, passed_over, drops);
      model.exp_audit_q.delete();
    endtask
  endclass

  // Time of day: 3 or 4 ns per cycle, 25 ns every 8 cycles
  class ptr_time_source;
    virtual ptr_tb_ctrl_if ctrl;
    longint unsigned now;
    int phase;

    // Value seen by the gate at each edge
    longint unsigned at_edge[longint];

    function new(virtual ptr_tb_ctrl_if ctrl);
      this.ctrl = ctrl;
      now = 64'd1_000_000_000;
    endfunction

    function void step(longint delta);
      now = now + delta;
    endfunction

    task run();
      ctrl.tod_ns <= now;
      forever begin
        longint unsigned sampled;
        @(posedge ctrl.clk);
        sampled = ctrl.tod_ns;
        #(DriveDelay);
        at_edge[ctrl.edge_count] = sampled;
        now += (phase == 7) ? 4 : 3;
        phase = (phase + 1) % 8;
        ctrl.tod_ns = now;
      end
    endtask
  endclass

  // Measured figures and the test's own checks
  typedef struct {
    word_t  header;
    longint first_edge;
    longint last_edge;
  } ingress_record_t;

  class ptr_env;
    virtual ptr_tb_ctrl_if ctrl;
    ptr_engine engine;
    ptr_stream_sink egress;
    ptr_stream_sink notices;
    ptr_exchange exchange;
    ptr_md_source md;
    ptr_host host;
    ptr_dma_mem dma;
    ptr_audit_ring audit;
    ptr_time_source clock;

    // Age counter of the build: unit of 2^md_unit_log2 cycles, saturation at md_stamp_limit
    int unsigned md_unit_log2;
    longint md_stamp_limit;

    ptr_model_pkg::ptr_model model;
    bit mode_of[int];
    int test_errors;
    int csr_errors;
    longint watchdog;

    // Latency and stall figures
    ingress_record_t open_records[$];
    ingress_record_t records[$];
    bit ingress_open;
    longint last_egress_edge;
    longint last_egress_ready_low;
    longint stall_cycles;
    longint stall_edges[$];
    longint ready_edges;
    int l_samples;
    int l_wrong;
    int m_samples;
    int m_wrong;
    longint l_min;
    longint l_max;
    longint m_min;
    longint m_max;
    bit egress_in_message;

    // Exposure invariant
    bit peek_unanswered;
    int exposure_checks;
    int exposure_account_limit;

    // Egress hold rule of ingress ready, for traffic in which nothing is dropped
    bit ready_rule;
    longint held_beats;
    int ready_rule_errors;
    int early_ready_low;

    // Ingress ready as sampled at each edge, while a test asks for it
    bit ready_log_on;
    bit ready_log[longint];

    function new(virtual ptr_tb_ctrl_if ctrl, virtual ptr_tb_stream_if ingress_vif,
                 virtual ptr_tb_stream_if egress_vif, virtual ptr_tb_stream_if notice_vif,
                 virtual ptr_tb_report_if report_vif, virtual ptr_tb_csr_if csr_vif,
                 virtual ptr_tb_audit_if audit_vif, virtual ptr_tb_md_if md_vif);
      this.ctrl = ctrl;
      engine = new(ingress_vif);
      egress = new(egress_vif, ctrl, 1'b1);
      notices = new(notice_vif, ctrl, 1'b0);
      exchange = new(report_vif, ctrl);
      md = new(md_vif, ctrl);
      md_unit_log2 = MdUnitLog2Default;
      md_stamp_limit = MdStampLimitDefault;
      host = new(csr_vif);
      dma = new(audit_vif, ctrl);
      audit = new(host, dma);
      clock = new(ctrl);
      watchdog = 200000;
      last_egress_edge = -1;
      last_egress_ready_low = -1;
      l_min = 1 << 40;
      m_min = 1 << 40;
      l_max = -1;
      m_max = -1;
    endfunction

    function void check(bit ok, string what);
      if (!ok) begin
        test_errors++;
        $error("check failed: %s", what);
      end
    endfunction

    function longint edge_now();
      return ctrl.edge_count;
    endfunction

    // Called by the testbench at every edge with the sampled ports
    function void sample (longint e, bit rst_n, bit ing_valid, bit ing_ready, data_t ing_data,
                          bit ing_last, bit egr_valid, bit egr_ready, data_t egr_data,
                          bit egr_last);
      if (!rst_n) begin
        ingress_open = 1'b0;
        egress_in_message = 1'b0;
        open_records.delete();
        records.delete();
        held_beats = 0;
        return;
      end
      if (ready_log_on) ready_log[e] = ing_ready;
      if (ready_rule && ready_edges > 0 && ing_ready && held_beats >= longint'(EgressDepth) - 32) begin
        ready_rule_errors++;
        test_errors++;
        $error("ingress ready high at edge %0d with %0d egress beats held", e, held_beats);
      end
      if (ready_rule && ready_edges > 0 && !ing_ready && held_beats < longint'(EgressDepth) - 32)
        early_ready_low++;
      if (ing_valid && ing_ready) held_beats++;
      if (egr_valid && egr_ready) held_beats--;
      if (ing_ready) ready_edges++;
      if (ing_valid && !ing_ready && ready_edges > 0) begin
        stall_cycles++;
        if (stall_edges.size() < 100000) stall_edges.push_back(e);
      end
      if (ing_valid && ing_ready) begin
        if (!ingress_open) begin
          ingress_record_t record;
          record.header = ing_data[WordBits-1:0];
          record.first_edge = e;
          record.last_edge = -1;
          open_records.push_back(record);
          ingress_open = 1'b1;
        end
        if (ing_last) begin
          ingress_record_t record = open_records.pop_back();
          record.last_edge = e;
          records.push_back(record);
          ingress_open = 1'b0;
        end
      end
      if (egr_valid && egr_ready) begin
        if (!egress_in_message) measure(e, egr_data[WordBits-1:0]);
        egress_in_message = !egr_last;
        last_egress_edge  = e;
      end
      if (!egr_ready) last_egress_ready_low = e;
    endfunction

    function void measure(longint e, word_t header);
      int found = -1;
      foreach (records[i]) begin
        if (same_message(records[i].header, header)) begin
          found = i;
          break;
        end
      end
      if (found < 0) return;
      begin
        ingress_record_t record = records[found];
        int unsigned account = 32'(header[79:64]);
        longint l = e - record.first_edge;
        longint m = e - record.last_edge;
        records.delete(found);
        if (header[95] || !mode_of.exists(account)) return;
        if (mode_of[account] == ModeNeutralize) begin
          if (last_egress_ready_low < record.first_edge &&
              last_egress_edge < record.first_edge + LatencyL) begin
            l_samples++;
            if (l < l_min) l_min = l;
            if (l > l_max) l_max = l;
            if (l != LatencyL) begin
              l_wrong++;
              $error("L measured %0d, expected %0d (first beat at edge %0d)", l, LatencyL,
                     record.first_edge);
            end
          end
        end else if (last_egress_ready_low < record.last_edge &&
                     last_egress_edge < record.last_edge + LatencyM &&
                     !egress_in_message) begin
          m_samples++;
          if (m < m_min) m_min = m;
          if (m > m_max) m_max = m;
          if (m != LatencyM) begin
            m_wrong++;
            $error("M measured %0d, expected %0d (last beat at edge %0d)", m, LatencyM,
                   record.last_edge);
          end
        end
      end
    endfunction

    function void report_figures();
      $display("measured L: %0d samples, min %0d, max %0d, %0d wrong", l_samples,
               (l_samples != 0) ? l_min : 0, (l_samples != 0) ? l_max : 0, l_wrong);
      $display("measured M: %0d samples, min %0d, max %0d, %0d wrong", m_samples,
               (m_samples != 0) ? m_min : 0, (m_samples != 0) ? m_max : 0, m_wrong);
      $display("ingress stall cycles after init: %0d", stall_cycles);
      if (ready_rule)
        $display(
            "ingress ready low at %0d edges with fewer than %0d egress beats held",
            early_ready_low,
            EgressDepth - 32
        );
      $display("messages sent %0d (%0d beats), egress kept %0d and aborted %0d, notices %0d",
               engine.sent.size(), engine.beats_accepted, egress.kept.size(),
               egress.aborted.size(), notices.kept.size());
    endfunction

    task set_kill_pin(bit value);
      @(posedge ctrl.clk);
      #(DriveDelay);
      ctrl.kill = value;
    endtask

    task cycles(int n);
      repeat (n) @(posedge ctrl.clk);
    endtask

    // Reset pulse, asserted between edges, released at an edge
    task reset(int hold = 4);
      @(posedge ctrl.clk);
      #(DriveDelay);
      repeat ($urandom_range(1, 9)) #(ResetStep);
      ctrl.rst_n = 1'b0;
      ctrl.rst_driven = 1'b1;
      $display("rst_ni asserted at %0t, after edge %0d", $time, ctrl.edge_count);

      // The engine and the exchange share the reset, so their valids drop with it
      engine.flush();
      engine.vif.tvalid = 1'b0;
      exchange.queue.delete();
      exchange.loaded = 1'b0;
      exchange.vif.tvalid = 1'b0;
      md.flush();
      md.vif.tvalid = 1'b0;
      repeat (hold) @(posedge ctrl.clk);
      #(ReleaseDelay);
      ctrl.rst_n  = 1'b1;
      ready_edges = 0;
    endtask

    task wait_init();
      host.wait_init(InitLimit + 200);
    endtask

    // Tick classes used by the tests
    //   0: below 300 any price, from 300 even prices
    //   1: below 1000 even prices, from 1000 multiples of 4
    //   2: every price a multiple of 8
    //   3: any price
    task default_tick_classes();
      host.set_tick_class(0, 300, 0, 1);
      host.set_tick_class(1, 1000, 1, 2);
      host.set_tick_class(2, 0, 3, 3);
      host.set_tick_class(3, 0, 0, 0);
    endtask

    task cfg_acct(int unsigned id, longint unsigned gross_limit, int unsigned long_limit,
                  int unsigned short_limit, bit mode, bit configured = 1);
      host.cfg_acct(id, gross_limit, long_limit, short_limit, mode, configured);
      mode_of[id] = mode;
    endtask

    // Reset, init, sessions, tick classes, instruments 0 to count-1 and accounts 0 to 3
    //   accounts 0 and 1 neutralize, 2 and 3 reject-message, limits far away
    task bring_up(int instruments = 16);
      reset();
      wait_init();
      host.enable_sessions((1 << SessionCount) - 1);
      default_tick_classes();
      for (int i = 0; i < instruments; i++) begin
        host.cfg_instr(i, 1000, 100, 1, 1000, 64'd1_000_000_000, 3, 1'b0);
      end
      for (int a = 0; a < 4; a++) begin
        cfg_acct(a, 64'd1 << 40, 32'h7fff_ffff, 32'h7fff_ffff,
                 (a >= 2) ? ModeReject : ModeNeutralize);
      end
      cycles(16);
    endtask

    task audit_ring(longint unsigned base, int unsigned size);
      audit.model = model;
      audit.start(base, size);
    endtask

    // Accounts and slot keys that the test's messages named
    function void touched_keys(ref bit accounts[int], ref bit keys[longint]);
      foreach (engine.sent[m]) begin
        ptr_msg msg = engine.sent[m];
        if (msg.account >= AccountCount || msg.flags[15]) continue;
        accounts[msg.account] = 1'b1;
        if (msg.msg_type != TypeMassQuote && msg.msg_type != TypeNewOrder &&
            msg.msg_type != TypeReplace)
          continue;
        foreach (msg.entries[j]) keys[64'({msg.account[15:0], msg.entries[j][31:0]})] = 1'b1;
      end
      foreach (model.slots[key]) begin
        if (accounts.exists(int'(key >> 32))) keys[key] = 1'b1;
      end
    endfunction

    // Exposure invariant at a quiet point: for every account the test touched, the peeked
    // headroom is the gross limit less the peeked exposure of its slots, and both are the model's.
    // Peeking every slot of a large test would take millions of cycles, so such a test names a
    // bound on the accounts checked and the log says how many were left out.
    task check_exposure(int account_limit = 0);
      bit accounts[int];
      bit keys[longint];
      int waited = 0;
      int checked = 0;
      int left_out = 0;
      int peeks = 0;
      if (peek_unanswered) begin
        test_errors++;
        $error("exposure invariant not checked: the block does not answer peeks");
        return;
      end
      while (!(engine.idle() && exchange.idle() && model.exposure_quiet(ctrl.edge_count)) &&
             waited < 20000) begin
        @(posedge ctrl.clk);
        waited++;
      end
      if (!model.exposure_quiet(ctrl.edge_count)) begin
        test_errors++;
        $error("exposure invariant not checked: no quiet point within %0d cycles", waited);
        return;
      end
      touched_keys(accounts, keys);
      if (watchdog < edge_now() + 100 * keys.size() + 20000)
        watchdog = edge_now() + 100 * keys.size() + 20000;
      foreach (accounts[account]) begin
        longint unsigned gross = 0;
        longint unsigned exposure = 0;
        longint headroom = 0;
        bit first = 1'b1;
        if (account_limit > 0 && checked >= account_limit) begin
          left_out++;
          continue;
        end
        checked++;
        if (model.accounts.exists(account)) gross = model.accounts[account].gross_limit;
        foreach (keys[key]) begin
          peek_t result;
          if (int'(key >> 32) != account) continue;
          host.peek(account, 32'(key), result, keys.size() <= FullPeekLimit);
          peeks++;
          if (!result.answered) begin
            peek_unanswered = 1'b1;
            test_errors++;
            $error("exposure invariant failed: the block does not answer peeks");
            return;
          end
          if (result.found) exposure += result.notional + result.open_notional;
          if (!first && result.headroom != headroom) begin
            test_errors++;
            $error("account %0d headroom %0d, then %0d with nothing in flight", account, headroom,
                   result.headroom);
          end
          headroom = result.headroom;
          first = 1'b0;
        end
        if (first) begin
          peek_t result;
          host.peek(account, 0, result, 1'b0);
          headroom = result.headroom;
          if (!result.answered) begin
            peek_unanswered = 1'b1;
            test_errors++;
            $error("exposure invariant failed: the block does not answer peeks");
            return;
          end
        end
        if (headroom != longint'(gross - exposure)) begin
          test_errors++;
          $error("account %0d: headroom %0d, but gross limit %0d less slot exposure %0d is %0d",
                 account, headroom, gross, exposure, longint'(gross - exposure));
        end
        if (headroom != model.headroom(account) || longint'(exposure) != model.exposure(account))
        begin
          test_errors++;
          $error("account %0d: headroom %0d and exposure %0d, the model has %0d and %0d", account,
                 headroom, exposure, model.headroom(account), model.exposure(account));
        end
      end
      exposure_checks++;
      $display("exposure invariant held over %0d accounts (%0d peeks)%s", checked, peeks,
               (left_out > 0) ? $sformatf(", %0d accounts left out by the test's bound", left_out)
                              : "");
    endtask

    // Open register reads wait for the events they may count, as a read judged late does
    task wait_reads(int limit = 2000);
      int waited = 0;
      while (model.reads_open() && waited < limit) begin
        @(posedge ctrl.clk);
        waited++;
      end
    endtask

    // Wait for the engine to finish and the outputs to go quiet
    task drain(int quiet = 64);
      int still = 0;
      engine.wait_idle();
      while (still < quiet) begin
        longint seen = egress.beats + notices.beats;
        @(posedge ctrl.clk);
        if (egress.beats + notices.beats == seen) still++;
        else still = 0;
      end
      audit.model = model;
      audit.final_check();
      test_errors += audit.errors;
      audit.errors = 0;
    endtask
  endclass

endpackage

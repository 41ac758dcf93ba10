// Framer unit testbench
module ptr_ing_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned InitCycles = 24;
  localparam int unsigned CycleLimit = 4_000_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned IndexModulus = 1 << BeatIndexWidth;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic                 last;
  } stream_beat_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                       ing_tvalid;
  logic                       ing_tready;
  logic    [   DataWidth-1:0] ing_tdata;
  logic    [   KeepWidth-1:0] ing_tkeep;
  logic                       ing_tlast;
  logic    [   TimeWidth-1:0] tod_ns;
  logic                       init_done;
  logic                       hold;
  logic                       egress_part;
  int unsigned                seen_inject_blocked = 0;
  logic    [SessionCount-1:0] session_enable;
  logic    [SessionCount-1:0] seq_resync;
  logic                       update_valid;
  update_t                    update;
  logic                       update_pop;
  logic                       ref_update_ready;
  logic                       acct_update_ready;
  logic                       inject_valid;
  logic    [             7:0] inject_session;
  logic    [            15:0] inject_account;
  logic                       inject_ready;
  logic                       abort;
  logic                       kill_open;
  beat_t                      beat_s1;
  update_t                    update_s1;
  logic                       stat_frame_error;
  logic                       stat_stall;

  ptr_ing u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .rst_pin_ni               (rst_n),
      .ing_tvalid_i             (ing_tvalid),
      .ing_tready_o             (ing_tready),
      .ing_tdata_i              (ing_tdata),
      .ing_tkeep_i              (ing_tkeep),
      .ing_tlast_i              (ing_tlast),
      .tod_ns_i                 (tod_ns),
      .top_ing_init_done_i      (init_done),
      .top_ing_hold_i           (hold),
      .dec_ing_egress_full_i    (hold && egress_part),
      .csr_ing_session_enable_i (session_enable),
      .csr_ing_seq_resync_i     (seq_resync),
      .csr_ing_update_valid_i   (update_valid),
      .csr_ing_update_i         (update),
      .ing_csr_update_pop_o     (update_pop),
      .ref_ing_update_ready_i   (ref_update_ready),
      .acct_ing_update_ready_i  (acct_update_ready),
      .kill_ing_inject_valid_i  (inject_valid),
      .kill_ing_inject_session_i(inject_session),
      .kill_ing_inject_account_i(inject_account),
      .ing_kill_inject_ready_o  (inject_ready),
      .kill_ing_abort_i         (abort),
      .ing_kill_open_o          (kill_open),
      .ing_beat_s1_o            (beat_s1),
      .ing_update_s1_o          (update_s1),
      .ing_stat_frame_error_o   (stat_frame_error),
      .ing_stat_stall_o         (stat_stall)
  );

  // Run control
  int unsigned message_total = 3000;
  int unsigned messages_made = 0;
  int unsigned error_count = 0;
  int unsigned cycle = 0;

  // Coverage of the rules the test must reach
  int unsigned seen_reason[reason_e];
  int unsigned seen_header_frame_error = 0;
  int unsigned seen_body_frame_error = 0;
  int unsigned seen_short = 0;
  int unsigned seen_long = 0;
  int unsigned seen_bad_keep = 0;
  int unsigned seen_discard = 0;
  int unsigned seen_inject = 0;
  int unsigned seen_abort_beat = 0;
  int unsigned seen_abort_entries = 0;
  int unsigned seen_abort_empty = 0;
  int unsigned seen_pop = 0;
  int unsigned seen_pop_with_first = 0;
  int unsigned seen_seq_gap = 0;
  int unsigned seen_seq_duplicate = 0;
  int unsigned seen_resync_first = 0;
  int unsigned seen_stall = 0;
  int unsigned seen_max_quote = 0;

  function automatic void fail(string what);
    error_count++;
    $error("cycle %0d: %s", cycle, what);
    if (error_count >= ErrorLimit) begin
      $fatal(1, "too many mismatches");
    end
  endfunction

  // Stimulus: message generator
  stream_beat_t beat_queue[$];
  logic [31:0] sender_seq[SessionCount];

  function automatic logic [KeepWidth-1:0] lanes_keep(int unsigned lanes);
    logic [KeepWidth-1:0] keep;
    keep = '0;
    for (int unsigned i = 0; i < lanes * LaneBytes; i++) begin
      keep[i] = 1'b1;
    end
    return keep;
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int unsigned i = 0; i < DataWidth / 32; i++) begin
      data[i*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic bit count_allowed(logic [7:0] msg_type, logic [15:0] count);
    case (msg_type)
      8'd1, 8'd3: return count == 16'd1;
      8'd2, 8'd5: return count == 16'd0;
      8'd4: return count >= 16'd1 && count <= 16'd256;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void make_message();
    msg_header_t header;
    int unsigned pick;
    int unsigned beats;
    int unsigned last_lanes;
    int unsigned positions;
    int unsigned error_kind;
    int unsigned session;
    stream_beat_t message[$];

    header.account = 16'($urandom);
    header.flags = 16'($urandom);
    header.client_id = $urandom;

    // Type and count
    pick = $urandom_range(99);
    if (pick < 8) begin
      header.msg_type = ($urandom_range(1) == 0) ? 8'd0 : 8'($urandom_range(255, 6));
      header.count = 16'($urandom_range(3));
    end else begin
      pick = $urandom_range(99);
      if (pick < 20) header.msg_type = 8'd1;
      else if (pick < 35) header.msg_type = 8'd2;
      else if (pick < 50) header.msg_type = 8'd3;
      else if (pick < 85) header.msg_type = 8'd4;
      else header.msg_type = 8'd5;
      case (header.msg_type)
        8'd1, 8'd3: header.count = 16'd1;
        8'd2, 8'd5: header.count = 16'd0;
        default: begin
          pick = $urandom_range(99);
          if (pick < 50) header.count = 16'($urandom_range(8, 1));
          else if (pick < 80) header.count = 16'($urandom_range(64, 9));
          else if (pick < 90) header.count = 16'($urandom_range(256, 65));
          else header.count = 16'd256;
        end
      endcase
      if ($urandom_range(99) < 8) begin
        do begin header.count = ($urandom_range(1) == 0) ? 16'($urandom_range(300)) : 16'($urandom);
            end while (count_allowed(header.msg_type, header.count));
      end
    end

    // Session and sequence
    if ($urandom_range(99) < 92) begin
      session = $urandom_range(SessionCount - 1);
      header.session = 8'(session);
      pick = $urandom_range(99);
      if (pick < 80) begin
        header.seq_num = sender_seq[session];
        sender_seq[session] = sender_seq[session] + 1;
      end else if (pick < 88) begin
        header.seq_num = sender_seq[session] + 32'($urandom_range(5, 1));
        sender_seq[session] = header.seq_num + 1;
      end else if (pick < 96) begin
        header.seq_num = sender_seq[session] - 32'($urandom_range(5, 1));
      end else begin
        header.seq_num = $urandom;
        sender_seq[session] = header.seq_num + 1;
      end
    end else begin
      header.session = 8'($urandom_range(255, SessionCount));
      header.seq_num = $urandom;
    end

    // Beats as the header asks for them
    if (count_allowed(header.msg_type, header.count)) begin
      positions = int'(header.count) + 1;
      beats = (positions + LaneCount - 1) / LaneCount;
      last_lanes = positions - (beats - 1) * LaneCount;
    end else begin
      beats = $urandom_range(4, 1);
      last_lanes = $urandom_range(LaneCount, 1);
    end
    for (int unsigned b = 0; b < beats; b++) begin
      stream_beat_t beat;
      beat.data = random_data();
      beat.keep = (b == beats - 1) ? lanes_keep(last_lanes) : '1;
      beat.last = (b == beats - 1);
      message.push_back(beat);
    end
    message[0].data[LaneWidth-1:0] = header;

    // Framing errors
    error_kind = count_allowed(header.msg_type, header.count) ? $urandom_range(99) : 99;
    if (error_kind < 8 && beats > 1) begin
      int unsigned cut;
      cut = $urandom_range(beats - 2);
      while (message.size() > cut + 1) begin
        void'(message.pop_back());
      end
      message[cut].last = 1'b1;
    end else if (error_kind >= 8 && error_kind < 16) begin
      int unsigned extra;
      extra = $urandom_range(3, 1);
      message[beats-1].last = 1'b0;
      for (int unsigned e = 0; e < extra; e++) begin
        stream_beat_t beat;
        beat.data = random_data();
        beat.keep = KeepWidth'({$urandom, $urandom});
        beat.last = (e == extra - 1);
        message.push_back(beat);
      end
    end else if (error_kind >= 16 && error_kind < 25) begin
      int unsigned bad;
      logic [KeepWidth-1:0] keep;
      bad  = $urandom_range(beats - 1);
      keep = message[bad].keep;
      if ($urandom_range(1) == 0) begin
        keep[$urandom_range(KeepWidth-1)] ^= 1'b1;
      end else begin
        do begin
          keep = lanes_keep($urandom_range(LaneCount));
        end while (keep == message[bad].keep);
      end
      message[bad].keep = keep;
    end

    foreach (message[i]) begin
      beat_queue.push_back(message[i]);
    end
    messages_made++;
  endfunction

  // Stimulus: drivers, all inputs change on the falling edge
  bit          accepted;
  bit          inject_taken;
  update_t     update_queue [$];
  int unsigned idle_cycles;

  function automatic update_t random_update();
    update_t item;
    item.kind  = update_kind_e'($urandom_range(3, 1));
    item.index = 16'($urandom);
    for (int unsigned i = 0; i < 8; i++) begin
      item.data[i] = $urandom;
    end
    return item;
  endfunction

  initial begin
    ing_tvalid = 1'b0;
    ing_tdata = '0;
    ing_tkeep = '0;
    ing_tlast = 1'b0;
    tod_ns = 64'd1_000_000;
    init_done = 1'b0;
    hold = 1'b0;
    egress_part = 1'b0;
    session_enable = '1;
    seq_resync = '0;
    update_valid = 1'b0;
    update = '0;
    ref_update_ready = 1'b0;
    acct_update_ready = 1'b0;
    inject_valid = 1'b0;
    inject_session = '0;
    inject_account = '0;
    abort = 1'b0;
    idle_cycles = 0;
    for (int unsigned s = 0; s < SessionCount; s++) begin
      sender_seq[s] = $urandom;
    end
    if ($value$plusargs("messages=%d", message_total)) begin
      $display("messages: %0d", message_total);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      tod_ns <= tod_ns + 64'($urandom_range(7, 1));
      init_done <= cycle >= InitCycles;

      // Ingress
      if (accepted || !ing_tvalid) begin
        ing_tvalid <= 1'b0;
        if (idle_cycles > 0) begin
          idle_cycles--;
        end else if ($urandom_range(99) < 75) begin
          if (beat_queue.size() == 0 && messages_made < message_total) begin
            make_message();
            if ($urandom_range(99) < 5) begin
              idle_cycles = $urandom_range(12, 1);
            end
          end
          if (beat_queue.size() != 0) begin
            stream_beat_t beat;
            beat = beat_queue.pop_front();
            ing_tvalid <= 1'b1;
            ing_tdata  <= beat.data;
            ing_tkeep  <= beat.keep;
            ing_tlast  <= beat.last;
          end
        end
      end

      // Credits from later units
      if (hold) begin
        hold <= $urandom_range(99) < 60;
      end else begin
        hold <= $urandom_range(99) < 4;
      end
      // The egress part of the hold also keeps mass cancels out
      egress_part <= $urandom_range(99) < 50;

      // Session registers
      seq_resync <= '0;
      if ($urandom_range(999) < 8) begin
        seq_resync <= SessionCount'($urandom);
      end
      if ($urandom_range(999) < 3) begin
        session_enable <= SessionCount'($urandom) | SessionCount'($urandom);
      end

      // Update queue
      if (update_queue.size() < 4 && $urandom_range(99) < 3) begin
        update_queue.push_back(random_update());
      end
      update_valid <= update_queue.size() != 0 && $urandom_range(99) < 85;
      if (update_queue.size() != 0) begin
        update <= update_queue[0];
      end else begin
        update <= random_update();
      end
      ref_update_ready  <= $urandom_range(99) < 85;
      acct_update_ready <= $urandom_range(99) < 85;

      // Kill unit
      if (inject_taken || !inject_valid) begin
        if (inject_taken && $urandom_range(99) < 60) begin
          inject_valid   <= 1'b1;
          inject_session <= 8'($urandom_range(SessionCount - 1));
          inject_account <= ($urandom_range(1) == 0) ? 16'hffff : 16'($urandom);
        end else begin
          inject_valid   <= $urandom_range(999) < 4;
          inject_session <= 8'($urandom_range(SessionCount - 1));
          inject_account <= 16'($urandom);
        end
      end
      abort <= (kill_open && $urandom_range(999) < 15) || $urandom_range(999) < 2;
    end
  end

  // Reference model of the framing rules
  bit                            model_open;
  bit                            model_ended;
  int unsigned                   model_index;
  int unsigned                   model_beats;
  int unsigned                   model_last_lanes;
  int unsigned                   model_count;
  reason_e                       model_reason;
  msg_ctx_t                      model_ctx;
  logic        [MsgTagWidth-1:0] model_tag;
  bit                            model_known         [SessionCount];
  logic        [           31:0] model_expected      [SessionCount];

  bit                            expect_ready;
  bit                            expect_inject_ready;
  bit                            expect_kill_open;
  bit                            expect_stall;
  bit                            expect_frame_stat;
  beat_t                         expect_beat;
  update_t                       expect_update;

  function automatic void model_reset();
    model_open  = 1'b0;
    model_ended = 1'b0;
    model_index = 0;
    model_tag   = '0;
    for (int unsigned s = 0; s < SessionCount; s++) begin
      model_known[s] = 1'b0;
    end
    expect_ready = 1'b0;
    expect_inject_ready = 1'b0;
    expect_kill_open = 1'b0;
    expect_stall = 1'b0;
    expect_frame_stat = 1'b0;
    expect_beat = '0;
    expect_update = '0;
  endfunction

  function automatic void compare_beat(beat_t got, beat_t want);
    if (got.valid !== want.valid) begin
      fail($sformatf("beat valid %0b, expected %0b", got.valid, want.valid));
      return;
    end
    if (!want.valid) return;
    if (got.first !== want.first) fail($sformatf("first %0b, expected %0b", got.first, want.first));
    if (got.last !== want.last) fail($sformatf("last %0b, expected %0b", got.last, want.last));
    if (got.inject !== want.inject) begin
      fail($sformatf("inject %0b, expected %0b", got.inject, want.inject));
    end
    if (got.discard !== want.discard) begin
      fail($sformatf("discard %0b, expected %0b", got.discard, want.discard));
    end
    if (got.frame_error !== want.frame_error) begin
      fail($sformatf("frame_error %0b, expected %0b", got.frame_error, want.frame_error));
    end
    if (got.msg_reason !== want.msg_reason) begin
      fail($sformatf("msg_reason %s, expected %s", got.msg_reason.name(), want.msg_reason.name()));
    end
    if (got.index !== want.index) fail($sformatf("index %0d, expected %0d", got.index, want.index));
    if (got.msg !== want.msg) begin
      fail($sformatf("msg context %h, expected %h", got.msg, want.msg));
    end
    if (got.entry_valid !== want.entry_valid) begin
      fail($sformatf("entry_valid %b, expected %b", got.entry_valid, want.entry_valid));
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (want.entry_valid[lane] && got.entry_index[lane] !== want.entry_index[lane]) begin
        fail($sformatf(
             "lane %0d entry_index %0d, expected %0d",
             lane,
             got.entry_index[lane],
             want.entry_index[lane]
             ));
      end
    end
    if (got.keep !== want.keep) fail($sformatf("keep %h, expected %h", got.keep, want.keep));
    if (got.data !== want.data) fail("data differs from the received beat");
  endfunction

  // Entries of one beat by position
  function automatic void fill_entries(ref beat_t beat, input int unsigned beat_index,
                                       input int unsigned count);
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      int unsigned position;
      position = beat_index * LaneCount + lane;
      beat.entry_valid[lane] = position >= 1 && position <= count;
      beat.entry_index[lane] = EntryIndexWidth'(position - 1);
    end
  endfunction

  function automatic void model_step();
    bit          accept;
    bit          inject_fire;
    bit          abort_take;
    bit          pop;
    bit          check_error;
    beat_t       next_beat;
    msg_header_t header;

    accept = ing_tvalid && expect_ready;
    inject_fire = inject_valid && expect_inject_ready;
    abort_take = abort && model_open && !model_ended && !(accept && ing_tlast);
    pop = expect_ready && !model_open && update_valid && ref_update_ready && acct_update_ready;
    check_error = 1'b0;
    next_beat = '0;

    if (ing_tvalid && !expect_ready) seen_stall++;

    // Marker
    if (update_pop !== pop) fail($sformatf("update pop %0b, expected %0b", update_pop, pop));
    expect_update = '0;
    expect_update.kind = UpdNone;
    if (pop) begin
      expect_update = update;
      seen_pop++;
      if (accept) seen_pop_with_first++;
      void'(update_queue.pop_front());
    end

    if (inject_fire) begin
      header = '0;
      header.msg_type = 8'd5;
      header.session = inject_session;
      header.account = inject_account;
      header.flags = 16'h8000;
      next_beat.valid = 1'b1;
      next_beat.first = 1'b1;
      next_beat.last = 1'b1;
      next_beat.inject = 1'b1;
      next_beat.msg_reason = RsnNone;
      next_beat.msg.tag = model_tag;
      next_beat.msg.sof_time = tod_ns;
      next_beat.msg.header = header;
      next_beat.keep = lanes_keep(1);
      next_beat.data = '0;
      next_beat.data[LaneWidth-1:0] = header;
      model_tag++;
      seen_inject++;
    end else if (accept && !model_open) begin
      bit          type_ok;
      bit          count_ok;
      bit          session_ok;
      bit          sequence_ok;
      bit          header_error;
      int unsigned positions;
      int unsigned session;

      header = ing_tdata[LaneWidth-1:0];
      type_ok = header.msg_type >= 8'd1 && header.msg_type <= 8'd5;
      count_ok = count_allowed(header.msg_type, header.count);
      positions = int'(header.count) + 1;
      model_count = header.count;
      model_beats = (positions + LaneCount - 1) / LaneCount;
      model_last_lanes = positions - (model_beats - 1) * LaneCount;
      if (type_ok && count_ok) begin
        check_error = (ing_tlast != (model_beats == 1))
            || (ing_tkeep != ((model_beats == 1) ? lanes_keep(model_last_lanes) : '1));
      end
      session = header.session;
      session_ok = session < SessionCount && session_enable[session];

      sequence_ok = 1'b1;
      if (type_ok && session_ok) begin
        if (!model_known[session]) begin
          model_known[session] = 1'b1;
          model_expected[session] = header.seq_num + 1;
        end else begin
          int signed difference;
          difference = signed'(header.seq_num - model_expected[session]);
          if (difference == 0) begin
            model_expected[session] = model_expected[session] + 1;
          end else if (difference > 0) begin
            sequence_ok = 1'b0;
            model_expected[session] = header.seq_num + 1;
            seen_seq_gap++;
          end else begin
            sequence_ok = 1'b0;
            seen_seq_duplicate++;
          end
        end
      end

      if (!type_ok) model_reason = RsnType;
      else if (!count_ok || check_error) model_reason = RsnLength;
      else if (!session_ok) model_reason = RsnSession;
      else if (!sequence_ok) model_reason = RsnSequence;
      else model_reason = RsnNone;
      seen_reason[model_reason]++;

      model_ctx.tag = model_tag;
      model_ctx.sof_time = tod_ns;
      model_ctx.header = header;
      model_tag++;

      next_beat.valid = 1'b1;
      next_beat.first = 1'b1;
      next_beat.last = ing_tlast;
      next_beat.frame_error = check_error;
      next_beat.msg_reason = model_reason;
      next_beat.msg = model_ctx;
      if (type_ok && count_ok && !check_error) begin
        fill_entries(next_beat, 0, model_count);
      end
      next_beat.keep = ing_tkeep;
      next_beat.data = ing_tdata;
      if (model_count == 256 && header.msg_type == 8'd4 && !check_error) seen_max_quote++;

      header_error = !type_ok || !count_ok || check_error;
      if (check_error) begin
        seen_header_frame_error++;
        if (ing_tlast && model_beats > 1) seen_short++;
        else if (!ing_tlast && model_beats == 1) seen_long++;
        else seen_bad_keep++;
      end
      model_open  = !ing_tlast;
      model_ended = model_open && header_error;
      model_index = 1;
    end else if (accept) begin
      next_beat.valid = 1'b1;
      next_beat.last = ing_tlast;
      next_beat.msg_reason = model_reason;
      next_beat.index = BeatIndexWidth'(model_index % IndexModulus);
      next_beat.msg = model_ctx;
      next_beat.keep = ing_tkeep;
      next_beat.data = ing_tdata;
      if (model_ended) begin
        next_beat.discard = 1'b1;
        seen_discard++;
      end else begin
        bit is_last;
        is_last = model_index == model_beats - 1;
        check_error = (ing_tlast != is_last) ||
            (ing_tkeep != (is_last ? lanes_keep(model_last_lanes) : '1));
        next_beat.frame_error = check_error || abort_take;
        if (abort_take && !check_error && model_reason == RsnNone) begin
          next_beat.msg_reason = RsnKill;
        end
        // A kill abort keeps the entries of the beat that reveals it, a framing error does not
        if (!check_error) begin
          fill_entries(next_beat, model_index, model_count);
        end
        if (check_error) begin
          seen_body_frame_error++;
          if (ing_tlast && !is_last) seen_short++;
          else if (!ing_tlast && is_last) seen_long++;
          else seen_bad_keep++;
        end
        if (abort_take) seen_abort_beat++;
        if (abort_take && next_beat.entry_valid != '0) seen_abort_entries++;
        model_ended = !ing_tlast && next_beat.frame_error;
      end
      model_open = !ing_tlast;
      if (!model_open) model_ended = 1'b0;
      model_index++;
    end else if (abort_take) begin
      next_beat.valid = 1'b1;
      next_beat.frame_error = 1'b1;
      next_beat.msg_reason = (model_reason == RsnNone) ? RsnKill : model_reason;
      next_beat.index = BeatIndexWidth'(model_index % IndexModulus);
      next_beat.msg = model_ctx;
      model_ended = 1'b1;
      seen_abort_empty++;
    end

    // A resync at the same edge as a header leaves the session unknown
    for (int unsigned s = 0; s < SessionCount; s++) begin
      if (seq_resync[s]) begin
        if (accept && next_beat.first && int'(next_beat.msg.header.session) == s) begin
          seen_resync_first++;
        end
        model_known[s] = 1'b0;
      end
    end

    // Next cycle
    expect_beat = next_beat;
    expect_stall = ing_tvalid && !expect_ready;
    expect_frame_stat = check_error;
    expect_inject_ready = init_done && inject_valid && !(hold && egress_part)
        && (!model_open || model_ended);
    if (init_done && inject_valid && hold && egress_part) seen_inject_blocked++;
    expect_ready = init_done && !hold && !expect_inject_ready;
    expect_kill_open = model_open && !model_ended;
  endfunction

  // Checks at each rising edge, then the model step
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      cycle++;
      if (ing_tready !== expect_ready) begin
        fail($sformatf("tready %0b, expected %0b", ing_tready, expect_ready));
      end
      if (inject_ready !== expect_inject_ready) begin
        fail($sformatf("inject ready %0b, expected %0b", inject_ready, expect_inject_ready));
      end
      if (kill_open !== expect_kill_open) begin
        fail($sformatf("kill open %0b, expected %0b", kill_open, expect_kill_open));
      end
      if (stat_stall !== expect_stall) begin
        fail($sformatf("stall pulse %0b, expected %0b", stat_stall, expect_stall));
      end
      if (stat_frame_error !== expect_frame_stat) begin
        fail($sformatf("frame error pulse %0b, expected %0b", stat_frame_error, expect_frame_stat));
      end
      if (update_s1.kind !== expect_update.kind
          || (expect_update.kind != UpdNone && update_s1 !== expect_update)) begin
        fail($sformatf("update %h, expected %h", update_s1, expect_update));
      end
      compare_beat(beat_s1, expect_beat);

      accepted = ing_tvalid && ing_tready;
      inject_taken = inject_valid && inject_ready;
      model_step();
    end
  end

  // End of test
  initial begin
    wait (rst_n);
    while (messages_made < message_total || beat_queue.size() != 0 || ing_tvalid) begin
      @(posedge clk);
      if (cycle >= CycleLimit) begin
        $fatal(1, "time-out after %0d cycles", cycle);
      end
    end
    repeat (8) @(posedge clk);

    $display("reasons: none %0d type %0d length %0d session %0d sequence %0d",
             seen_reason[RsnNone], seen_reason[RsnType], seen_reason[RsnLength],
             seen_reason[RsnSession], seen_reason[RsnSequence]);
    $display("framing: header %0d body %0d short %0d long %0d keep %0d discard beats %0d",
             seen_header_frame_error, seen_body_frame_error, seen_short, seen_long, seen_bad_keep,
             seen_discard);
    $display("sequence: gap %0d duplicate %0d resync at header %0d", seen_seq_gap,
             seen_seq_duplicate, seen_resync_first);
    $display("kill: injected %0d abort on beat %0d with entries %0d abort alone %0d", seen_inject,
             seen_abort_beat, seen_abort_entries, seen_abort_empty);
    $display("markers: %0d, with a first beat %0d, stall cycles %0d, full quotes %0d", seen_pop,
             seen_pop_with_first, seen_stall, seen_max_quote);

    if (seen_reason[RsnNone] == 0 || seen_reason[RsnType] == 0 || seen_reason[RsnLength] == 0
        || seen_reason[RsnSession] == 0 || seen_reason[RsnSequence] == 0) begin
      fail("a message reason was never produced");
    end
    if (seen_header_frame_error == 0 || seen_body_frame_error == 0 || seen_short == 0
        || seen_long == 0 || seen_bad_keep == 0 || seen_discard == 0) begin
      fail("a framing error case was never produced");
    end
    if (seen_seq_gap == 0 || seen_seq_duplicate == 0) begin
      fail("a sequence case was never produced");
    end
    if (seen_inject == 0 || seen_abort_beat == 0 || seen_abort_entries == 0 || seen_abort_empty == 0
        || seen_inject_blocked == 0) begin
      fail("a kill case was never produced");
    end
    if (seen_pop == 0 || seen_pop_with_first == 0 || seen_stall == 0) begin
      fail("a marker or stall case was never produced");
    end

    if (error_count != 0) begin
      $fatal(1, "FAIL: %0d mismatches", error_count);
    end
    $display("%0d messages in %0d cycles", messages_made, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

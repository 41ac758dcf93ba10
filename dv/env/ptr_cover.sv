// Functional cover points of the test plan, sampled at the ports of the gate

// Covergroup members are sampled through sample() calls, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
module ptr_cover
  import ptr_cfg_pkg::*;
  import ptr_env_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 ing_tvalid_i,
    input logic                 ing_tready_o,
    input logic [DataWidth-1:0] ing_tdata_i,
    input logic                 ing_tlast_i,

    input logic egr_tvalid_o,
    input logic egr_tready_i,
    input logic egr_tlast_o,
    input logic egr_tuser_o,

    input logic                 rpt_tvalid_i,
    input logic                 rpt_tready_o,
    input logic [DataWidth-1:0] rpt_tdata_i,
    input logic [KeepWidth-1:0] rpt_tkeep_i,
    input logic                 rpt_tlast_i,

    input logic                 ntc_tvalid_o,
    input logic                 ntc_tready_i,
    input logic [DataWidth-1:0] ntc_tdata_o,
    input logic [KeepWidth-1:0] ntc_tkeep_o,
    input logic                 ntc_tlast_o,

    input logic        csr_awvalid_i,
    input logic        csr_awready_o,
    input logic [11:0] csr_awaddr_i,
    input logic        csr_wvalid_i,
    input logic        csr_wready_o,
    input logic [31:0] csr_wdata_i,
    input logic        csr_bvalid_o,
    input logic        csr_bready_i,
    input logic [ 1:0] csr_bresp_o,
    input logic        csr_arvalid_i,
    input logic        csr_arready_o,
    input logic [11:0] csr_araddr_i,
    input logic        csr_rvalid_o,
    input logic        csr_rready_i,
    input logic [31:0] csr_rdata_o,
    input logic [ 1:0] csr_rresp_o,

    input logic       aud_awvalid_o,
    input logic       aud_awready_i,
    input logic [7:0] aud_awlen_o,
    input logic       aud_wvalid_o,
    input logic       aud_wready_i,
    input logic       aud_bvalid_i,
    input logic       aud_bready_o,

    input logic        md_tvalid_i,
    input logic        md_tready_o,
    input logic [63:0] md_tdata_i,

    input logic [63:0] tod_ns_i,
    input logic        kill_i
);

  localparam int unsigned FlagNeutralized = 1;
  localparam int unsigned FlagDropped = 2;
  localparam int unsigned FlagAborted = 4;
  localparam int unsigned KindQuote = 0;
  localparam longint OneMillisecond = 1_000_000;

  // Notices
  covergroup cg_notice with function sample (
      int unsigned msg_type, int unsigned reason, int unsigned flags
  );
    cp_type: coverpoint msg_type {
      bins new_order = {TypeNewOrder};
      bins cancel = {TypeCancel};
      bins replace = {TypeReplace};
      bins mass_quote = {TypeMassQuote};
      bins mass_cancel = {TypeMassCancel};
      bins unknown = {0, [6 : 255]};
    }
    cp_reason: coverpoint reason {
      bins entries_only = {ReasonNone};
      bins type_ = {ReasonType};
      bins length = {ReasonLength};
      bins session = {ReasonSession};
      bins sequence_ = {ReasonSequence};
      bins account = {ReasonAccount};
      bins kill = {ReasonKill};
      bins throttle = {ReasonThrottle};
      bins fence = {ReasonFence};
      bins duplicate = {ReasonDuplicate};
      bins unknown_id = {ReasonUnknownId};
      bins entry = {ReasonEntry};
    }
    cp_flags: coverpoint flags {
      bins neutralized = {FlagNeutralized};
      bins dropped = {FlagDropped};
      bins aborted = {FlagAborted};
    }
  endgroup

  // Rejected mass-quote entries by reason and by the verdict of the mode
  covergroup cg_quote_entry with function sample (int unsigned reason, bit dropped);
    cp_reason: coverpoint reason {
      bins instrument = {ReasonInstrument};
      bins restricted = {ReasonRestricted};
      bins crossed = {ReasonCrossed};
      bins locked = {ReasonLocked};
      bins quantity = {ReasonQuantity};
      bins collar = {ReasonCollar};
      bins tick = {ReasonTick};
      bins notional = {ReasonNotional};
      bins capacity = {ReasonCapacity};
      bins long_ = {ReasonLong};
      bins short_ = {ReasonShort};
      bins gross = {ReasonGross};
      bins reference = {ReasonReference};
    }
    cp_verdict: coverpoint dropped {bins neutralized = {0}; bins dropped = {1};}
    x_reason_verdict: cross cp_reason, cp_verdict;
  endgroup

  // Rejected single-order entries
  covergroup cg_order_entry with function sample (int unsigned msg_type, int unsigned reason);
    cp_type: coverpoint msg_type {bins new_order = {TypeNewOrder}; bins replace = {TypeReplace};}
    cp_reason: coverpoint reason {
      bins instrument = {ReasonInstrument};
      bins restricted = {ReasonRestricted};
      bins side = {'h1c};
      bins quantity = {ReasonQuantity};
      bins collar = {ReasonCollar};
      bins tick = {ReasonTick};
      bins notional = {ReasonNotional};
      bins capacity = {ReasonCapacity};
      bins long_ = {ReasonLong};
      bins short_ = {ReasonShort};
      bins gross = {ReasonGross};
      bins reference = {ReasonReference};
    }
  endgroup

  // Egress messages and backpressure
  covergroup cg_egress with function sample (bit aborted, bit stalled);
    cp_end: coverpoint aborted {bins whole = {0}; bins aborted = {1};}
    cp_stalled: coverpoint stalled {bins stalled = {1};}
  endgroup

  // Execution reports by type and kind, and malformed packets
  covergroup cg_report with function sample (
      int unsigned report_type, int unsigned kind, bit malformed
  );
    cp_type: coverpoint report_type {
      bins ack = {1}; bins fill = {2}; bins cancel = {3}; bins reject = {4};
    }
    cp_kind: coverpoint kind {bins quote = {KindQuote}; bins order = {1};}
    cp_shape: coverpoint malformed {bins good = {0}; bins malformed = {1};}
    x_type_kind: cross cp_type, cp_kind;
  endgroup

  // Host writes: kill commands by scope, commits by kind and response
  covergroup cg_kill with function sample (bit kill, int unsigned scope);
    cp_command: coverpoint kill {bins unkill = {0}; bins kill = {1};}
    cp_scope: coverpoint scope {
      bins all = {ScopeAll}; bins session = {ScopeSession}; bins account = {ScopeAccount};
    }
    x_command_scope: cross cp_command, cp_scope;
  endgroup

  covergroup cg_commit with function sample (int unsigned kind, bit refused);
    cp_kind: coverpoint kind {
      bins instrument = {KindInstrument};
      bins account = {KindAccount};
      bins throttle = {KindThrottle};
      bins md_max_age = {KindMdMaxAge};
      bins md_clear = {KindMdClear};
    }
    cp_refused: coverpoint refused {bins taken = {0}; bins queue_full = {1};}
  endgroup

  // Host reads: error responses, kill state and peek results
  covergroup cg_read with function sample (bit [11:0] addr, bit [31:0] data, bit error);
    cp_error: coverpoint error {bins slverr = {1};}
    cp_kill_pin: coverpoint data[1] iff (addr == RegKillState) {bins by_pin = {1};}
    cp_kill_watchdog: coverpoint data[2] iff (addr == RegKillState) {bins by_watchdog = {1};}
    cp_peek_found: coverpoint data[1:0] iff (addr == RegPeekStatus) {
      bins found = {2'b10}; bins not_found = {2'b00}; bins busy = {2'b01, 2'b11};
    }
    cp_md_peek: coverpoint data[2:0] iff (addr == RegMdPeekStatus) {
      bins valid = {3'b010};
      bins invalid = {3'b000};
      bins saturated = {3'b100, 3'b110};
      bins busy = {3'b001, 3'b011, 3'b101, 3'b111};
    }
  endgroup

  // Market-data records: the distance from a record to a later beat with an entry on its
  // instrument, where 0 and 1 straddle the visibility edge
  covergroup cg_md_forward with function sample (int unsigned distance);
    cp_distance: coverpoint distance {
      bins same_edge = {0}; bins one_before = {1}; bins two_before = {2}; bins three_before = {3};
    }
  endgroup

  // Market-data records, clears and peeks
  covergroup cg_market_data with function sample (
      bit record, bit dropped, bit clear_flag, bit other_flags, bit clear_in_message,
      bit sweep_in_message, bit peek_in_reset_sweep, bit peek_in_clear_sweep
  );
    cp_record: coverpoint {dropped, clear_flag} iff (record) {
      bins price = {2'b00}; bins clear = {2'b01}; bins dropped = {2'b10, 2'b11};
    }
    cp_other_flags: coverpoint other_flags iff (record) {bins ignored = {1};}
    cp_clear_in_message: coverpoint clear_in_message {bins hit = {1};}
    cp_sweep_in_message: coverpoint sweep_in_message {bins hit = {1};}
    cp_peek_in_reset_sweep: coverpoint peek_in_reset_sweep {bins hit = {1};}
    cp_peek_in_clear_sweep: coverpoint peek_in_clear_sweep {bins hit = {1};}
  endgroup

  // Audit master: burst lengths and backpressure on each channel
  covergroup cg_audit with function sample (
      bit burst, int unsigned length, bit aw_stalled, bit w_stalled
  );
    cp_length: coverpoint length iff (burst) {
      bins one = {0}; bins two = {1}; bins three = {2}; bins four = {3};
    }
    cp_aw_stalled: coverpoint aw_stalled {bins stalled = {1};}
    cp_w_stalled: coverpoint w_stalled {bins stalled = {1};}
  endgroup

  // Reset, kill pin, time steps and ingress stalls
  covergroup cg_control with function sample (
      bit reset_in_traffic, bit reset_in_burst, bit pin_rise, longint time_step, bit stalled
  );
    cp_reset_traffic: coverpoint reset_in_traffic {bins hit = {1};}
    cp_reset_burst: coverpoint reset_in_burst {bins hit = {1};}
    cp_pin: coverpoint pin_rise {bins rise = {1};}
    cp_time_step: coverpoint time_step {
      bins backward = {[$ : -1]}; bins forward_millisecond = {[OneMillisecond : $]};
    }
    cp_stalled: coverpoint stalled {bins stalled = {1};}
  endgroup

  cg_notice notice_cg = new();
  cg_quote_entry quote_entry_cg = new();
  cg_order_entry order_entry_cg = new();
  cg_egress egress_cg = new();
  cg_report report_cg = new();
  cg_kill kill_cg = new();
  cg_commit commit_cg = new();
  cg_read read_cg = new();
  cg_audit audit_cg = new();
  cg_control control_cg = new();
  cg_md_forward md_forward_cg = new();
  cg_market_data market_data_cg = new();

  // Notice assembly
  ptr_rx_msg notice;

  function automatic void sample_notice(ptr_rx_msg item);
    word_t header = item.header();
    int unsigned msg_type = 32'(header[7:0]);
    int unsigned flags = item.notice_flags();
    notice_cg.sample(msg_type, item.reason(), flags);
    for (int j = 0; j < item.judged(); j++) begin
      if (!item.entry_rejected(j)) continue;
      if (msg_type == TypeMassQuote) begin
        quote_entry_cg.sample(item.entry_reason(j), flags[1]);
      end else begin
        order_entry_cg.sample(msg_type, item.entry_reason(j));
      end
    end
  endfunction

  // Report assembly, 32 bytes over one or two beats
  logic [2*DataWidth-1:0] report_beats;
  int unsigned report_beat;
  bit report_bad;

  // Ingress and audit state
  bit ingress_open;
  int unsigned ingress_type;
  int unsigned ingress_count;
  int unsigned ingress_position;

  // Instruments of the market-data records taken at this edge (0) and the three before, and the
  // sweep after a reset, which ends when md_tready_o first rises
  bit md_taken[4];
  logic [23:0] md_instrument[4];
  bit md_reset_sweep;
  int unsigned bursts_open;
  logic kill_before;
  logic [63:0] time_before;
  bit time_seen;

  // Write command held until its response
  bit [11:0] write_addr_q[$];
  bit [31:0] write_data_q[$];
  bit [11:0] read_addr_q[$];

  // Reset between edges counts at the next edge
  bit reset_seen_traffic;
  bit reset_seen_burst;

  always @(negedge rst_ni) begin
    reset_seen_traffic = ingress_open || (ing_tvalid_i === 1'b1);
    reset_seen_burst   = bursts_open != 0;
  end

  always @(posedge clk_i) begin
    automatic bit reset_in_traffic = reset_seen_traffic;
    automatic bit reset_in_burst = reset_seen_burst;
    automatic bit pin_rise = (kill_i === 1'b1) && (kill_before === 1'b0);
    automatic longint time_step = time_seen ? longint'(tod_ns_i - time_before) : 0;
    reset_seen_traffic = 1'b0;
    reset_seen_burst = 1'b0;
    kill_before = kill_i;
    time_before = tod_ns_i;
    time_seen = 1'b1;

    if (rst_ni !== 1'b1) begin
      ingress_open = 1'b0;
      bursts_open = 0;
      notice = null;
      report_beat = 0;
      report_bad = 1'b0;
      write_addr_q.delete();
      write_data_q.delete();
      read_addr_q.delete();
      md_taken = '{default: 1'b0};
      md_reset_sweep = 1'b1;
      control_cg.sample(reset_in_traffic, reset_in_burst, pin_rise, 0, 1'b0);
    end else begin
      automatic bit md_accepted = md_tvalid_i === 1'b1 && md_tready_o === 1'b1;
      automatic bit md_sweeping = md_tready_o !== 1'b1;
      automatic bit commit_clear = csr_awvalid_i === 1'b1 && csr_awready_o === 1'b1 &&
          csr_wvalid_i === 1'b1 && csr_wready_o === 1'b1 && csr_awaddr_i == RegCommit &&
          csr_wdata_i[2:0] == 3'(KindMdClear);
      automatic bit peek_start = csr_awvalid_i === 1'b1 && csr_awready_o === 1'b1 &&
          csr_wvalid_i === 1'b1 && csr_wready_o === 1'b1 && csr_awaddr_i == RegMdPeekStart;

      // Market data, before the ingress beat of this edge is looked at
      for (int d = 3; d > 0; d--) begin
        md_taken[d] = md_taken[d-1];
        md_instrument[d] = md_instrument[d-1];
      end
      md_taken[0] = md_accepted;
      md_instrument[0] = md_tdata_i[23:0];
      market_data_cg.sample(md_accepted, md_tdata_i[23:0] >= 24'(InstrumentCount),
                            md_tdata_i[24], md_tdata_i[31:25] != 0, commit_clear && ingress_open,
                            md_sweeping && ingress_open,
                            peek_start && md_sweeping && md_reset_sweep,
                            peek_start && md_sweeping && !md_reset_sweep);
      if (!md_sweeping) md_reset_sweep = 1'b0;

      control_cg.sample(reset_in_traffic, reset_in_burst, pin_rise, time_step,
                        ing_tvalid_i === 1'b1 && ing_tready_o === 1'b0);

      // Ingress framing by tlast only, and the entries of each beat against the records
      if (ing_tvalid_i === 1'b1 && ing_tready_o === 1'b1) begin
        if (!ingress_open) begin
          ingress_type = 32'(ing_tdata_i[7:0]);
          ingress_count = 32'(ing_tdata_i[31:16]);
          ingress_position = 0;
        end
        for (int lane = 0; lane < LaneCount; lane++) begin
          automatic int unsigned position = ingress_position + 32'(lane);
          automatic logic [31:0] instrument = ing_tdata_i[lane*WordBits+:32];
          if (position == 0 || position > ingress_count ||
              !(ingress_type inside {TypeNewOrder, TypeReplace, TypeMassQuote}))
            continue;
          for (int d = 0; d < 4; d++) begin
            if (md_taken[d] && instrument == 32'(md_instrument[d])) md_forward_cg.sample(32'(d));
          end
        end
        ingress_position += LaneCount;
        ingress_open = !ing_tlast_i;
      end

      // Egress
      egress_cg.sample(egr_tuser_o === 1'b1, egr_tvalid_o === 1'b1 && egr_tready_i === 1'b0);

      // Notices
      if (ntc_tvalid_o === 1'b1 && ntc_tready_i === 1'b1) begin
        beat_t beat;
        beat = '{default: 0};
        beat.data = ntc_tdata_o;
        beat.keep = ntc_tkeep_o;
        beat.last = ntc_tlast_o;
        if (notice == null) notice = new();
        notice.beats.push_back(beat);
        if (ntc_tlast_o === 1'b1) begin
          sample_notice(notice);
          notice = null;
        end
      end

      // Reports
      if (rpt_tvalid_i === 1'b1 && rpt_tready_o === 1'b1) begin
        if (report_beat < ReportBeats) report_beats[report_beat*DataWidth+:DataWidth] = rpt_tdata_i;
        report_bad = report_bad || rpt_tkeep_i != ReportKeep ||
            (rpt_tlast_i === 1'b1) != (report_beat == ReportBeats - 1);
        report_beat++;
        if (rpt_tlast_i === 1'b1) begin
          report_cg.sample(32'(report_beats[7:0]), 32'(report_beats[79:72]), report_bad);
          report_beat = 0;
          report_bad  = 1'b0;
        end
      end

      // Host writes and their responses
      if (csr_awvalid_i === 1'b1 && csr_awready_o === 1'b1) write_addr_q.push_back(csr_awaddr_i);
      if (csr_wvalid_i === 1'b1 && csr_wready_o === 1'b1) write_data_q.push_back(csr_wdata_i);
      if (csr_bvalid_o === 1'b1 && csr_bready_i === 1'b1 && write_addr_q.size() != 0 &&
          write_data_q.size() != 0) begin
        automatic bit [11:0] addr = write_addr_q.pop_front();
        automatic bit [31:0] data = write_data_q.pop_front();
        if (addr == RegKill && csr_bresp_o == 2'b00) kill_cg.sample(data[0], 32'(data[2:1]));
        if (addr == RegCommit) commit_cg.sample(32'(data[2:0]), csr_bresp_o != 2'b00);
      end

      // Host reads
      if (csr_arvalid_i === 1'b1 && csr_arready_o === 1'b1) read_addr_q.push_back(csr_araddr_i);
      if (csr_rvalid_o === 1'b1 && csr_rready_i === 1'b1 && read_addr_q.size() != 0) begin
        read_cg.sample(read_addr_q.pop_front(), csr_rdata_o, csr_rresp_o != 2'b00);
      end

      // Audit master
      if (aud_awvalid_o === 1'b1 && aud_awready_i === 1'b1) bursts_open++;
      if (aud_bvalid_i === 1'b1 && aud_bready_o === 1'b1 && bursts_open != 0) bursts_open--;
      audit_cg.sample(aud_awvalid_o === 1'b1 && aud_awready_i === 1'b1, 32'(aud_awlen_o),
                      aud_awvalid_o === 1'b1 && aud_awready_i === 1'b0,
                      aud_wvalid_o === 1'b1 && aud_wready_i === 1'b0);
    end
  end

endmodule

// The cover points watch the gate's own ports from inside the testbench's build
bind ptr_top ptr_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ing_tvalid_i (ing_tvalid_i),
    .ing_tready_o (ing_tready_o),
    .ing_tdata_i  (ing_tdata_i),
    .ing_tlast_i  (ing_tlast_i),
    .egr_tvalid_o (egr_tvalid_o),
    .egr_tready_i (egr_tready_i),
    .egr_tlast_o  (egr_tlast_o),
    .egr_tuser_o  (egr_tuser_o),
    .rpt_tvalid_i (rpt_tvalid_i),
    .rpt_tready_o (rpt_tready_o),
    .rpt_tdata_i  (rpt_tdata_i),
    .rpt_tkeep_i  (rpt_tkeep_i),
    .rpt_tlast_i  (rpt_tlast_i),
    .ntc_tvalid_o (ntc_tvalid_o),
    .ntc_tready_i (ntc_tready_i),
    .ntc_tdata_o  (ntc_tdata_o),
    .ntc_tkeep_o  (ntc_tkeep_o),
    .ntc_tlast_o  (ntc_tlast_o),
    .csr_awvalid_i(csr_awvalid_i),
    .csr_awready_o(csr_awready_o),
    .csr_awaddr_i (csr_awaddr_i),
    .csr_wvalid_i (csr_wvalid_i),
    .csr_wready_o (csr_wready_o),
    .csr_wdata_i  (csr_wdata_i),
    .csr_bvalid_o (csr_bvalid_o),
    .csr_bready_i (csr_bready_i),
    .csr_bresp_o  (csr_bresp_o),
    .csr_arvalid_i(csr_arvalid_i),
    .csr_arready_o(csr_arready_o),
    .csr_araddr_i (csr_araddr_i),
    .csr_rvalid_o (csr_rvalid_o),
    .csr_rready_i (csr_rready_i),
    .csr_rdata_o  (csr_rdata_o),
    .csr_rresp_o  (csr_rresp_o),
    .aud_awvalid_o(aud_awvalid_o),
    .aud_awready_i(aud_awready_i),
    .aud_awlen_o  (aud_awlen_o),
    .aud_wvalid_o (aud_wvalid_o),
    .aud_wready_i (aud_wready_i),
    .aud_bvalid_i (aud_bvalid_i),
    .aud_bready_o (aud_bready_o),
    .md_tvalid_i  (md_tvalid_i),
    .md_tready_o  (md_tready_o),
    .md_tdata_i   (md_tdata_i),
    .tod_ns_i     (tod_ns_i),
    .kill_i       (kill_i)
);

// Unit testbench for the register file and the update queue

// The scoreboard keeps its model with blocking assignments in order within an edge,
// stimulus signals start from a declared value, the scoreboard samples the reset,
// and helper functions take whole records but read only some fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_csr_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned RandomOperations = 4000;
  localparam int unsigned InitCycles = 40;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  // Assert the reset with an edge, so a random start state is cleared too
  initial #0.5 rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // Unit ports
  logic                             awvalid = 1'b0;
  logic                             awready;
  logic        [              11:0] awaddr = '0;
  logic                             wvalid = 1'b0;
  logic                             wready;
  logic        [              31:0] wdata = '0;
  logic                             bvalid;
  logic                             bready = 1'b0;
  logic        [               1:0] bresp;
  logic                             arvalid = 1'b0;
  logic                             arready;
  logic        [              11:0] araddr = '0;
  logic                             rvalid;
  logic                             rready = 1'b0;
  logic        [              31:0] rdata;
  logic        [               1:0] rresp;
  logic                             init_done = 1'b0;
  logic [StatCount-1:0][31:0] stat_value = '0;
  logic                             fill_saturated = 1'b0;
  logic        [  SessionCount-1:0] session_enable;
  logic        [  SessionCount-1:0] seq_resync;
  logic                             update_valid;
  update_t                          update;
  logic                             update_pop;
  logic                             pop_wanted = 1'b0;
  logic                             reject_locked;
  tick_class_t [TickClassCount-1:0] tick;
  logic                             kill_command_valid;
  logic        [              31:0] kill_command;
  logic                             heartbeat;
  logic        [              31:0] watchdog_period;
  logic        [              15:0] kill_query_account;
  logic                             kill_active = 1'b0;
  logic        [              31:0] kill_state = '0;
  logic                             kill_query_result = 1'b0;
  logic                             audit_enable;
  logic        [              63:0] audit_base;
  logic        [              31:0] audit_size;
  logic        [              31:0] audit_tail;
  logic        [              31:0] audit_head = '0;
  logic        [              31:0] audit_drops = '0;
  logic                             audit_error = 1'b0;
  logic                             audit_size_write;
  logic                             audit_control_write;
  logic                             peek_valid;
  peek_request_t                    peek_request;
  logic                             peek_done = 1'b0;
  peek_result_t                     peek_result = '0;
  logic                             md_peek_valid;
  logic        [              31:0] md_peek_instrument;
  logic                             md_peek_done = 1'b0;
  md_peek_result_t                  md_peek_result = '0;
  logic [MdStatCount-1:0][31:0]     md_stat_value = '0;

  logic                             pop_random = 1'b0;

  assign update_pop = (pop_wanted || pop_random) && update_valid;

  ptr_csr u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .rst_pin_ni                (rst_ni),
      .csr_awvalid_i             (awvalid),
      .csr_awready_o             (awready),
      .csr_awaddr_i              (awaddr),
      .csr_wvalid_i              (wvalid),
      .csr_wready_o              (wready),
      .csr_wdata_i               (wdata),
      .csr_wstrb_i               (4'hf),
      .csr_bvalid_o              (bvalid),
      .csr_bready_i              (bready),
      .csr_bresp_o               (bresp),
      .csr_arvalid_i             (arvalid),
      .csr_arready_o             (arready),
      .csr_araddr_i              (araddr),
      .csr_rvalid_o              (rvalid),
      .csr_rready_i              (rready),
      .csr_rdata_o               (rdata),
      .csr_rresp_o               (rresp),
      .top_csr_init_done_i       (init_done),
      .csr_ing_session_enable_o  (session_enable),
      .csr_ing_seq_resync_o      (seq_resync),
      .csr_ing_update_valid_o    (update_valid),
      .csr_ing_update_o          (update),
      .ing_csr_update_pop_i      (update_pop),
      .csr_lane_reject_locked_o  (reject_locked),
      .csr_lane_tick_o           (tick),
      .csr_kill_command_valid_o  (kill_command_valid),
      .csr_kill_command_o        (kill_command),
      .csr_kill_heartbeat_o      (heartbeat),
      .csr_kill_watchdog_period_o(watchdog_period),
      .csr_kill_query_account_o  (kill_query_account),
      .kill_csr_active_i         (kill_active),
      .kill_csr_state_i          (kill_state),
      .kill_csr_query_result_i   (kill_query_result),
      .csr_aud_enable_o          (audit_enable),
      .csr_aud_base_o            (audit_base),
      .csr_aud_size_o            (audit_size),
      .csr_aud_tail_o            (audit_tail),
      .csr_aud_size_write_o      (audit_size_write),
      .csr_aud_control_write_o   (audit_control_write),
      .aud_csr_head_i            (audit_head),
      .aud_csr_drops_i           (audit_drops),
      .aud_csr_error_i           (audit_error),
      .aud_csr_stat_i            (stat_value),
      .slot_csr_fill_saturated_i (fill_saturated),
      .csr_slot_peek_valid_o     (peek_valid),
      .csr_slot_peek_o           (peek_request),
      .slot_csr_peek_done_i      (peek_done),
      .slot_csr_peek_i           (peek_result),
      .csr_mdp_peek_valid_o      (md_peek_valid),
      .csr_mdp_peek_instrument_o (md_peek_instrument),
      .mdp_csr_peek_done_i       (md_peek_done),
      .mdp_csr_peek_i            (md_peek_result),
      .aud_csr_md_stat_i         (md_stat_value)
  );

  // Register map of the specification
  typedef enum int unsigned {
    AccessNone,
    AccessRead,
    AccessReadWrite,
    AccessWrite
  } access_e;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrSize0 = 12'h008;
  localparam logic [11:0] AddrSize1 = 12'h00c;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrControl = 12'h014;
  localparam logic [11:0] AddrSessionEnable = 12'h018;
  localparam logic [11:0] AddrSeqResync = 12'h01c;
  localparam logic [11:0] AddrKill = 12'h020;
  localparam logic [11:0] AddrKillState = 12'h024;
  localparam logic [11:0] AddrWatchdogPeriod = 12'h028;
  localparam logic [11:0] AddrHeartbeat = 12'h02c;
  localparam logic [11:0] AddrKillQuery = 12'h030;
  localparam logic [11:0] AddrKillQueryResult = 12'h034;
  localparam logic [11:0] AddrStageIndex = 12'h080;
  localparam logic [11:0] AddrCommit = 12'h0a4;
  localparam logic [11:0] AddrUpdatesApplied = 12'h0a8;
  localparam logic [11:0] AddrAuditControl = 12'h100;
  localparam logic [11:0] AddrAuditBaseLow = 12'h104;
  localparam logic [11:0] AddrAuditBaseHigh = 12'h108;
  localparam logic [11:0] AddrAuditSize = 12'h10c;
  localparam logic [11:0] AddrAuditHead = 12'h110;
  localparam logic [11:0] AddrAuditTail = 12'h114;
  localparam logic [11:0] AddrAuditDrops = 12'h118;
  localparam logic [11:0] AddrKillsRefused = 12'h22c;
  localparam logic [11:0] AddrLimitsRefused = 12'h230;
  localparam logic [11:0] AddrFillsSaturated = 12'h234;
  localparam logic [11:0] AddrPeekAccount = 12'h300;
  localparam logic [11:0] AddrPeekInstrument = 12'h304;
  localparam logic [11:0] AddrPeekStart = 12'h308;
  localparam logic [11:0] AddrPeekStatus = 12'h30c;
  localparam logic [11:0] AddrPeekFirst = 12'h310;
  localparam logic [11:0] AddrPeekLast = 12'h33c;
  localparam logic [11:0] AddrMdRecords = 12'h400;
  localparam logic [11:0] AddrMdReference = 12'h40c;
  localparam logic [11:0] AddrMdPeekInstrument = 12'h410;
  localparam logic [11:0] AddrMdPeekStart = 12'h414;
  localparam logic [11:0] AddrMdPeekStatus = 12'h418;
  localparam logic [11:0] AddrMdPeekPrice = 12'h41c;
  localparam logic [11:0] AddrMdPeekAge = 12'h420;
  localparam logic [11:0] AddrLast = AddrMdPeekAge;

  function automatic access_e access (input logic [11:0] addr);
    if (addr inside {AddrId, AddrBuild, AddrSize0, AddrSize1, AddrStatus, AddrKillState,
                     AddrKillQueryResult, AddrUpdatesApplied, AddrAuditHead,
                     AddrAuditDrops, AddrPeekStatus, AddrKillsRefused, AddrLimitsRefused,
                     AddrFillsSaturated, AddrMdPeekStatus, AddrMdPeekPrice, AddrMdPeekAge}) begin
      return AccessRead;
    end
    if (addr inside {AddrSeqResync, AddrKill, AddrHeartbeat, AddrCommit, AddrPeekStart,
                     AddrMdPeekStart}) begin
      return AccessWrite;
    end
    if (addr inside {AddrControl, AddrSessionEnable, AddrWatchdogPeriod, AddrKillQuery,
                     AddrStageIndex, AddrAuditControl, AddrAuditBaseLow, AddrAuditBaseHigh,
                     AddrAuditSize, AddrAuditTail, AddrPeekAccount, AddrPeekInstrument,
                     AddrMdPeekInstrument}) begin
      return AccessReadWrite;
    end
    if (addr >= 12'h040 && addr <= 12'h05c && addr[1:0] == 2'b00) return AccessReadWrite;
    if (addr >= 12'h084 && addr <= 12'h0a0 && addr[1:0] == 2'b00) return AccessReadWrite;
    if (addr >= 12'h200 && addr <= 12'h228 && addr[1:0] == 2'b00) return AccessRead;
    if (addr >= AddrPeekFirst && addr <= AddrPeekLast && addr[1:0] == 2'b00) return AccessRead;
    if (addr >= AddrMdRecords && addr <= AddrMdReference && addr[1:0] == 2'b00) return AccessRead;
    return AccessNone;
  endfunction

  function automatic logic [31:0] field_mask(input logic [11:0] addr);
    case (addr)
      AddrControl: return 32'h1;
      AddrSessionEnable: return (32'h1 << SessionCount) - 1;
      AddrKillQuery: return 32'hffff;
      AddrStageIndex: return 32'hffff;
      AddrAuditControl: return 32'h1;
      AddrPeekAccount: return 32'hffff;
      default: begin
        if (addr >= 12'h040 && addr <= 12'h05c && addr[2]) return 32'h1f1f;
        return 32'hffff_ffff;
      end
    endcase
  endfunction

  // Model state
  logic [31:0] model_reg[logic [11:0]];
  bit model_peek_busy;
  bit model_peek_found;
  logic [31:0] model_peek_words[12];
  bit expected_peek_valid;
  bit model_md_busy;
  bit expected_md_valid;
  logic [31:0] model_md_request;
  md_peek_result_t model_md_result;
  int unsigned md_peeks_started;
  int unsigned md_peeks_done;
  int unsigned md_peeks_ignored;
  int unsigned md_requests_seen;
  int unsigned md_kinds_queued;
  int unsigned write_seen_edge;
  int unsigned read_seen_edge;
  bit expected_size_write;
  bit expected_control_write;
  int unsigned peeks_started;
  int unsigned peeks_done;
  int unsigned peeks_ignored;
  logic [31:0] model_applied;
  logic [31:0] model_kills_refused;
  logic [31:0] model_limits_refused;
  logic [31:0] model_fills_saturated;
  int unsigned kills_refused_seen;
  int unsigned limits_refused_seen;
  int unsigned fills_saturated_seen;
  bit model_address_held;
  bit model_data_held;
  logic [11:0] model_address;
  logic [31:0] model_data;
  bit after_release;
  int unsigned addresses_held;
  int unsigned data_held;

  typedef struct packed {
    update_t update;
    int unsigned commit_edge;
  } queued_t;

  queued_t model_queue[$];

  typedef struct packed {
    logic [1:0] resp;
    logic check_data;
    logic [31:0] data;
  } response_t;

  response_t expected_b[$];
  response_t expected_r[$];

  int unsigned now;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned writes_checked;
  int unsigned presented_on_time;
  int unsigned commits_refused;
  int unsigned pops;
  logic [SessionCount-1:0] expected_resync;
  logic expected_kill_valid;
  logic [31:0] expected_kill_command;
  logic expected_heartbeat;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $error("%s", message);
  endfunction

  function automatic void model_reset();
    model_reg.delete();
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (access (12'(addr)) == AccessReadWrite) model_reg[12'(addr)] = '0;
    end
    model_peek_busy = 0;
    model_peek_found = 0;
    for (int index = 0; index < 12; index++) model_peek_words[index] = '0;
    expected_peek_valid = 0;
    model_md_busy = 0;
    expected_md_valid = 0;
    model_md_request = '0;
    model_md_result = '0;
    model_applied = '0;
    model_kills_refused = '0;
    model_limits_refused = '0;
    model_fills_saturated = '0;
    model_address_held = 1'b0;
    model_data_held = 1'b0;
    model_queue.delete();
    expected_resync = '0;
    expected_kill_valid = 1'b0;
    expected_kill_command = '0;
    expected_heartbeat = 1'b0;
  endfunction

  // Scope 3, or a session or account at or above its count
  function automatic bit kill_refused(input logic [31:0] data);
    case (data[2:1])
      2'd0: return 0;
      2'd1: return int'(data[15:8]) >= SessionCount;
      2'd2: return int'(data[31:16]) >= AccountCount;
      default: return 1;
    endcase
  endfunction

  // Account commit whose long or short limit (staged words 2 and 3) is 2^31 or more
  function automatic bit limits_refused(input logic [31:0] data);
    return data[2:0] == 3'd2 && (model_reg[12'h084+12'(4*2)] >= 32'h8000_0000 ||
                                 model_reg[12'h084+12'(4*3)] >= 32'h8000_0000);
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    case (access (
        addr
    ))
      AccessReadWrite: begin
        value = model_reg[addr];
        if (addr == AddrAuditControl) value[1] = audit_error;
      end
      AccessRead: begin
        case (addr)
          AddrId: value = 32'h5054_5231;
          AddrBuild: value = {16'(DataWidth), 8'(SessionCount), 8'(LaneCount)};
          AddrSize0: value = {16'(InstrumentCount), 16'(AccountCount)};
          AddrSize1: value = 32'(SlotCount);
          AddrStatus: begin
            value[0] = init_done;
            value[1] = kill_active;
            value[2] = kill_state[1];
            value[11:8] = 4'(model_queue.size());
            value[12] = model_queue.size() == UpdateQueueDepth;
          end
          AddrKillState: value = kill_state;
          AddrKillQueryResult: value = {31'd0, kill_query_result};
          AddrUpdatesApplied: value = model_applied;
          AddrAuditHead: value = audit_head;
          AddrAuditDrops: value = audit_drops;
          AddrPeekStatus: value = {30'd0, model_peek_found, model_peek_busy};
          AddrMdPeekStatus: begin
            value = {29'd0, model_md_result.saturated, model_md_result.valid, model_md_busy};
          end
          AddrMdPeekPrice: value = model_md_result.price;
          AddrMdPeekAge: value = {1'b0, model_md_result.age};
          AddrKillsRefused: value = model_kills_refused;
          AddrLimitsRefused: value = model_limits_refused;
          AddrFillsSaturated: value = model_fills_saturated;
          default: begin
            if (addr >= AddrMdRecords) value = md_stat_value[2'((addr-AddrMdRecords)>>2)];
            else if (addr >= AddrPeekFirst) value = model_peek_words[(addr-AddrPeekFirst)>>2];
            else value = stat_value[4'((addr-12'h200)>>2)];
          end
        endcase
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // Scoreboard, sampled at every edge before the unit's registers move
  always @(posedge clk_i) begin
    logic expected_valid;
    logic address_take;
    logic data_take;
    logic write_now;
    logic [11:0] write_address;
    logic [31:0] write_data;
    if (!rst_ni) begin
      if (awready || wready || arready || bvalid || rvalid) fail("handshake signal high in reset");
      model_reset();
      after_release = 1'b1;
    end else begin
      // The readies are registers, so they rise at the first edge after the reset ends and
      // are high whenever nothing waits for a response or for the other half of a write
      if (after_release) begin
        if (awready || wready || arready) fail("ready high before the first edge after reset");
      end else begin
        if (awready !== (!bvalid && !model_address_held)) fail("awready differs");
        if (wready !== (!bvalid && !model_data_held)) fail("wready differs");
        if (arready !== !rvalid) fail("arready differs");
      end
      after_release = 1'b0;

      // Outputs that follow the registers
      if (session_enable !== model_reg[AddrSessionEnable][SessionCount-1:0]) begin
        fail("session enable differs");
      end
      if (reject_locked !== model_reg[AddrControl][0]) fail("reject_locked differs");
      for (int index = 0; index < TickClassCount; index++) begin
        logic [31:0] shifts;
        shifts = model_reg[12'h044+12'(8*index)];
        if (tick[index].threshold !== model_reg[12'h040+12'(8*index)] ||
            tick[index].low_shift !== shifts[4:0] || tick[index].high_shift !== shifts[12:8]) begin
          fail($sformatf("tick class %0d differs", index));
        end
      end
      if (watchdog_period !== model_reg[AddrWatchdogPeriod]) fail("watchdog period differs");
      if (kill_query_account !== model_reg[AddrKillQuery][15:0]) fail("kill query differs");
      if (audit_enable !== model_reg[AddrAuditControl][0] ||
          audit_base !== {model_reg[AddrAuditBaseHigh], model_reg[AddrAuditBaseLow]} ||
          audit_size !== model_reg[AddrAuditSize] || audit_tail !== model_reg[AddrAuditTail]) begin
        fail("audit outputs differ");
      end

      // Pulses written at the previous edge
      if (seq_resync !== expected_resync) fail("sequence resync pulse differs");
      if (kill_command_valid !== expected_kill_valid ||
          (expected_kill_valid && kill_command !== expected_kill_command)) begin
        fail("kill command differs");
      end
      if (heartbeat !== expected_heartbeat) fail("heartbeat pulse differs");
      if (peek_valid !== expected_peek_valid) fail("peek request pulse differs");
      if (peek_valid && (peek_request.account !== model_reg[AddrPeekAccount][15:0]
          || peek_request.instrument !== model_reg[AddrPeekInstrument])) begin
        fail("peek request differs");
      end
      if (md_peek_valid !== expected_md_valid) fail("market-data peek request pulse differs");
      if (md_peek_valid) md_requests_seen++;
      if (model_md_busy && md_peek_instrument !== model_md_request) begin
        fail("market-data peek instrument differs");
      end
      if (md_peek_done && !model_md_busy) fail("market-data peek answered while not busy");
      expected_peek_valid = 0;
      expected_md_valid = 0;
      expected_resync = '0;
      expected_kill_valid = 1'b0;
      expected_heartbeat = 1'b0;

      // Read handshake sees the registers before this edge
      if (arvalid && arready) begin
        response_t response;
        read_seen_edge = now;
        response.resp = (access (araddr) == AccessNone) ? AxiRespSlverr : AxiRespOkay;
        response.check_data = access (araddr) != AccessNone;
        response.data = model_read(araddr);
        expected_r.push_back(response);
      end

      // Update presentation, UpdateDelay edges after the commit and after init
      expected_valid = init_done && (model_queue.size() != 0) &&
          (model_queue[0].commit_edge + UpdateDelay <= now);
      if (update_valid !== expected_valid) begin
        fail($sformatf("update valid %b, expected %b", update_valid, expected_valid));
      end else if (expected_valid) begin
        if (update !== model_queue[0].update) fail("presented update differs");
        if (model_queue[0].commit_edge + UpdateDelay == now) presented_on_time++;
        if (update_pop) begin
          void'(model_queue.pop_front());
          model_applied++;
          pops++;
        end
      end

      // Peek results, taken while busy
      if (peek_done && model_peek_busy) begin
        slot_record_t record;
        record = peek_result.found ? peek_result.record : '0;
        model_peek_found = peek_result.found;
        model_peek_words[0] = peek_result.headroom[31:0];
        model_peek_words[1] = peek_result.headroom[63:32];
        model_peek_words[2] = record.quote.notional[31:0];
        model_peek_words[3] = record.quote.notional[63:32];
        model_peek_words[4] = record.holding.open_notional[31:0];
        model_peek_words[5] = record.holding.open_notional[63:32];
        model_peek_words[6] = record.holding.position;
        model_peek_words[7] = {record.quote.live_ask, record.quote.live_bid};
        model_peek_words[8] = record.holding.open_buy;
        model_peek_words[9] = record.holding.open_sell;
        model_peek_words[10] = record.quote.version;
        model_peek_words[11] = {31'd0, record.quote.closed};
        peeks_done++;
      end

      // Market-data peek results at the done edge, price and age 0 for an invalid word
      if (md_peek_done && model_md_busy) begin
        model_md_result = md_peek_result;
        if (!md_peek_result.valid) begin
          model_md_result.price = '0;
          model_md_result.age = '0;
        end
        md_peeks_done++;
      end

      // A write takes effect once both its address and its data have been taken
      address_take = awvalid && awready;
      data_take = wvalid && wready;
      write_now = (address_take || model_address_held) && (data_take || model_data_held);
      write_address = model_address_held ? model_address : awaddr;
      write_data = model_data_held ? model_data : wdata;
      if (!write_now) begin
        if (address_take) begin
          model_address = awaddr;
          addresses_held++;
        end
        if (data_take) begin
          model_data = wdata;
          data_held++;
        end
        model_address_held = model_address_held || address_take;
        model_data_held = model_data_held || data_take;
      end else begin
        model_address_held = 1'b0;
        model_data_held = 1'b0;
      end

      // Audit strobes follow the write in the same cycle
      expected_size_write = write_now && write_address == AddrAuditSize;
      expected_control_write = write_now && write_address == AddrAuditControl;
      if (audit_size_write !== expected_size_write) fail("audit size strobe differs");
      if (audit_control_write !== expected_control_write) fail("audit control strobe differs");

      // Write
      if (write_now) begin
        response_t response;
        write_seen_edge = now;
        response.check_data = 1'b0;
        response.data = '0;
        response.resp = AxiRespOkay;
        case (access (
            write_address
        ))
          AccessNone: response.resp = AxiRespSlverr;
          AccessReadWrite: model_reg[write_address] = write_data & field_mask(write_address);
          AccessWrite: begin
            case (write_address)
              AddrSeqResync: expected_resync = write_data[SessionCount-1:0];
              AddrKill: begin
                if (kill_refused(write_data)) begin
                  response.resp = AxiRespSlverr;
                  model_kills_refused++;
                  kills_refused_seen++;
                end else begin
                  expected_kill_valid   = 1'b1;
                  expected_kill_command = write_data;
                end
              end
              AddrHeartbeat: expected_heartbeat = 1'b1;
              AddrPeekStart: begin
                if (!model_peek_busy) begin
                  expected_peek_valid = 1;
                  peeks_started++;
                end else begin
                  peeks_ignored++;
                end
              end
              AddrMdPeekStart: begin
                if (!model_md_busy) begin
                  expected_md_valid = 1;
                  model_md_request = model_reg[AddrMdPeekInstrument];
                  md_peeks_started++;
                end else begin
                  md_peeks_ignored++;
                end
              end
              AddrCommit: begin
                if (limits_refused(write_data)) begin
                  model_limits_refused++;
                  limits_refused_seen++;
                end
                if (!(write_data[2:0] inside {[3'd1 : 3'd5]}) ||
                    model_queue.size() == UpdateQueueDepth || limits_refused(write_data)) begin
                  response.resp = AxiRespSlverr;
                  commits_refused++;
                end else begin
                  queued_t entry;
                  if (write_data[2:0] inside {3'd4, 3'd5}) md_kinds_queued++;
                  entry.update.kind  = update_kind_e'(write_data[2:0]);
                  entry.update.index = model_reg[AddrStageIndex][15:0];
                  for (int word = 0; word < 8; word++) begin
                    entry.update.data[word] = model_reg[12'h084+12'(4*word)];
                  end
                  entry.commit_edge = now;
                  model_queue.push_back(entry);
                end
              end
              default: ;
            endcase
          end
          default: ;
        endcase
        expected_b.push_back(response);
      end

      // Saturated fills counted at this edge
      if (fill_saturated) begin
        model_fills_saturated++;
        fills_saturated_seen++;
      end

      // Busy as it stands after this edge
      if (expected_peek_valid) model_peek_busy = 1;
      else if (peek_done) model_peek_busy = 0;
      if (expected_md_valid) model_md_busy = 1;
      else if (md_peek_done) model_md_busy = 0;

      // Responses
      if (bvalid && bready) begin
        if (expected_b.size() == 0) begin
          fail("write response without a request");
        end else begin
          response_t response;
          response = expected_b.pop_front();
          writes_checked++;
          if (bresp !== response.resp) begin
            fail($sformatf("bresp %0d, expected %0d", bresp, response.resp));
          end
        end
      end
      if (rvalid && rready) begin
        if (expected_r.size() == 0) begin
          fail("read response without a request");
        end else begin
          response_t response;
          response = expected_r.pop_front();
          reads_checked++;
          if (rresp !== response.resp) begin
            fail($sformatf("rresp %0d, expected %0d", rresp, response.resp));
          end else if (response.check_data && rdata !== response.data) begin
            fail($sformatf("rdata %h, expected %h", rdata, response.data));
          end
        end
      end
    end
    now++;
  end

  // Bus functional tasks
  int unsigned last_write_edge;
  int unsigned last_read_edge;
  logic [1:0] last_bresp;
  logic [31:0] last_rdata;
  logic [1:0] last_rresp;

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    do @(posedge clk_i); while (!(awready && wready));
    last_write_edge = now;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk_i); while (!bvalid);
    last_bresp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk_i); while (!arready);
    last_read_edge = now;
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk_i); while (!rvalid);
    last_rdata = rdata;
    last_rresp = rresp;
    rready <= 1'b0;
  endtask

  task automatic expect_status(input logic [31:0] expected, input logic [31:0] mask);
    axi_read(AddrStatus);
    if ((last_rdata & mask) !== (expected & mask)) begin
      fail($sformatf("STATUS %h, expected %h under mask %h", last_rdata, expected, mask));
    end
  endtask

  function automatic logic [11:0] random_listed_addr();
    logic [11:0] addr;
    do addr = 12'($urandom_range(0, AddrLast / 4) * 4); while (access (addr) == AccessNone);
    return addr;
  endfunction

  function automatic logic [11:0] random_any_addr();
    case ($urandom_range(
        0, 3
    ))
      0: return 12'($urandom);
      1: return 12'($urandom_range(0, AddrLast + 4));
      default: return random_listed_addr();
    endcase
  endfunction

  // Inputs that other units drive
  logic drive_inputs = 1'b0;

  always @(posedge clk_i) begin
    if (!drive_inputs) fill_saturated <= 1'b0;
    if (drive_inputs) begin
      for (int index = 0; index < StatCount; index++) begin
        if ($urandom_range(0, 3) == 0) stat_value[index] <= $urandom;
      end
      if ($urandom_range(0, 15) == 0) audit_error <= !audit_error;
      fill_saturated <= $urandom_range(0, 5) == 0;
      if ($urandom_range(0, 15) == 0) kill_active <= !kill_active;
      if ($urandom_range(0, 7) == 0) kill_state <= $urandom;
      if ($urandom_range(0, 7) == 0) kill_query_result <= !kill_query_result;
      if ($urandom_range(0, 7) == 0) audit_head <= $urandom;
      if ($urandom_range(0, 7) == 0) audit_drops <= $urandom;
      for (int index = 0; index < MdStatCount; index++) begin
        if ($urandom_range(0, 3) == 0) md_stat_value[index] <= $urandom;
      end
    end
  end

  logic random_pops = 1'b0;

  // Slot side of a peek, answering after a random delay, and now and then without a request
  logic peek_answering = 1'b0;
  int   peek_delay = -1;

  function automatic peek_result_t random_peek();
    peek_result_t result;
    logic [$bits(peek_result_t)-1:0] bits;
    for (int word = 0; word < ($bits(peek_result_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(peek_result_t)'($urandom);
    end
    result = peek_result_t'(bits);
    result.found = $urandom_range(0, 3) != 0;
    return result;
  endfunction

  always @(posedge clk_i) begin
    peek_done <= 1'b0;
    if (!rst_ni) begin
      peek_delay = -1;
    end else if (peek_answering) begin
      if (peek_valid) peek_delay = $urandom_range(0, 12);
      if (peek_delay == 0 || (peek_delay < 0 && $urandom_range(0, 200) == 0)) begin
        peek_done   <= 1'b1;
        peek_result <= random_peek();
      end
      if (peek_delay >= 0) peek_delay--;
    end
  end

  task automatic peeks();
    peek_answering <= 1'b1;
    for (int round = 0; round < 60; round++) begin
      axi_write(AddrPeekAccount, $urandom);
      axi_write(AddrPeekInstrument, $urandom);
      axi_write(AddrPeekStart, $urandom);
      if ($urandom_range(0, 1) == 0) axi_write(AddrPeekStart, $urandom);
      axi_read(AddrPeekStatus);
      repeat ($urandom_range(0, 16)) @(posedge clk_i);
      for (int unsigned addr = 32'h30c; addr <= 32'h33c; addr += 4) axi_read(12'(addr));
    end
  endtask

  // Market-data side of a peek. It answers every request, from the fourth edge after the start
  // on, with a one-cycle done. A fixed delay lets a test place the done edge.
  int md_peek_delay = -1;
  int md_fixed_delay = -1;
  md_peek_result_t md_answer;

  function automatic md_peek_result_t random_md_peek();
    md_peek_result_t result;
    result = md_peek_result_t'({$urandom, $urandom, $urandom});
    result.valid = $urandom_range(0, 3) != 0;
    result.saturated = $urandom_range(0, 3) == 0;
    return result;
  endfunction

  always @(posedge clk_i) begin
    md_peek_done <= 1'b0;
    if (!rst_ni) begin
      md_peek_delay = -1;
    end else begin
      if (md_peek_valid) begin
        md_peek_delay = (md_fixed_delay >= 0) ? md_fixed_delay : $urandom_range(2, 14);
      end
      if (md_peek_delay == 0) begin
        md_answer = random_md_peek();
        md_peek_done <= 1'b1;
        md_peek_result <= md_answer;
      end else if ($urandom_range(0, 1) == 0) begin
        // Between answers the result lines carry anything
        md_peek_result <= random_md_peek();
      end
      if (md_peek_delay >= 0) md_peek_delay--;
    end
  end

  always @(posedge clk_i) begin
    pop_random <= random_pops && ($urandom_range(0, 2) == 0);
  end

  // Tests
  task automatic commit_after_reset();
    int unsigned release_edge;
    // Request in the first cycle after reset release, held until taken
    @(posedge clk_i);
    rst_ni <= 1'b1;
    release_edge = now;
    axi_write(AddrCommit, 32'd1);
    if (last_write_edge != release_edge + 2) begin
      fail($sformatf(
           "commit taken %0d edges after reset release, expected 2", last_write_edge - release_edge
           ));
    end
    if (last_bresp !== AxiRespOkay) fail("commit after reset refused");
    repeat (InitCycles) @(posedge clk_i);
    if (update_valid) fail("update presented during init");
    init_done <= 1'b1;
    @(posedge clk_i);
    @(posedge clk_i);
    if (!update_valid) fail("update held after init done");
    pop_wanted <= 1'b1;
    @(posedge clk_i);
    pop_wanted <= 1'b0;
    @(posedge clk_i);
  endtask

  task automatic reset_values();
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (access (12'(addr)) != AccessNone) axi_read(12'(addr));
    end
  endtask

  task automatic every_register();
    // Write each register with random data and with all ones, then read all back
    for (int pass = 0; pass < 3; pass++) begin
      for (int unsigned addr = 0; addr <= AddrLast; addr += 4) begin
        if (access (12'(addr)) inside {AccessReadWrite, AccessRead}) begin
          axi_write(12'(addr), (pass == 1) ? 32'hffff_ffff : $urandom);
          if (last_bresp !== AxiRespOkay) fail($sformatf("write %h refused", addr));
        end
      end
      for (int unsigned addr = 0; addr <= AddrLast; addr += 4) begin
        if (access (12'(addr)) != AccessNone) axi_read(12'(addr));
      end
    end
    // Write-only registers read as zero
    axi_write(AddrSeqResync, (32'h1 << SessionCount) - 1);
    axi_write(AddrKill, 32'h0102_0301);
    axi_write(AddrHeartbeat, 32'h1);
    axi_write(AddrMdPeekStart, 32'hffff_ffff);
    foreach (model_reg[addr]) axi_read(addr);
    axi_read(AddrSeqResync);
    axi_read(AddrKill);
    axi_read(AddrHeartbeat);
    axi_read(AddrCommit);
    axi_read(AddrMdPeekStart);
  endtask

  task automatic unlisted_addresses();
    logic [11:0] unlisted[] = '{
        12'h038,
        12'h03c,
        12'h060,
        12'h07c,
        12'h0ac,
        12'h0fc,
        12'h11c,
        12'h1fc,
        12'h238,
        12'h2fc,
        12'h340,
        12'h3fc,
        12'h424,
        12'h4fc,
        12'h30a,
        12'h416,
        12'hffc,
        12'h001,
        12'h042,
        12'h087,
        12'h203,
        12'h800
    };
    foreach (unlisted[index]) begin
      axi_write(unlisted[index], $urandom);
      if (last_bresp !== AxiRespSlverr) fail($sformatf("write %h not refused", unlisted[index]));
      axi_read(unlisted[index]);
      if (last_rresp !== AxiRespSlverr) fail($sformatf("read %h not refused", unlisted[index]));
    end
  endtask

  task automatic kill_refusals();
    // Each refused case, its in-range neighbour, and kills and unkills alike
    logic [31:0] commands[] = '{
        32'h0000_0006,
        32'h0000_0007,
        {16'd0, 8'(SessionCount), 8'h03},
        {16'd0, 8'hff, 8'h02},
        {16'd0, 8'(SessionCount - 1), 8'h03},
        {16'(AccountCount), 8'd0, 8'h05},
        {16'hffff, 8'd0, 8'h04},
        {16'(AccountCount - 1), 8'd0, 8'h05},
        {16'(AccountCount - 1), 8'd0, 8'h04},
        {16'hffff, 8'hff, 8'h01}
    };
    int unsigned refused_before;
    refused_before = kills_refused_seen;
    foreach (commands[index]) begin
      axi_write(AddrKill, commands[index]);
      if ((last_bresp === AxiRespSlverr) != kill_refused(commands[index])) begin
        fail($sformatf("KILL write %h answered %0d", commands[index], last_bresp));
      end
      axi_read(AddrKillsRefused);
    end
    if (kills_refused_seen - refused_before != 6) fail("refused kill cases not all reached");
  endtask

  task automatic read_during_write();
    for (int round = 0; round < 40; round++) begin
      logic [11:0] addr;
      addr = random_listed_addr();
      fork
        axi_write(addr, $urandom);
        axi_read(addr);
      join
      if (last_read_edge != last_write_edge) fail("read and write not in one cycle");
    end
  endtask

  // Account limits below 2^31, so that commits of any kind are queued
  task automatic limits_in_range();
    axi_write(12'h084 + 12'(4 * 2), $urandom >> 1);
    axi_write(12'h084 + 12'(4 * 3), $urandom >> 1);
  endtask

  task automatic queue_full();
    limits_in_range();
    pop_wanted <= 1'b0;
    repeat (4) @(posedge clk_i);
    while (model_queue.size() != 0) begin
      pop_wanted <= 1'b1;
      @(posedge clk_i);
    end
    pop_wanted <= 1'b0;
    axi_write(AddrCommit, 32'd0);
    if (last_bresp !== AxiRespSlverr) fail("kind 0 commit accepted");
    for (int index = 0; index < UpdateQueueDepth; index++) begin
      axi_write(AddrStageIndex, $urandom);
      axi_write(12'h084 + 12'(4 * (index % 8)), (index % 8 inside {2, 3}) ? $urandom >> 1 : $urandom);
      axi_write(AddrCommit, 32'($urandom_range(1, 5)));
      if (last_bresp !== AxiRespOkay) fail($sformatf("commit %0d refused", index));
    end
    expect_status(32'h0000_1800, 32'h0000_1f00);
    axi_write(AddrCommit, 32'd2);
    if (last_bresp !== AxiRespSlverr) fail("commit into a full queue accepted");
    expect_status(32'h0000_1800, 32'h0000_1f00);
    pop_wanted <= 1'b1;
    repeat (3) @(posedge clk_i);
    pop_wanted <= 1'b0;
    @(posedge clk_i);
    expect_status(32'h0000_0500, 32'h0000_1f00);
    axi_write(AddrCommit, 32'd3);
    if (last_bresp !== AxiRespOkay) fail("commit refused with room in the queue");
    axi_read(AddrUpdatesApplied);
  endtask

  task automatic update_delay();
    // Commit into an empty queue and watch the exact edge of presentation
    limits_in_range();
    while (model_queue.size() != 0) begin
      pop_wanted <= 1'b1;
      @(posedge clk_i);
    end
    pop_wanted <= 1'b0;
    for (int round = 0; round < 10; round++) begin
      int unsigned presented_before;
      presented_before = presented_on_time;
      axi_write(AddrStageIndex, $urandom);
      axi_write(AddrCommit, 32'($urandom_range(1, 5)));
      repeat (3) @(posedge clk_i);
      if (presented_on_time == presented_before)
        fail("update not presented UpdateDelay edges after commit");
      pop_wanted <= 1'b1;
      @(posedge clk_i);
      pop_wanted <= 1'b0;
    end
  endtask

  task automatic drain_queue();
    while (model_queue.size() != 0) begin
      pop_wanted <= 1'b1;
      @(posedge clk_i);
    end
    pop_wanted <= 1'b0;
    repeat (2) @(posedge clk_i);
  endtask

  // Account commits with a long or short limit of 2^31 or more are refused and counted, also
  // into a full queue, and the other kinds never look at those words
  task automatic limits_refusal();
    logic [31:0] limits[] = '{32'h7fff_ffff, 32'h8000_0000, 32'hffff_ffff};
    int unsigned refused_before;
    refused_before = limits_refused_seen;
    drain_queue();
    for (int full = 0; full < 2; full++) begin
      if (full) begin
        while (model_queue.size() < UpdateQueueDepth) begin
          axi_write(AddrCommit, 32'd1);
          if (last_bresp !== AxiRespOkay) fail("commit refused while filling the queue");
        end
      end
      foreach (limits[index]) begin
        for (int word = 2; word <= 3; word++) begin
          logic expect_refused;
          axi_write(12'h084 + 12'(4 * 2), (word == 2) ? limits[index] : 32'd1000);
          axi_write(12'h084 + 12'(4 * 3), (word == 3) ? limits[index] : 32'd1000);
          axi_write(AddrCommit, 32'd2);
          expect_refused = full || limits[index][31];
          if ((last_bresp === AxiRespSlverr) != expect_refused) begin
            fail($sformatf("account commit with limit %h in word %0d, full %0d, answered %0d",
                           limits[index], word, full, last_bresp));
          end
          axi_read(AddrLimitsRefused);
          expect_status(full ? 32'h0000_1800 : 32'(model_queue.size()) << 8, 32'h0000_1f00);
        end
      end
      axi_write(12'h084 + 12'(4 * 2), 32'hffff_ffff);
      axi_write(12'h084 + 12'(4 * 3), 32'h8000_0000);
      axi_write(AddrCommit, 32'd1);
      if ((last_bresp === AxiRespSlverr) != full) fail("instrument commit judged by its limits");
      axi_write(AddrCommit, 32'd3);
      if ((last_bresp === AxiRespSlverr) != full) fail("throttle commit judged by its limits");
    end
    if (limits_refused_seen - refused_before != 8) fail("refused limit cases not all reached");
    axi_read(AddrLimitsRefused);
    drain_queue();
  endtask

  // Address before data and data before address, each held until the other comes
  task automatic split_writes();
    for (int round = 0; round < 40; round++) begin
      logic [11:0] addr;
      logic [31:0] data;
      int gap;
      bit address_first;
      bit address_done;
      bit data_done;
      addr = ($urandom_range(0, 3) == 0) ? random_any_addr() : AddrControl + 12'(4 * (round % 2));
      data = $urandom;
      gap = $urandom_range(1, 4);
      address_first = round % 2 == 0;
      address_done = 1'b0;
      data_done = 1'b0;
      if (address_first) begin
        awvalid <= 1'b1;
        awaddr  <= addr;
      end else begin
        wvalid <= 1'b1;
        wdata  <= data;
      end
      for (int cycle = 1; !(address_done && data_done); cycle++) begin
        @(posedge clk_i);
        if (awvalid && awready) begin
          address_done = 1'b1;
          awvalid <= 1'b0;
        end
        if (wvalid && wready) begin
          data_done = 1'b1;
          wvalid <= 1'b0;
        end
        if (cycle == gap) begin
          if (address_first) begin
            wvalid <= 1'b1;
            wdata  <= data;
          end else begin
            awvalid <= 1'b1;
            awaddr  <= addr;
          end
        end
      end
      bready <= 1'b1;
      do @(posedge clk_i); while (!bvalid);
      bready <= 1'b0;
      axi_read(addr);
    end
  endtask

  task automatic init_gate();
    // Commits while init is low are held, then drain in order
    limits_in_range();
    init_done <= 1'b0;
    for (int index = 0; index < 3; index++) begin
      axi_write(AddrStageIndex, $urandom);
      axi_write(AddrCommit, 32'($urandom_range(1, 5)));
    end
    pop_wanted <= 1'b1;
    repeat (10) @(posedge clk_i);
    if (model_queue.size() != 3) fail("updates popped while init was low");
    init_done <= 1'b1;
    repeat (6) @(posedge clk_i);
    pop_wanted <= 1'b0;
  endtask

  // Handshakes at a chosen edge, numbered as the scoreboard numbers them. The request is
  // presented at the falling edge before, where the scoreboard has counted every rising edge,
  // and the channel must be idle so that it is taken at once.
  task automatic write_at(input int unsigned edge_number, input logic [11:0] addr,
                          input logic [31:0] data);
    @(negedge clk_i);
    if (now > edge_number) fail($sformatf("write at edge %0d planned too late", edge_number));
    while (now < edge_number) @(negedge clk_i);
    axi_write(addr, data);
    if (write_seen_edge != edge_number) begin
      fail($sformatf("write taken at edge %0d, planned for %0d", write_seen_edge, edge_number));
    end
  endtask

  task automatic read_at(input int unsigned edge_number, input logic [11:0] addr);
    @(negedge clk_i);
    if (now > edge_number) fail($sformatf("read at edge %0d planned too late", edge_number));
    while (now < edge_number) @(negedge clk_i);
    axi_read(addr);
    if (read_seen_edge != edge_number) begin
      fail($sformatf("read taken at edge %0d, planned for %0d", read_seen_edge, edge_number));
    end
  endtask

  task automatic md_peek_wait();
    while (model_md_busy || md_peek_delay >= 0) @(posedge clk_i);
    @(posedge clk_i);
  endtask

  // Status, price and age as a read after the done edge must return them
  task automatic expect_md_result(input md_peek_result_t result, input bit busy);
    logic [31:0] price;
    logic [31:0] age;
    price = result.valid ? result.price : '0;
    age = result.valid ? {1'b0, result.age} : '0;
    axi_read(AddrMdPeekStatus);
    if (last_rdata !== {29'd0, result.saturated, result.valid, busy}) begin
      fail($sformatf("MD_PEEK_STATUS %h, expected valid %b, saturated %b, busy %b", last_rdata,
                     result.valid, result.saturated, busy));
    end
    axi_read(AddrMdPeekPrice);
    if (last_rdata !== price) fail($sformatf("MD_PEEK_PRICE %h, expected %h", last_rdata, price));
    axi_read(AddrMdPeekAge);
    if (last_rdata !== age) fail($sformatf("MD_PEEK_AGE %h, expected %h", last_rdata, age));
  endtask

  // The edges of one market-data peek with its done at edge w + delay + 2: busy from w, the
  // results and busy clear at the done edge, and every start up to that edge ignored
  task automatic md_peek_edges();
    localparam int unsigned Delay = 10;
    int unsigned start_edge;
    int unsigned done_edge;
    int unsigned requests_before;
    logic [31:0] instrument;
    md_peek_result_t answer;
    md_fixed_delay = Delay;
    md_peek_wait();

    // A read in the cycle of the start returns busy clear, one an edge later busy set
    instrument = $urandom;
    axi_write(AddrMdPeekInstrument, instrument);
    fork
      axi_write(AddrMdPeekStart, $urandom);
      axi_read(AddrMdPeekStatus);
    join
    if (read_seen_edge != write_seen_edge || last_rdata[0] !== 1'b0) begin
      fail("MD_PEEK_STATUS busy set before the edge of the start");
    end
    md_peek_wait();
    start_edge = now + 3;
    fork
      write_at(start_edge, AddrMdPeekStart, $urandom);
      read_at(start_edge + 1, AddrMdPeekStatus);
    join
    if (last_rdata[0] !== 1'b1) fail("MD_PEEK_STATUS busy clear at the edge after the start");
    md_peek_wait();

    // Request instrument as of the start, held while the register is written again
    instrument = $urandom;
    axi_write(AddrMdPeekInstrument, instrument);
    requests_before = md_requests_seen;
    write_at(now + 2, AddrMdPeekStart, $urandom);
    start_edge = write_seen_edge;
    done_edge = start_edge + Delay + 2;
    @(posedge clk_i);
    if (md_peek_instrument !== instrument) fail("market-data peek sent another instrument");
    axi_write(AddrMdPeekInstrument, ~instrument);
    axi_read(AddrMdPeekInstrument);
    if (last_rdata !== ~instrument) fail("MD_PEEK_INSTRUMENT write while busy lost");
    if (md_peek_instrument !== instrument) fail("market-data peek instrument not held");

    // Starts while busy and at the done edge are ignored
    axi_write(AddrMdPeekStart, $urandom);
    write_at(done_edge, AddrMdPeekStart, $urandom);
    answer = md_answer;
    if (md_requests_seen != requests_before + 1) fail("market-data peek start taken while busy");
    expect_md_result(answer, 1'b0);
    md_peek_wait();

    // A read at the done edge shows the old results and busy, one after it the new ones
    for (int offset = 0; offset < 2; offset++) begin
      md_peek_result_t previous;
      previous = model_md_result;
      write_at(now + 2, AddrMdPeekStart, $urandom);
      start_edge = write_seen_edge;
      done_edge = start_edge + Delay + 2;
      read_at(done_edge + offset, AddrMdPeekStatus);
      answer = md_answer;
      if (offset == 0) begin
        if (last_rdata !== {29'd0, previous.saturated, previous.valid, 1'b1}) begin
          fail($sformatf("MD_PEEK_STATUS %h at the done edge", last_rdata));
        end
      end else if (last_rdata !== {29'd0, answer.saturated, answer.valid, 1'b0}) begin
        fail($sformatf("MD_PEEK_STATUS %h after the done edge", last_rdata));
      end
      md_peek_wait();
    end

    // A start at the edge after the done edge is taken
    requests_before = md_requests_seen;
    write_at(now + 2, AddrMdPeekStart, $urandom);
    done_edge = write_seen_edge + Delay + 2;
    write_at(done_edge + 1, AddrMdPeekStart, $urandom);
    repeat (2) @(posedge clk_i);
    if (md_requests_seen != requests_before + 2) fail("start after the done edge not taken");
    md_peek_wait();
    md_fixed_delay = -1;
  endtask

  // Random starts, instruments and answer delays
  task automatic md_peeks();
    for (int round = 0; round < 60; round++) begin
      axi_write(AddrMdPeekInstrument, $urandom);
      axi_write(AddrMdPeekStart, $urandom);
      if ($urandom_range(0, 1) == 0) axi_write(AddrMdPeekStart, $urandom);
      if ($urandom_range(0, 1) == 0) axi_write(AddrMdPeekInstrument, $urandom);
      axi_read(AddrMdPeekStatus);
      repeat ($urandom_range(0, 16)) @(posedge clk_i);
      for (int unsigned addr = AddrMdPeekInstrument; addr <= AddrMdPeekAge; addr += 4) begin
        axi_read(12'(addr));
      end
    end
    md_peek_wait();
  endtask

  // A start presented in the first cycle after the reset is held and taken as any write
  task automatic md_peek_after_reset();
    int unsigned release_edge;
    int unsigned requests_before;
    md_peek_result_t answer;
    md_fixed_delay = 8;
    requests_before = md_requests_seen;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    release_edge = now;
    axi_write(AddrMdPeekStart, $urandom);
    if (last_write_edge != release_edge + 2) begin
      fail($sformatf("MD_PEEK_START taken %0d edges after reset release, expected 2",
                     last_write_edge - release_edge));
    end
    axi_read(AddrMdPeekStatus);
    if (last_rdata !== 32'h1) fail($sformatf("MD_PEEK_STATUS %h after the first start", last_rdata));
    if (md_requests_seen != requests_before + 1 || md_peek_instrument !== '0) begin
      fail("market-data peek after reset without its request");
    end
    md_peek_wait();
    answer = md_answer;
    expect_md_result(answer, 1'b0);
    md_fixed_delay = -1;
  endtask

  // Kinds 4 and 5 are queued like the others, whatever the staged limits. Kinds 0, 6 and 7 are
  // refused and queue nothing.
  task automatic commit_kinds();
    drain_queue();
    axi_write(12'h084 + 12'(4 * 2), 32'hffff_ffff);
    axi_write(12'h084 + 12'(4 * 3), 32'h8000_0000);
    for (int round = 0; round < 4; round++) begin
      for (int kind = 0; kind < 8; kind++) begin
        int unsigned level;
        bit expect_queued;
        level = model_queue.size();
        expect_queued = kind inside {1, 3, 4, 5} && level < UpdateQueueDepth;
        axi_write(AddrStageIndex, $urandom);
        axi_write(12'h084, $urandom);
        axi_write(AddrCommit, 32'(kind));
        if ((last_bresp === AxiRespOkay) != expect_queued) begin
          fail($sformatf("commit of kind %0d at level %0d answered %0d", kind, level, last_bresp));
        end
        expect_status((level + 32'(expect_queued)) << 8, 32'h0000_0f00);
      end
      // Present and pop the head, which the scoreboard compares with the staged words
      while (model_queue.size() != 0) begin
        pop_wanted <= 1'b1;
        @(posedge clk_i);
      end
      pop_wanted <= 1'b0;
      // A full queue refuses kinds 4 and 5 as well
      if (round == 3) begin
        while (model_queue.size() < UpdateQueueDepth) axi_write(AddrCommit, 32'd4);
        axi_write(AddrCommit, 32'd5);
        if (last_bresp !== AxiRespSlverr) fail("clear commit into a full queue accepted");
        axi_write(AddrCommit, 32'd4);
        if (last_bresp !== AxiRespSlverr) fail("maximum-age commit into a full queue accepted");
        drain_queue();
      end
    end
    limits_in_range();
  endtask

  task automatic random_traffic();
    random_pops = 1'b1;
    drive_inputs <= 1'b1;
    for (int operation = 0; operation < RandomOperations; operation++) begin
      logic [11:0] addr;
      case ($urandom_range(
          0, 9
      ))
        0, 1: axi_write(AddrCommit, 32'($urandom_range(0, 7)));
        2, 3, 4: axi_write(random_any_addr(), $urandom);
        5: begin
          addr = random_listed_addr();
          fork
            axi_write(addr, $urandom);
            axi_read(addr);
          join
        end
        default: axi_read(random_any_addr());
      endcase
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(posedge clk_i);
    end
    drive_inputs <= 1'b0;
    random_pops = 1'b0;
    pop_wanted <= 1'b0;
    repeat (4) @(posedge clk_i);
    for (int unsigned addr = 32'h200; addr <= 32'h22c; addr += 4) axi_read(12'(addr));
    for (int unsigned addr = 32'h300; addr <= 32'h33c; addr += 4) axi_read(12'(addr));
    for (int unsigned addr = AddrMdRecords; addr <= AddrLast; addr += 4) axi_read(12'(addr));
    axi_read(AddrUpdatesApplied);
    axi_read(AddrStatus);
  endtask

  task automatic reset_again();
    // Reset in the middle of traffic with every valid held high
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    arvalid <= 1'b1;
    awaddr  <= AddrControl;
    araddr  <= AddrControl;
    wdata   <= 32'h1;
    @(posedge clk_i);
    rst_ni <= 1'b0;
    init_done <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    repeat (5) @(posedge clk_i);
    // Requests cut off by the reset never answer
    expected_b.delete();
    expected_r.delete();
  endtask

  initial begin

    // Readies stay low in reset even with every valid high
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    arvalid <= 1'b1;
    awaddr  <= AddrControl;
    araddr  <= AddrControl;
    repeat (4) @(posedge clk_i);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;

    commit_after_reset();
    reset_values();
    every_register();
    unlisted_addresses();
    kill_refusals();
    read_during_write();
    queue_full();
    update_delay();
    limits_refusal();
    split_writes();
    init_gate();
    peeks();
    commit_kinds();
    md_peek_edges();
    md_peeks();
    random_traffic();
    reset_again();
    md_peek_after_reset();
    reset_again();
    commit_after_reset();
    reset_values();

    repeat (4) @(posedge clk_i);
    if (expected_b.size() != 0 || expected_r.size() != 0) fail("responses missing");
    if (presented_on_time == 0) fail("no update presented at the UpdateDelay edge");
    if (commits_refused == 0) fail("no commit refused");
    if (kills_refused_seen < 6) fail("too few kill writes refused");
    if (limits_refused_seen < 8) fail("too few account commits refused");
    if (fills_saturated_seen == 0) fail("no saturated fill counted");
    if (addresses_held == 0 || data_held == 0) fail("no write address or data held alone");
    if (peeks_done < 20 || peeks_ignored == 0) fail("peek corners not reached");
    if (md_peeks_done < 20 || md_peeks_ignored < 3) fail("market-data peek corners not reached");
    if (md_kinds_queued < 8) fail("too few commits of kinds 4 and 5 queued");
    $display("csr %s: %0d reads, %0d writes, %0d pops, %0d refused commits, %0d peeks", BuildName,
             reads_checked, writes_checked, pops, commits_refused, peeks_done);
    $display("  %0d refused limits, %0d saturated fills, %0d addresses and %0d data held alone",
             limits_refused_seen, fills_saturated_seen, addresses_held, data_held);
    $display("  %0d market-data peeks, %0d ignored, %0d commits of kinds 4 and 5", md_peeks_done,
             md_peeks_ignored, md_kinds_queued);
    if (errors != 0) $error("%0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "time-out");
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

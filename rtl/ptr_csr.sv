// Register file, staging registers and the update queue
//
// An AXI4-Lite slave with one write and one read in flight, whose handshakes ptr_csr_axi
// keeps in registers. A write answers on B from the cycle after it is taken, and a read
// answers on R from the cycle after AR with the value the register held before that edge.
// A COMMIT write pushes the staging registers into an eight-entry queue whose head goes to
// the framer once it is UpdateDelay edges old and init has finished. The slot and market-data
// peeks run in ptr_csr_peek, and a start while one is busy is dropped here.
module ptr_csr
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input  logic                      csr_awvalid_i,
    output logic                      csr_awready_o,
    input  logic [  CsrAddrWidth-1:0] csr_awaddr_i,
    input  logic                      csr_wvalid_i,
    output logic                      csr_wready_o,
    input  logic [  CsrDataWidth-1:0] csr_wdata_i,
    // Every write must set all four strobes, so they are not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CsrDataWidth/8-1:0] csr_wstrb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      csr_bvalid_o,
    input  logic                      csr_bready_i,
    output logic [               1:0] csr_bresp_o,
    input  logic                      csr_arvalid_i,
    output logic                      csr_arready_o,
    input  logic [  CsrAddrWidth-1:0] csr_araddr_i,
    output logic                      csr_rvalid_o,
    input  logic                      csr_rready_i,
    output logic [  CsrDataWidth-1:0] csr_rdata_o,
    output logic [               1:0] csr_rresp_o,

    input logic top_csr_init_done_i,

    output logic        [  SessionCount-1:0] csr_ing_session_enable_o,
    output logic        [  SessionCount-1:0] csr_ing_seq_resync_o,
    output logic                             csr_ing_update_valid_o,
    output update_t                          csr_ing_update_o,
    input  logic                             ing_csr_update_pop_i,
    output logic                             csr_lane_reject_locked_o,
    output tick_class_t [TickClassCount-1:0] csr_lane_tick_o,

    // Kill unit
    output logic                    csr_kill_command_valid_o,
    output logic [CsrDataWidth-1:0] csr_kill_command_o,
    output logic                    csr_kill_heartbeat_o,
    output logic [CsrDataWidth-1:0] csr_kill_watchdog_period_o,
    output logic [            15:0] csr_kill_query_account_o,
    input  logic                    kill_csr_active_i,
    input  logic [CsrDataWidth-1:0] kill_csr_state_i,
    input  logic                    kill_csr_query_result_i,

    // Audit writer
    output logic                      csr_aud_enable_o,
    output logic [AuditAddrWidth-1:0] csr_aud_base_o,
    output logic [  CsrDataWidth-1:0] csr_aud_size_o,
    output logic [  CsrDataWidth-1:0] csr_aud_tail_o,
    output logic                      csr_aud_size_write_o,
    output logic                      csr_aud_control_write_o,
    input  logic [  CsrDataWidth-1:0] aud_csr_head_i,
    input  logic [  CsrDataWidth-1:0] aud_csr_drops_i,
    input  logic                      aud_csr_error_i,

    // Statistics counters, kept by the audit unit
    input logic [StatCount-1:0][CsrDataWidth-1:0] aud_csr_stat_i,

    // Fill that left a position at a bound
    input logic slot_csr_fill_saturated_i,

    // Peek at one account and slot
    output logic          csr_slot_peek_valid_o,
    output peek_request_t csr_slot_peek_o,
    input  logic          slot_csr_peek_done_i,
    input  peek_result_t  slot_csr_peek_i,

    // Market-data peek and counters
    output logic                                                csr_mdp_peek_valid_o,
    output logic            [           31:0]                   csr_mdp_peek_instrument_o,
    input  logic                                                mdp_csr_peek_done_i,
    input  md_peek_result_t                                     mdp_csr_peek_i,
    input  logic            [MdStatCount-1:0][CsrDataWidth-1:0] aud_csr_md_stat_i
);

  localparam int unsigned WordShift = 2;
  localparam int unsigned WordWidth = CsrAddrWidth - WordShift;
  localparam int unsigned TickIndexWidth = $clog2(TickClassCount);
  localparam int unsigned StageIndexBits = $clog2(StageWordCount);

  // Register fields
  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusKillActive = 1;
  localparam int unsigned StatusKillPin = 2;
  localparam int unsigned StatusLevelLsb = 8;
  localparam int unsigned StatusFull = 12;
  localparam int unsigned ShiftLowLsb = 0;
  localparam int unsigned ShiftHighLsb = 8;
  localparam int unsigned KillQueryWidth = 16;
  localparam int unsigned KillScopeLsb = 1;
  localparam int unsigned KillScopeWidth = 2;
  localparam int unsigned KillScopeAll = 0;
  localparam int unsigned KillScopeSession = 1;
  localparam int unsigned KillScopeAccount = 2;
  localparam int unsigned KillSessionLsb = 8;
  localparam int unsigned KillSessionWidth = 8;
  localparam int unsigned KillAccountLsb = 16;
  localparam int unsigned KillAccountWidth = 16;
  localparam int unsigned KillStatePin = 1;
  localparam int unsigned StageLongLimit = 2;
  localparam int unsigned StageShortLimit = 3;
  localparam int unsigned UpdateKindWidth = $bits(update_kind_e);
  localparam int unsigned AuditControlError = 1;
  localparam int unsigned PeekStatusBusy = 0;
  localparam int unsigned PeekStatusFound = 1;
  localparam int unsigned MdPeekStatusValid = 1;
  localparam int unsigned MdPeekStatusSaturated = 2;

  localparam logic [CsrDataWidth-1:0] BuildValue = {
    16'(DataWidth), 8'(SessionCount), 8'(LaneCount)
  };
  localparam logic [CsrDataWidth-1:0] Size0Value = {16'(InstrumentCount), 16'(AccountCount)};
  localparam logic [CsrDataWidth-1:0] Size1Value = CsrDataWidth'(SlotCount);

  // Register groups at consecutive words
  localparam logic [CsrAddrWidth-1:0] RegTickLast = RegTickBase + 12'((TickClassCount * 2 - 1) * 4);
  localparam logic [CsrAddrWidth-1:0] RegStageLast = RegStageData + 12'((StageWordCount - 1) * 4);
  localparam logic [CsrAddrWidth-1:0] RegStatLast = RegStatBase + 12'((StatCount - 1) * 4);
  localparam logic [CsrAddrWidth-1:0] RegPeekLast = RegPeekResult + 12'((PeekResultWords - 1) * 4);
  localparam logic [CsrAddrWidth-1:0] RegMdStatLast = RegMdRecords + 12'((MdStatCount - 1) * 4);

  // Address decode, shared by both channels
  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelBuild,
    SelSize0,
    SelSize1,
    SelStatus,
    SelControl,
    SelSessionEnable,
    SelSeqResync,
    SelKill,
    SelKillState,
    SelWatchdogPeriod,
    SelHeartbeat,
    SelKillQuery,
    SelKillQueryResult,
    SelTickThreshold,
    SelTickShift,
    SelStageIndex,
    SelStageData,
    SelCommit,
    SelUpdatesApplied,
    SelAuditControl,
    SelAuditBaseLow,
    SelAuditBaseHigh,
    SelAuditSize,
    SelAuditHead,
    SelAuditTail,
    SelAuditDrops,
    SelStat,
    SelKillsRefused,
    SelLimitsRefused,
    SelFillsSaturated,
    SelPeekAccount,
    SelPeekInstrument,
    SelPeekStart,
    SelPeekStatus,
    SelPeekResult,
    SelMdStat,
    SelMdPeekInstrument,
    SelMdPeekStart,
    SelMdPeekStatus,
    SelMdPeekPrice,
    SelMdPeekAge
  } select_e;

  localparam int unsigned OffsetWidth = $clog2(
      (StatCount > PeekResultWords) ? StatCount : PeekResultWords
  );

  typedef struct packed {
    select_e select;
    logic [OffsetWidth-1:0] offset;
  } decode_t;

  // Offset is the word index inside a register group
  function automatic decode_t decode(input logic [CsrAddrWidth-1:0] addr);
    decode_t result;
    logic [WordWidth-1:0] word;
    logic [OffsetWidth-1:0] tick_distance;
    logic [OffsetWidth-1:0] stage_distance;
    logic [OffsetWidth-1:0] stat_distance;
    logic [OffsetWidth-1:0] peek_distance;
    logic [OffsetWidth-1:0] md_stat_distance;

    word = addr[CsrAddrWidth-1:WordShift];
    tick_distance = OffsetWidth'((word - RegTickBase[CsrAddrWidth-1:WordShift]) >> 1);
    stage_distance = OffsetWidth'(word - RegStageData[CsrAddrWidth-1:WordShift]);
    stat_distance = OffsetWidth'(word - RegStatBase[CsrAddrWidth-1:WordShift]);
    peek_distance = OffsetWidth'(word - RegPeekResult[CsrAddrWidth-1:WordShift]);
    md_stat_distance = OffsetWidth'(word - RegMdRecords[CsrAddrWidth-1:WordShift]);
    result.offset = '0;
    unique case (addr)
      RegId: result.select = SelId;
      RegBuild: result.select = SelBuild;
      RegSize0: result.select = SelSize0;
      RegSize1: result.select = SelSize1;
      RegStatus: result.select = SelStatus;
      RegControl: result.select = SelControl;
      RegSessionEnable: result.select = SelSessionEnable;
      RegSeqResync: result.select = SelSeqResync;
      RegKill: result.select = SelKill;
      RegKillState: result.select = SelKillState;
      RegWatchdogPeriod: result.select = SelWatchdogPeriod;
      RegHeartbeat: result.select = SelHeartbeat;
      RegKillQuery: result.select = SelKillQuery;
      RegKillQueryResult: result.select = SelKillQueryResult;
      RegStageIndex: result.select = SelStageIndex;
      RegCommit: result.select = SelCommit;
      RegUpdateApplied: result.select = SelUpdatesApplied;
      RegAuditControl: result.select = SelAuditControl;
      RegAuditBaseLow: result.select = SelAuditBaseLow;
      RegAuditBaseHigh: result.select = SelAuditBaseHigh;
      RegAuditSize: result.select = SelAuditSize;
      RegAuditHead: result.select = SelAuditHead;
      RegAuditTail: result.select = SelAuditTail;
      RegAuditDrops: result.select = SelAuditDrops;
      RegKillsRefused: result.select = SelKillsRefused;
      RegLimitsRefused: result.select = SelLimitsRefused;
      RegFillsSaturated: result.select = SelFillsSaturated;
      RegPeekAccount: result.select = SelPeekAccount;
      RegPeekInstrument: result.select = SelPeekInstrument;
      RegPeekStart: result.select = SelPeekStart;
      RegPeekStatus: result.select = SelPeekStatus;
      RegMdPeekInstrument: result.select = SelMdPeekInstrument;
      RegMdPeekStart: result.select = SelMdPeekStart;
      RegMdPeekStatus: result.select = SelMdPeekStatus;
      RegMdPeekPrice: result.select = SelMdPeekPrice;
      RegMdPeekAge: result.select = SelMdPeekAge;
      default: result.select = SelNone;
    endcase

    if (addr[WordShift-1:0] == '0) begin
      if (addr >= RegTickBase && addr <= RegTickLast) begin
        result.select = addr[WordShift] ? SelTickShift : SelTickThreshold;
        result.offset = tick_distance;
      end
      if (addr >= RegStageData && addr <= RegStageLast) begin
        result.select = SelStageData;
        result.offset = stage_distance;
      end
      if (addr >= RegStatBase && addr <= RegStatLast) begin
        result.select = SelStat;
        result.offset = stat_distance;
      end
      if (addr >= RegPeekResult && addr <= RegPeekLast) begin
        result.select = SelPeekResult;
        result.offset = peek_distance;
      end
      if (addr >= RegMdRecords && addr <= RegMdStatLast) begin
        result.select = SelMdStat;
        result.offset = md_stat_distance;
      end
    end
    return result;
  endfunction

  // Write channel
  decode_t                                              write_decoded;
  logic                                                 write_fire;
  logic                                                 write_error;
  logic                                                 commit_kind_known;
  logic         [   CsrAddrWidth-1:0]                   write_address;
  logic         [   CsrDataWidth-1:0]                   write_data;
  logic                                                 commit_fire;
  logic                                                 kill_refused;
  logic                                                 kill_refused_fire;
  logic                                                 limits_refused;
  logic                                                 limits_refused_fire;
  logic         [QueueLevelWidth-1:0]                   queue_level;
  logic                                                 queue_full;
  logic         [ StageWordCount-1:0][CsrDataWidth-1:0] stage_data;
  update_kind_e                                         commit_kind;

  // Read channel
  decode_t                                              read_decoded;
  logic         [   CsrAddrWidth-1:0]                   read_address;
  logic                                                 read_error;
  logic         [   CsrDataWidth-1:0]                   read_data;

  ptr_csr_axi u_axi (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rst_pin_ni             (rst_pin_ni),
      .csr_awvalid_i          (csr_awvalid_i),
      .csr_awready_o          (csr_awready_o),
      .csr_awaddr_i           (csr_awaddr_i),
      .csr_wvalid_i           (csr_wvalid_i),
      .csr_wready_o           (csr_wready_o),
      .csr_wdata_i            (csr_wdata_i),
      .csr_bvalid_o           (csr_bvalid_o),
      .csr_bready_i           (csr_bready_i),
      .csr_bresp_o            (csr_bresp_o),
      .csr_arvalid_i          (csr_arvalid_i),
      .csr_arready_o          (csr_arready_o),
      .csr_araddr_i           (csr_araddr_i),
      .csr_rvalid_o           (csr_rvalid_o),
      .csr_rready_i           (csr_rready_i),
      .csr_rdata_o            (csr_rdata_o),
      .csr_rresp_o            (csr_rresp_o),
      .axi_csr_write_o        (write_fire),
      .axi_csr_write_address_o(write_address),
      .axi_csr_write_data_o   (write_data),
      .csr_axi_write_error_i  (write_error),
      .axi_csr_read_address_o (read_address),
      .csr_axi_read_data_i    (read_data),
      .csr_axi_read_error_i   (read_error)
  );

  assign write_decoded = decode(write_address);
  assign commit_kind   = update_kind_e'(write_data[UpdateKindWidth-1:0]);

  // Kinds 0, 6 and 7 are refused
  always_comb begin
    unique case (commit_kind)
      UpdInstrument, UpdAccount, UpdThrottle, UpdMdMaxAge, UpdMdClear: commit_kind_known = 1'b1;
      default: commit_kind_known = 1'b0;
    endcase
  end

  // An account commit whose long or short limit has bit 31 set is refused, because the
  // position is a signed 32-bit value that such a limit would let fills wrap
  assign limits_refused = (commit_kind == UpdAccount)
      && (stage_data[StageLongLimit][CsrDataWidth-1] || stage_data[StageShortLimit][CsrDataWidth-1]);

  // A KILL write with scope 3, or naming a session or account past the table, is refused
  always_comb begin
    unique case (write_data[KillScopeLsb+:KillScopeWidth])
      KillScopeWidth'(KillScopeAll): kill_refused = 1'b0;
      KillScopeWidth'(KillScopeSession):
      kill_refused = 32'(write_data[KillSessionLsb+:KillSessionWidth]) >= SessionCount;
      KillScopeWidth'(KillScopeAccount):
      kill_refused = 32'(write_data[KillAccountLsb+:KillAccountWidth]) >= AccountCount;
      default: kill_refused = 1'b1;
    endcase
  end

  always_comb begin
    write_error = 1'b0;
    if (write_decoded.select == SelNone) begin
      write_error = 1'b1;
    end else if (write_decoded.select == SelCommit) begin
      write_error = queue_full || !commit_kind_known || limits_refused;
    end else if (write_decoded.select == SelKill) begin
      write_error = kill_refused;
    end
  end

  assign commit_fire = write_fire && (write_decoded.select == SelCommit) && !write_error;
  assign kill_refused_fire = write_fire && (write_decoded.select == SelKill) && kill_refused;
  assign limits_refused_fire = write_fire && (write_decoded.select == SelCommit) && limits_refused;


  // Write strobes
  logic write_control;
  logic write_session_enable;
  logic write_seq_resync;
  logic write_kill;
  logic write_watchdog_period;
  logic write_heartbeat;
  logic write_kill_query;
  logic write_stage_index;
  logic write_audit_control;
  logic write_audit_base_low;
  logic write_audit_base_high;
  logic write_audit_size;
  logic write_audit_tail;
  logic write_peek_account;
  logic write_peek_instrument;
  logic write_peek_start;
  logic write_md_instrument;
  logic write_md_start;
  logic [TickClassCount-1:0] write_tick_threshold;
  logic [TickClassCount-1:0] write_tick_shift;
  logic [StageWordCount-1:0] write_stage_data;

  always_comb begin
    write_control         = write_fire && (write_decoded.select == SelControl);
    write_session_enable  = write_fire && (write_decoded.select == SelSessionEnable);
    write_seq_resync      = write_fire && (write_decoded.select == SelSeqResync);
    write_kill            = write_fire && (write_decoded.select == SelKill) && !kill_refused;
    write_watchdog_period = write_fire && (write_decoded.select == SelWatchdogPeriod);
    write_heartbeat       = write_fire && (write_decoded.select == SelHeartbeat);
    write_kill_query      = write_fire && (write_decoded.select == SelKillQuery);
    write_stage_index     = write_fire && (write_decoded.select == SelStageIndex);
    write_audit_control   = write_fire && (write_decoded.select == SelAuditControl);
    write_audit_base_low  = write_fire && (write_decoded.select == SelAuditBaseLow);
    write_audit_base_high = write_fire && (write_decoded.select == SelAuditBaseHigh);
    write_audit_size      = write_fire && (write_decoded.select == SelAuditSize);
    write_audit_tail      = write_fire && (write_decoded.select == SelAuditTail);
    write_peek_account    = write_fire && (write_decoded.select == SelPeekAccount);
    write_peek_instrument = write_fire && (write_decoded.select == SelPeekInstrument);
    write_peek_start      = write_fire && (write_decoded.select == SelPeekStart);
    write_md_instrument   = write_fire && (write_decoded.select == SelMdPeekInstrument);
    write_md_start        = write_fire && (write_decoded.select == SelMdPeekStart);
    for (int unsigned index = 0; index < TickClassCount; index++) begin
      write_tick_threshold[index] = write_fire && (write_decoded.select == SelTickThreshold) &&
          (write_decoded.offset == OffsetWidth'(index));
      write_tick_shift[index] = write_fire && (write_decoded.select == SelTickShift) &&
          (write_decoded.offset == OffsetWidth'(index));
    end
    for (int unsigned index = 0; index < StageWordCount; index++) begin
      write_stage_data[index] = write_fire && (write_decoded.select == SelStageData) &&
          (write_decoded.offset == OffsetWidth'(index));
    end
  end

  // Control and session registers
  logic                             control_reject_locked_q;
  logic        [  SessionCount-1:0] session_enable_q;
  logic        [  SessionCount-1:0] seq_resync_q;
  tick_class_t [TickClassCount-1:0] tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_reject_locked_q <= 1'b0;
    end else if (write_control) begin
      control_reject_locked_q <= write_data[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_enable_q <= '0;
    end else if (write_session_enable) begin
      session_enable_q <= write_data[SessionCount-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_resync_q <= '0;
    end else begin
      seq_resync_q <= write_seq_resync ? write_data[SessionCount-1:0] : '0;
    end
  end

  for (genvar index = 0; index < TickClassCount; index++) begin : g_tick
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_q[index].threshold <= '0;
      end else if (write_tick_threshold[index]) begin
        tick_q[index].threshold <= write_data;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_q[index].low_shift  <= '0;
        tick_q[index].high_shift <= '0;
      end else if (write_tick_shift[index]) begin
        tick_q[index].low_shift  <= write_data[ShiftLowLsb+:ShiftWidth];
        tick_q[index].high_shift <= write_data[ShiftHighLsb+:ShiftWidth];
      end
    end
  end

  assign csr_ing_session_enable_o = session_enable_q;
  assign csr_ing_seq_resync_o     = seq_resync_q;
  assign csr_lane_reject_locked_o = control_reject_locked_q;
  assign csr_lane_tick_o          = tick_q;

  // Kill and watchdog registers
  logic                      kill_command_valid_q;
  logic [  CsrDataWidth-1:0] kill_command_q;
  logic                      heartbeat_q;
  logic [  CsrDataWidth-1:0] watchdog_period_q;
  logic [KillQueryWidth-1:0] kill_query_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_command_valid_q <= 1'b0;
      heartbeat_q          <= 1'b0;
    end else begin
      kill_command_valid_q <= write_kill;
      heartbeat_q          <= write_heartbeat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_command_q <= '0;
    end else if (write_kill) begin
      kill_command_q <= write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_period_q <= '0;
    end else if (write_watchdog_period) begin
      watchdog_period_q <= write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_query_q <= '0;
    end else if (write_kill_query) begin
      kill_query_q <= write_data[KillQueryWidth-1:0];
    end
  end

  // Refused writes and saturated fills
  logic [CsrDataWidth-1:0] kills_refused_q;
  logic [CsrDataWidth-1:0] limits_refused_q;
  logic [CsrDataWidth-1:0] fills_saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kills_refused_q <= '0;
    end else if (kill_refused_fire) begin
      kills_refused_q <= kills_refused_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_refused_q <= '0;
    end else if (limits_refused_fire) begin
      limits_refused_q <= limits_refused_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fills_saturated_q <= '0;
    end else if (slot_csr_fill_saturated_i) begin
      fills_saturated_q <= fills_saturated_q + 1'b1;
    end
  end

  assign csr_kill_command_valid_o   = kill_command_valid_q;
  assign csr_kill_command_o         = kill_command_q;
  assign csr_kill_heartbeat_o       = heartbeat_q;
  assign csr_kill_watchdog_period_o = watchdog_period_q;
  assign csr_kill_query_account_o   = kill_query_q;

  // Audit registers
  logic                    audit_enable_q;
  logic [CsrDataWidth-1:0] audit_base_low_q;
  logic [CsrDataWidth-1:0] audit_base_high_q;
  logic [CsrDataWidth-1:0] audit_size_q;
  logic [CsrDataWidth-1:0] audit_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_enable_q <= 1'b0;
    end else if (write_audit_control) begin
      audit_enable_q <= write_data[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_base_low_q <= '0;
    end else if (write_audit_base_low) begin
      audit_base_low_q <= write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_base_high_q <= '0;
    end else if (write_audit_base_high) begin
      audit_base_high_q <= write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_size_q <= '0;
    end else if (write_audit_size) begin
      audit_size_q <= write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_tail_q <= '0;
    end else if (write_audit_tail) begin
      audit_tail_q <= write_data;
    end
  end

  assign csr_aud_enable_o = audit_enable_q;
  assign csr_aud_base_o = {audit_base_high_q, audit_base_low_q};
  assign csr_aud_size_o = audit_size_q;
  assign csr_aud_tail_o = audit_tail_q;
  assign csr_aud_size_write_o = write_audit_size;
  assign csr_aud_control_write_o = write_audit_control;

  // Peek registers. A start while that peek is busy is ignored, also at the edge that clears
  // busy.
  logic            [PeekAccountWidth-1:0]                   peek_account;
  logic            [    CsrDataWidth-1:0]                   peek_instrument;
  logic                                                     peek_busy;
  logic                                                     peek_found;
  logic            [ PeekResultWords-1:0][CsrDataWidth-1:0] peek_words;
  logic                                                     peek_start;
  logic            [    CsrDataWidth-1:0]                   md_peek_instrument;
  logic                                                     md_peek_busy;
  md_peek_result_t                                          md_peek_result;
  logic                                                     md_peek_start;

  assign peek_start = write_peek_start && !peek_busy;
  assign md_peek_start = write_md_start && !md_peek_busy;

  ptr_csr_peek u_peek (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .csr_peek_account_write_i      (write_peek_account),
      .csr_peek_instrument_write_i   (write_peek_instrument),
      .csr_peek_start_i              (peek_start),
      .csr_md_peek_instrument_write_i(write_md_instrument),
      .csr_md_peek_start_i           (md_peek_start),
      .csr_wdata_i                   (write_data),
      .csr_slot_peek_valid_o         (csr_slot_peek_valid_o),
      .csr_slot_peek_o               (csr_slot_peek_o),
      .slot_csr_peek_done_i          (slot_csr_peek_done_i),
      .slot_csr_peek_i               (slot_csr_peek_i),
      .csr_mdp_peek_valid_o          (csr_mdp_peek_valid_o),
      .csr_mdp_peek_instrument_o     (csr_mdp_peek_instrument_o),
      .mdp_csr_peek_done_i           (mdp_csr_peek_done_i),
      .mdp_csr_peek_i                (mdp_csr_peek_i),
      .peek_csr_account_o            (peek_account),
      .peek_csr_instrument_o         (peek_instrument),
      .peek_csr_busy_o               (peek_busy),
      .peek_csr_found_o              (peek_found),
      .peek_csr_words_o              (peek_words),
      .peek_csr_md_instrument_o      (md_peek_instrument),
      .peek_csr_md_busy_o            (md_peek_busy),
      .peek_csr_md_result_o          (md_peek_result)
  );

  // Staging registers and update queue
  logic [StageIndexWidth-1:0] stage_index;
  logic [   CsrDataWidth-1:0] updates_applied;

  ptr_csr_update u_update (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .csr_update_stage_index_write_i(write_stage_index),
      .csr_update_stage_data_write_i (write_stage_data),
      .csr_update_commit_i           (commit_fire),
      .csr_update_commit_kind_i      (commit_kind),
      .csr_wdata_i                   (write_data),
      .top_csr_init_done_i           (top_csr_init_done_i),
      .ing_csr_update_pop_i          (ing_csr_update_pop_i),
      .csr_ing_update_valid_o        (csr_ing_update_valid_o),
      .csr_ing_update_o              (csr_ing_update_o),
      .update_csr_level_o            (queue_level),
      .update_csr_full_o             (queue_full),
      .update_csr_stage_index_o      (stage_index),
      .update_csr_stage_data_o       (stage_data),
      .update_csr_applied_o          (updates_applied)
  );

  // Read data, from the registers as they stand before the read's edge
  logic [CsrDataWidth-1:0] status_value;

  assign read_decoded = decode(read_address);

  always_comb begin
    status_value                                  = '0;
    status_value[StatusInitDone]                  = top_csr_init_done_i;
    status_value[StatusKillActive]                = kill_csr_active_i;
    status_value[StatusKillPin]                   = kill_csr_state_i[KillStatePin];
    status_value[StatusLevelLsb+:QueueLevelWidth] = queue_level;
    status_value[StatusFull]                      = queue_full;
  end

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique case (read_decoded.select)
      SelId: read_data = IdValue;
      SelBuild: read_data = BuildValue;
      SelSize0: read_data = Size0Value;
      SelSize1: read_data = Size1Value;
      SelStatus: read_data = status_value;
      SelControl: read_data[0] = control_reject_locked_q;
      SelSessionEnable: read_data[SessionCount-1:0] = session_enable_q;
      SelKillState: read_data = kill_csr_state_i;
      SelWatchdogPeriod: read_data = watchdog_period_q;
      SelKillQuery: read_data[KillQueryWidth-1:0] = kill_query_q;
      SelKillQueryResult: read_data[0] = kill_csr_query_result_i;
      SelTickThreshold: read_data = tick_q[read_decoded.offset[TickIndexWidth-1:0]].threshold;
      SelTickShift: begin
        read_data[ShiftLowLsb+:ShiftWidth]  = tick_q[read_decoded.offset[TickIndexWidth-1:0]].low_shift;
        read_data[ShiftHighLsb+:ShiftWidth] = tick_q[read_decoded.offset[TickIndexWidth-1:0]].high_shift;
      end
      SelStageIndex: read_data[StageIndexWidth-1:0] = stage_index;
      SelStageData: read_data = stage_data[read_decoded.offset[StageIndexBits-1:0]];
      SelUpdatesApplied: read_data = updates_applied;
      SelAuditControl: begin
        read_data[0] = audit_enable_q;
        read_data[AuditControlError] = aud_csr_error_i;
      end
      SelAuditBaseLow: read_data = audit_base_low_q;
      SelAuditBaseHigh: read_data = audit_base_high_q;
      SelAuditSize: read_data = audit_size_q;
      SelAuditHead: read_data = aud_csr_head_i;
      SelAuditTail: read_data = audit_tail_q;
      SelAuditDrops: read_data = aud_csr_drops_i;
      SelKillsRefused: read_data = kills_refused_q;
      SelLimitsRefused: read_data = limits_refused_q;
      SelFillsSaturated: read_data = fills_saturated_q;
      SelStat: begin
        // The decoder only selects existing counters, the guard keeps the index in range
        if (32'(read_decoded.offset) < StatCount) begin
          read_data = aud_csr_stat_i[read_decoded.offset];
        end
      end
      SelPeekAccount: read_data[PeekAccountWidth-1:0] = peek_account;
      SelPeekInstrument: read_data = peek_instrument;
      SelPeekStatus: begin
        read_data[PeekStatusBusy]  = peek_busy;
        read_data[PeekStatusFound] = peek_found;
      end
      SelPeekResult: begin
        if (32'(read_decoded.offset) < PeekResultWords) begin
          read_data = peek_words[read_decoded.offset];
        end
      end
      SelMdStat: begin
        if (32'(read_decoded.offset) < MdStatCount) begin
          read_data = aud_csr_md_stat_i[read_decoded.offset];
        end
      end
      SelMdPeekInstrument: read_data = md_peek_instrument;
      SelMdPeekStatus: begin
        read_data[PeekStatusBusy]        = md_peek_busy;
        read_data[MdPeekStatusValid]     = md_peek_result.valid;
        read_data[MdPeekStatusSaturated] = md_peek_result.saturated;
      end
      SelMdPeekPrice: read_data = md_peek_result.price;
      SelMdPeekAge: read_data[MdAgeWidth-1:0] = md_peek_result.age;
      SelSeqResync, SelKill, SelHeartbeat, SelCommit, SelPeekStart, SelMdPeekStart: read_data = '0;
      default: read_error = 1'b1;
    endcase
  end

endmodule

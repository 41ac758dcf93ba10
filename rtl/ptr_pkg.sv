// Shared types, formats and constants
package ptr_pkg;

  import ptr_cfg_pkg::*;

  // Widths
  localparam int unsigned LaneWidth = 128;
  localparam int unsigned LaneBytes = LaneWidth / 8;
  localparam int unsigned KeepWidth = DataWidth / 8;
  localparam int unsigned MaxEntries = 256;
  localparam int unsigned EntryIndexWidth = 8;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned BeatIndexWidth = 9;
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned PriceWidth = 32;
  localparam int unsigned QtyWidth = 16;
  localparam int unsigned MultiplierWidth = 16;
  localparam int unsigned NotionalWidth = 64;
  localparam int unsigned HeadroomWidth = 64;
  localparam int unsigned LimitWidth = 32;
  localparam int unsigned VersionWidth = 32;
  localparam int unsigned SessionWidth = (SessionCount > 1) ? $clog2(SessionCount) : 1;
  localparam int unsigned AccountWidth = $clog2(AccountCount);
  localparam int unsigned InstrumentWidth = $clog2(InstrumentCount);
  localparam int unsigned SlotWidth = $clog2(SlotCount);
  localparam int unsigned OrderWidth = $clog2(OrderCount);
  localparam int unsigned MsgTagWidth = 8;
  localparam int unsigned TickClassCount = 4;
  localparam int unsigned ShiftWidth = 5;

  // Market-data port and reference-price table. The age unit and the saturation value are
  // defaults of ptr_top parameters, which a test build may shorten.
  localparam int unsigned MdDataWidth = 64;
  localparam int unsigned MdInstrumentWidth = 24;
  localparam int unsigned MdTableRows = 128;
  localparam int unsigned MdRowWidth = $clog2(MdTableRows);
  localparam int unsigned MdSweepCycles = MdTableRows;
  localparam int unsigned MdAgeWidth = 31;
  localparam int unsigned MdAgeUnitLog2 = 14;
  localparam logic [MdAgeWidth-1:0] MdAgeLimit = '1;
  localparam int unsigned MdFlagClear = 0;

  // Fixed latencies in clock cycles
  localparam int unsigned LatencyNeutralize = 12;
  localparam int unsigned LatencyRelease = 6;
  localparam int unsigned StageIngest = 1;
  localparam int unsigned StageLookup = 2;
  localparam int unsigned StageResolve = 3;
  localparam int unsigned StageSum = 4;
  localparam int unsigned StageSelect = 5;

  // Egress buffer, notice queue and update queue
  localparam int unsigned EgressBytes = 16384;
  localparam int unsigned EgressDepth = EgressBytes / KeepWidth;
  localparam int unsigned EgressCreditLimit = EgressDepth - 32;
  localparam int unsigned NoticeWidth = DataWidth;
  localparam int unsigned NoticeDepth = 16;
  localparam int unsigned NoticeCreditLimit = NoticeDepth - 8;
  localparam int unsigned UpdateQueueDepth = 8;
  localparam int unsigned UpdateDelay = 2;
  localparam int unsigned QueueLevelWidth = $clog2(UpdateQueueDepth + 1);
  localparam int unsigned StageWordCount = 8;
  localparam int unsigned StageIndexWidth = 16;

  // Report stream, as wide as the order streams. A report is 32 bytes, two
  // beats in the small build and the low half of one beat in the large build.
  localparam int unsigned ReportWidth = DataWidth;
  localparam int unsigned ReportRecordBytes = 32;
  localparam int unsigned ReportBeats = (ReportRecordBytes * 8 + DataWidth - 1) / DataWidth;
  localparam int unsigned ReportApplyDelay = 8;

  // Audit master
  localparam int unsigned AuditDataWidth = 128;
  localparam int unsigned AuditAddrWidth = 64;
  localparam int unsigned AuditRecordBeats = 4;
  localparam int unsigned AuditRecordDepth = 8;

  // AXI4-Lite
  localparam int unsigned CsrAddrWidth = 12;
  localparam int unsigned CsrDataWidth = 32;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // Message types
  typedef enum logic [7:0] {
    MsgNone       = 8'h00,
    MsgNewOrder   = 8'h01,
    MsgCancel     = 8'h02,
    MsgReplace    = 8'h03,
    MsgMassQuote  = 8'h04,
    MsgMassCancel = 8'h05
  } msg_type_e;

  // Reason codes, message level then entry level
  typedef enum logic [7:0] {
    RsnNone       = 8'h00,
    RsnType       = 8'h01,
    RsnLength     = 8'h02,
    RsnSession    = 8'h03,
    RsnSequence   = 8'h04,
    RsnAccount    = 8'h05,
    RsnKill       = 8'h06,
    RsnThrottle   = 8'h07,
    RsnFence      = 8'h08,
    RsnDuplicate  = 8'h09,
    RsnUnknownId  = 8'h0a,
    RsnEntry      = 8'h0b,
    RsnInstrument = 8'h10,
    RsnRestricted = 8'h11,
    RsnCrossed    = 8'h12,
    RsnLocked     = 8'h13,
    RsnQuantity   = 8'h14,
    RsnCollar     = 8'h15,
    RsnTick       = 8'h16,
    RsnNotional   = 8'h17,
    RsnCapacity   = 8'h18,
    RsnLong       = 8'h19,
    RsnShort      = 8'h1a,
    RsnGross      = 8'h1b,
    RsnSide       = 8'h1c,
    RsnReference  = 8'h1d
  } reason_e;

  typedef enum logic {
    ModeNeutralize = 1'b0,
    ModeRejectMessage = 1'b1
  } acct_mode_e;

  typedef enum logic [7:0] {
    RptNone   = 8'h00,
    RptAck    = 8'h01,
    RptFill   = 8'h02,
    RptCancel = 8'h03,
    RptReject = 8'h04
  } report_type_e;

  typedef enum logic [2:0] {
    UpdNone       = 3'd0,
    UpdInstrument = 3'd1,
    UpdAccount    = 3'd2,
    UpdThrottle   = 3'd3,
    UpdMdMaxAge   = 3'd4,
    UpdMdClear    = 3'd5
  } update_kind_e;

  // Wire formats, little-endian, so the first byte sits in the low bits
  typedef struct packed {
    logic [31:0] client_id;
    logic [15:0] flags;
    logic [15:0] account;
    logic [31:0] seq_num;
    logic [15:0] count;
    logic [7:0]  session;
    logic [7:0]  msg_type;
  } msg_header_t;

  typedef struct packed {
    logic [15:0] ask_qty;
    logic [15:0] bid_qty;
    logic signed [31:0] ask_px;
    logic signed [31:0] bid_px;
    logic [31:0] instrument;
  } quote_entry_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [7:0] flags;
    logic [7:0] side;
    logic [15:0] qty;
    logic signed [31:0] price;
    logic [31:0] instrument;
  } order_entry_t;

  typedef struct packed {
    logic [95:0] reserved;
    logic [31:0] ref_id;
    logic [31:0] price;
    logic [15:0] qty;
    logic [7:0]  kind;
    logic [7:0]  side;
    logic [31:0] instrument;
    logic [15:0] account;
    logic [7:0]  session;
    logic [7:0]  rpt_type;
  } report_t;

  typedef struct packed {
    logic [31:0] client_id;
    logic [7:0]  flags;
    logic [7:0]  reason;
    logic [15:0] account;
    logic [31:0] seq_num;
    logic [15:0] count;
    logic [7:0]  session;
    logic [7:0]  msg_type;
  } notice_header_t;

  localparam int unsigned NoticeFlagNeutralized = 0;
  localparam int unsigned NoticeFlagDropped = 1;
  localparam int unsigned NoticeFlagAborted = 2;
  localparam logic [15:0] HeaderFlagInjected = 16'h8000;

  // Market-data record, one per beat
  typedef struct packed {
    logic signed [PriceWidth-1:0] price;
    logic [7:0] flags;
    logic [MdInstrumentWidth-1:0] instrument;
  } md_record_t;

  // Reference-price word of one instrument, one RAM word
  typedef struct packed {
    logic valid;
    logic [MdAgeWidth-1:0] stamp;
    logic signed [PriceWidth-1:0] price;
  } md_word_t;

  // Market-data peek result
  typedef struct packed {
    logic valid;
    logic saturated;
    logic signed [PriceWidth-1:0] price;
    logic [MdAgeWidth-1:0] age;
  } md_peek_result_t;

  // Table records
  typedef struct packed {
    logic valid;
    logic md_collar;
    logic restricted;
    logic [1:0] tick_class;
    logic [NotionalWidth-1:0] max_notional;
    logic [QtyWidth-1:0] max_qty;
    logic [MultiplierWidth-1:0] multiplier;
    logic [PriceWidth-1:0] band;
    logic signed [PriceWidth-1:0] ref_px;
  } instr_rec_t;

  typedef struct packed {
    logic valid;
    acct_mode_e mode;
    logic [LimitWidth-1:0] short_limit;
    logic [LimitWidth-1:0] long_limit;
    logic [HeadroomWidth-1:0] gross_limit;
  } acct_rec_t;

  typedef struct packed {
    logic [PriceWidth-1:0] threshold;
    logic [ShiftWidth-1:0] high_shift;
    logic [ShiftWidth-1:0] low_shift;
  } tick_class_t;

  // Staged table update, decoded by the unit that owns the table
  typedef struct packed {
    update_kind_e kind;
    logic [15:0] index;
    logic [7:0][31:0] data;
  } update_t;

  // Message context carried with every beat
  typedef struct packed {
    logic [MsgTagWidth-1:0] tag;
    logic [TimeWidth-1:0] sof_time;
    msg_header_t header;
  } msg_ctx_t;

  // One ingress beat in the check pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic inject;
    logic discard;
    logic frame_error;
    reason_e msg_reason;
    logic [BeatIndexWidth-1:0] index;
    msg_ctx_t msg;
    logic [LaneCount-1:0] entry_valid;
    logic [LaneCount-1:0][EntryIndexWidth-1:0] entry_index;
    logic [KeepWidth-1:0] keep;
    logic [DataWidth-1:0] data;
  } beat_t;

  // Static check result of one lane
  typedef struct packed {
    reason_e reason;
    logic bid_present;
    logic ask_present;
    logic [NotionalWidth-1:0] bid_notional;
    logic [NotionalWidth-1:0] ask_notional;
  } lane_result_t;

  // Select stage verdict of one beat
  typedef struct packed {
    logic valid;
    acct_mode_e mode;
    reason_e msg_reason;
    logic [LaneCount-1:0] entry_reject;
    logic [LaneCount-1:0][7:0] entry_reason;
  } verdict_t;

  // Open order taken over by a replace, passed from the open-order table to the
  // slot path with the lane that carries the order entry
  typedef struct packed {
    logic valid;
    logic sell;
    logic [InstrumentWidth-1:0] instrument;
    logic [QtyWidth-1:0] quantity;
    logic [NotionalWidth-1:0] notional;
  } ord_replace_t;

  // Register offsets
  localparam logic [CsrAddrWidth-1:0] RegId = 12'h000;
  localparam logic [CsrAddrWidth-1:0] RegBuild = 12'h004;
  localparam logic [CsrAddrWidth-1:0] RegSize0 = 12'h008;
  localparam logic [CsrAddrWidth-1:0] RegSize1 = 12'h00c;
  localparam logic [CsrAddrWidth-1:0] RegStatus = 12'h010;
  localparam logic [CsrAddrWidth-1:0] RegControl = 12'h014;
  localparam logic [CsrAddrWidth-1:0] RegSessionEnable = 12'h018;
  localparam logic [CsrAddrWidth-1:0] RegSeqResync = 12'h01c;
  localparam logic [CsrAddrWidth-1:0] RegKill = 12'h020;
  localparam logic [CsrAddrWidth-1:0] RegKillState = 12'h024;
  localparam logic [CsrAddrWidth-1:0] RegWatchdogPeriod = 12'h028;
  localparam logic [CsrAddrWidth-1:0] RegHeartbeat = 12'h02c;
  localparam logic [CsrAddrWidth-1:0] RegKillQuery = 12'h030;
  localparam logic [CsrAddrWidth-1:0] RegKillQueryResult = 12'h034;
  localparam logic [CsrAddrWidth-1:0] RegTickBase = 12'h040;
  localparam logic [CsrAddrWidth-1:0] RegStageIndex = 12'h080;
  localparam logic [CsrAddrWidth-1:0] RegStageData = 12'h084;
  localparam logic [CsrAddrWidth-1:0] RegCommit = 12'h0a4;
  localparam logic [CsrAddrWidth-1:0] RegUpdateApplied = 12'h0a8;
  localparam logic [CsrAddrWidth-1:0] RegAuditControl = 12'h100;
  localparam logic [CsrAddrWidth-1:0] RegAuditBaseLow = 12'h104;
  localparam logic [CsrAddrWidth-1:0] RegAuditBaseHigh = 12'h108;
  localparam logic [CsrAddrWidth-1:0] RegAuditSize = 12'h10c;
  localparam logic [CsrAddrWidth-1:0] RegAuditHead = 12'h110;
  localparam logic [CsrAddrWidth-1:0] RegAuditTail = 12'h114;
  localparam logic [CsrAddrWidth-1:0] RegAuditDrops = 12'h118;
  localparam logic [CsrAddrWidth-1:0] RegStatBase = 12'h200;
  localparam logic [CsrAddrWidth-1:0] RegKillsRefused = 12'h22c;
  localparam logic [CsrAddrWidth-1:0] RegLimitsRefused = 12'h230;
  localparam logic [CsrAddrWidth-1:0] RegFillsSaturated = 12'h234;
  localparam logic [CsrAddrWidth-1:0] RegPeekAccount = 12'h300;
  localparam logic [CsrAddrWidth-1:0] RegPeekInstrument = 12'h304;
  localparam logic [CsrAddrWidth-1:0] RegPeekStart = 12'h308;
  localparam logic [CsrAddrWidth-1:0] RegPeekStatus = 12'h30c;
  localparam logic [CsrAddrWidth-1:0] RegPeekResult = 12'h310;
  localparam int unsigned PeekResultWords = 12;
  localparam logic [CsrAddrWidth-1:0] RegMdRecords = 12'h400;
  localparam logic [CsrAddrWidth-1:0] RegMdDrops = 12'h404;
  localparam logic [CsrAddrWidth-1:0] RegMdClears = 12'h408;
  localparam logic [CsrAddrWidth-1:0] RegMdReference = 12'h40c;
  localparam logic [CsrAddrWidth-1:0] RegMdPeekInstrument = 12'h410;
  localparam logic [CsrAddrWidth-1:0] RegMdPeekStart = 12'h414;
  localparam logic [CsrAddrWidth-1:0] RegMdPeekStatus = 12'h418;
  localparam logic [CsrAddrWidth-1:0] RegMdPeekPrice = 12'h41c;
  localparam logic [CsrAddrWidth-1:0] RegMdPeekAge = 12'h420;
  localparam int unsigned PeekAccountWidth = 16;

  localparam logic [31:0] IdValue = 32'h5054_5231;

  typedef enum int unsigned {
    StatMsgIn       = 0,
    StatMsgPassed   = 1,
    StatMsgDropped  = 2,
    StatMsgAborted  = 3,
    StatEntryIn     = 4,
    StatEntryReject = 5,
    StatNotices     = 6,
    StatReportsIn   = 7,
    StatReportsLost = 8,
    StatFrameErrors = 9,
    StatStallCycles = 10
  } stat_index_e;

  localparam int unsigned StatCount = 11;
  localparam int unsigned StatStepWidth = $clog2(LaneCount + 1);

  // Market-data counters, at RegMdRecords onwards
  typedef enum int unsigned {
    MdStatRecords   = 0,
    MdStatDrops     = 1,
    MdStatClears    = 2,
    MdStatReference = 3
  } md_stat_index_e;

  localparam int unsigned MdStatCount = 4;

  // Staged record decoding
  function automatic instr_rec_t decode_instr(input update_t update);
    instr_rec_t rec;
    rec.ref_px = update.data[0];
    rec.band = update.data[1];
    rec.multiplier = update.data[2][15:0];
    rec.max_qty = update.data[2][31:16];
    rec.max_notional = {update.data[4], update.data[3]};
    rec.tick_class = update.data[5][1:0];
    rec.restricted = update.data[5][8];
    rec.valid = update.data[5][16];
    rec.md_collar = update.data[5][24];
    return rec;
  endfunction

  function automatic acct_rec_t decode_acct(input update_t update);
    acct_rec_t rec;
    rec.gross_limit = {update.data[1], update.data[0]};
    rec.long_limit = update.data[2];
    rec.short_limit = update.data[3];
    rec.mode = acct_mode_e'(update.data[4][0]);
    rec.valid = update.data[4][16];
    return rec;
  endfunction

endpackage

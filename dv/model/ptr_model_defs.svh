// Reference model constants and types

// Geometry
localparam int unsigned KeepWidth = DataWidth / 8;
localparam int unsigned WordBits = 128;
localparam int unsigned MaxEntries = 256;
localparam int unsigned UpdateQueueDepth = 8;
localparam int unsigned EgressBeats = 16384 / KeepWidth;

// Quote-slot table, 4 ways per set
localparam int unsigned SlotWays = 4;
localparam int unsigned SlotSetBits = $clog2(SlotCount / SlotWays);

// Open-order table, 4 ways per set
localparam int unsigned OrderWays = 4;
localparam int unsigned OrderSetBits = $clog2(OrderCount / OrderWays);

// Position bounds, signed 32 bits
localparam longint PositionMax = 64'sd2147483647;
localparam longint PositionMin = -64'sd2147483648;

// Timing in edges
localparam longint LatencyL = 12;
localparam longint LatencyM = 6;
localparam longint NoticeDelay = 7;
localparam longint SelectDelay = 5;
localparam longint CommitThreshold = LatencyL - 6;
localparam longint DirectDelay = 2;
localparam longint MarkerDelay = 2;
localparam longint KillDelay = 4;
localparam longint KillAbortDelay = 8;
localparam longint KillJoinDelay = 6;
localparam longint OrderWriteDelay = 6;
localparam longint ReportOrderWriteDelay = 5;
localparam longint FenceBase = 16;
localparam longint ReportApplyDelay = 9;
localparam longint ReportWriteDelay = 12;
localparam longint ReportInFlightFirst = 4;
localparam longint ReportInFlightLast = 8;
localparam longint WayReuseDelay = 11;
localparam longint PeekDoneDelay = 2;
localparam longint PeekEntryLag = 6;
localparam longint PeekSlotReportLag = 3;
localparam longint PeekRoomReportFirst = 5;
localparam longint PeekRoomReportLast = 4;
localparam longint PeekHistory = 24;
localparam longint QuietEdges = 32;
localparam longint SaturatedDelay = 13;

// Market data: the sweep of a clear, the counter edges of records and clears, and the window in
// which a peek's lane reads are kept
localparam longint MdSweepEdges = 128;
localparam longint MdRecordCountDelay = 1;
localparam longint MdClearCountDelay = 1;
localparam longint MdPeekReadDelay = 2;
localparam longint MdLaneHistory = 1024;

// Counter edges after their events
localparam longint MessageCountDelay = 6;
localparam longint EntryCountDelay = 6;
localparam longint NoticeCountDelay = 0;
localparam longint ReportCountDelay = 1;
localparam longint ReportRefusedCountDelay = 5;
localparam longint ReportNoSlotCountDelay = 13;
localparam longint FramingCountDelay = 1;
localparam longint StallCountDelay = 1;

// Offsets from a counter's edge that the log checks a late read against, as a hint when a read
// disagrees
localparam int LagFirst = -8;
localparam int LagSpan = 40;

// Throttle units
localparam longint MicroPerToken = 1000000;
localparam longint RefillCapNs = 1000000;

// Message types
localparam bit [7:0] TypeNewOrder = 8'd1;
localparam bit [7:0] TypeCancel = 8'd2;
localparam bit [7:0] TypeReplace = 8'd3;
localparam bit [7:0] TypeMassQuote = 8'd4;
localparam bit [7:0] TypeMassCancel = 8'd5;

// Message reasons
localparam bit [7:0] ReasonNone = 8'h00;
localparam bit [7:0] ReasonType = 8'h01;
localparam bit [7:0] ReasonLength = 8'h02;
localparam bit [7:0] ReasonSession = 8'h03;
localparam bit [7:0] ReasonSequence = 8'h04;
localparam bit [7:0] ReasonAccount = 8'h05;
localparam bit [7:0] ReasonKill = 8'h06;
localparam bit [7:0] ReasonThrottle = 8'h07;
localparam bit [7:0] ReasonFence = 8'h08;
localparam bit [7:0] ReasonDuplicate = 8'h09;
localparam bit [7:0] ReasonUnknownId = 8'h0a;
localparam bit [7:0] ReasonEntry = 8'h0b;

// Entry reasons
localparam bit [7:0] ReasonInstrument = 8'h10;
localparam bit [7:0] ReasonRestricted = 8'h11;
localparam bit [7:0] ReasonCrossed = 8'h12;
localparam bit [7:0] ReasonLocked = 8'h13;
localparam bit [7:0] ReasonQuantity = 8'h14;
localparam bit [7:0] ReasonCollar = 8'h15;
localparam bit [7:0] ReasonTick = 8'h16;
localparam bit [7:0] ReasonNotional = 8'h17;
localparam bit [7:0] ReasonCapacity = 8'h18;
localparam bit [7:0] ReasonLong = 8'h19;
localparam bit [7:0] ReasonShort = 8'h1a;
localparam bit [7:0] ReasonGross = 8'h1b;
localparam bit [7:0] ReasonSide = 8'h1c;
localparam bit [7:0] ReasonReference = 8'h1d;

// Notice flags
localparam bit [7:0] FlagNeutralized = 8'h01;
localparam bit [7:0] FlagDropped = 8'h02;
localparam bit [7:0] FlagAborted = 8'h04;

// Injected header
localparam bit [15:0] InjectedFlags = 16'h8000;
localparam bit [15:0] InjectedAccount = 16'hffff;

// AXI responses
localparam bit [1:0] RespOkay = 2'b00;
localparam bit [1:0] RespSlverr = 2'b10;

// Register map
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
localparam bit [11:0] RegKillQuery = 12'h030;
localparam bit [11:0] RegKillQueryResult = 12'h034;
localparam bit [11:0] RegTickThreshold0 = 12'h040;
localparam bit [11:0] RegTickShift3 = 12'h05c;
localparam bit [11:0] RegStageIndex = 12'h080;
localparam bit [11:0] RegStageData0 = 12'h084;
localparam bit [11:0] RegStageData7 = 12'h0a0;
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
localparam bit [11:0] RegStallCycles = 12'h228;
localparam bit [11:0] RegKillsRefused = 12'h22c;
localparam bit [11:0] RegLimitsRefused = 12'h230;
localparam bit [11:0] RegFillsSaturated = 12'h234;
localparam bit [11:0] RegPeekAccount = 12'h300;
localparam bit [11:0] RegPeekInstrument = 12'h304;
localparam bit [11:0] RegPeekStart = 12'h308;
localparam bit [11:0] RegPeekStatus = 12'h30c;
localparam bit [11:0] RegPeekHeadroomLow = 12'h310;
localparam bit [11:0] RegPeekHeadroomHigh = 12'h314;
localparam bit [11:0] RegPeekNotionalLow = 12'h318;
localparam bit [11:0] RegPeekNotionalHigh = 12'h31c;
localparam bit [11:0] RegPeekOpenLow = 12'h320;
localparam bit [11:0] RegPeekOpenHigh = 12'h324;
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
localparam bit [31:0] IdValue = 32'h5054_5231;

// Counter indices, one per word from MSG_IN
localparam int CountMsgIn = 0;
localparam int CountMsgPassed = 1;
localparam int CountMsgDropped = 2;
localparam int CountMsgAborted = 3;
localparam int CountEntryIn = 4;
localparam int CountEntryRejected = 5;
localparam int CountNotices = 6;
localparam int CountReportsIn = 7;
localparam int CountReportsUnknown = 8;
localparam int CountFramingErrors = 9;
localparam int CountStallCycles = 10;
localparam int CountKillsRefused = 11;
localparam int CountLimitsRefused = 12;
localparam int CountFillsSaturated = 13;
localparam int CountMdRecords = 14;
localparam int CountMdDrops = 15;
localparam int CountMdClears = 16;
localparam int CountMdReference = 17;
localparam int CounterCount = 18;

// Update kinds
localparam bit [2:0] KindInstrument = 3'd1;
localparam bit [2:0] KindAccount = 3'd2;
localparam bit [2:0] KindThrottle = 3'd3;
localparam bit [2:0] KindMdMaxAge = 3'd4;
localparam bit [2:0] KindMdClear = 3'd5;

// Report fields
localparam bit [7:0] ReportAck = 8'd1;
localparam bit [7:0] ReportFill = 8'd2;
localparam bit [7:0] ReportCancel = 8'd3;
localparam bit [7:0] ReportReject = 8'd4;

// Report packet as carried on the stream
localparam int unsigned ReportBytes = 32;
localparam bit [KeepWidth-1:0] ReportLastKeep = (LaneCount > 1) ? KeepWidth'(32'hffff_ffff) : '1;

// Exposure arithmetic is done wider than 64 bits so that no check wraps
typedef bit signed [71:0] wide_t;

// Expected stream beat
typedef struct {
  longint due;
  longint deadline;
  bit [DataWidth-1:0] data;
  bit [KeepWidth-1:0] keep;
  bit [KeepWidth-1:0] compare;
  bit last;
  bit user;
  int message;
  bit first;
  bit held;
  longint t_first;
  longint t_last;
} exp_beat_t;

// Expected audit record, bytes beyond length are zero
typedef struct {
  bit [511:0] data;
  int unsigned length;
  bit time_known;
  int number;
} exp_audit_t;

// Instrument row
typedef struct {
  bit configured;
  bit restricted;
  bit signed [31:0] reference_price;
  bit [31:0] band;
  bit [15:0] multiplier;
  bit [15:0] max_quantity;
  bit [63:0] max_notional;
  bit [1:0] tick_class;
  bit md_collar;
} instrument_t;

// Account row
typedef struct {
  bit configured;
  bit reject_mode;
  bit [63:0] gross_limit;
  bit [31:0] long_limit;
  bit [31:0] short_limit;
  wide_t headroom;
} account_t;

// Quote slot
typedef struct {
  bit signed [31:0] bid_price;
  bit signed [31:0] ask_price;
  bit [15:0] bid_quantity;
  bit [15:0] ask_quantity;
  bit [15:0] multiplier;
  bit [63:0] notional;
  bit [31:0] version;
  bit version_closed;
  bit [7:0] session;
  longint position;
  longint open_buy;
  longint open_sell;
  bit [63:0] open_notional;
} slot_t;

// What a peek of one key reads: the slot, whether it is found, and the account's headroom
typedef struct {
  bit [47:0] key;
  bit found;
  slot_t slot;
  bit [63:0] room;
} peek_view_t;

// Report waiting for its application edge
typedef struct {
  longint r;
  bit [255:0] data;
  bit order_done;
  bit found;
  longint key;
  bit sell;
  longint taken;
  bit [63:0] amount;
} pending_report_t;

// Way of a freed slot, still taken for beats accepted before the reuse edge
typedef struct {
  longint key;
  int way;
  longint reuse_edge;
} freed_way_t;

// Slot write for the write pool, the slot named by its set and way where it has one
typedef struct {
  longint key;
  int bank;
} pool_write_t;

// Open single order
typedef struct {
  longint placed_edge;
  bit replaced;
  bit [31:0] instrument;
  bit sell;
  bit signed [31:0] price;
  bit [15:0] quantity;
  bit [15:0] multiplier;
  bit [63:0] notional;
} order_t;

// Single order whose entry beat was taken at edge l, still undecided for the next messages
typedef struct {
  longint l;
  bit [7:0] msg_type;
  bit [15:0] account;
  bit [31:0] client;
} flight_order_t;

// Throttle bucket
typedef struct {
  bit enabled;
  bit fresh;
  longint rate;
  longint level;
  longint last;
} bucket_t;

// Queued table update
typedef struct {
  longint commit_edge;
  bit [2:0] kind;
  bit [15:0] index;
  bit [31:0] data[8];
} update_t;

// Market-data peek result as the registers hold it
typedef struct {
  bit valid;
  bit saturated;
  bit [31:0] price;
  bit [30:0] age;
} md_peek_view_t;

// Direct register write waiting for its effect edge
typedef struct {
  longint effect_edge;
  bit [11:0] addr;
  bit [31:0] data;
} direct_t;

// Mass quote that passed the framer's header checks, for reports on undecided quotes
typedef struct {
  int id;
  bit [15:0] account;
  bit [7:0] session;
  bit [23:0] sequence_bits;
  longint t_first;
  longint t_last;
} quote_message_t;

// Restore write of one slot, put back at its write edge
typedef struct {
  int takeback;
  longint key;
  slot_t prior;
  bit last;
} restore_write_t;

// Kill or unkill
typedef struct {
  longint set_edge;
  bit kill;
  bit [1:0] scope;
  bit [7:0] session;
  bit [15:0] account;
  bit from_pin;
  bit from_watchdog;
} kill_event_t;

// Ingress beat waiting to be judged
typedef struct {
  longint edge_taken;
  bit [DataWidth-1:0] data;
  bit [KeepWidth-1:0] keep;
  bit last;
  bit [63:0] tod;
} ingress_beat_t;

// SESSION_ENABLE write
typedef struct {
  longint edge_written;
  bit [31:0] value;
} session_enable_t;

// Copies of the quote-slot table and their write pool
//
// Each lane reads its own copy of the table, and the report copy serves
// reports and peeks; every copy holds whole records. Every copy is banked by the low set
// bits, and each way of a bank is a pair of single-port RAMs, one for the
// quote part and one for the holding part. Every write goes into one pool
// shared by every copy (ptr_slot_queue), which merges writes to one slot and
// drains one entry per bank and cycle into the copies that do not read that
// bank. A read returns the four ways of one row a cycle later, with the pool
// after the read's edge laid over, so every queued and same-cycle write is
// seen.
//
// Each lane read at ingest reserves one pool entry for the write of the same
// lane and set at the write stage, WriteDelay cycles later. The ingress is
// held while the live entries and the reservations together pass HoldMark,
// and the restore path may go on while they do not. After reset the init
// engine clears one row of every way, part, bank and copy per cycle.
module ptr_slot_store
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
  import ptr_slot_store_pkg::*;
#(
    parameter int unsigned WriteDelay = SlotWriteDelay
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [LaneCount-1:0]                   read_valid_s1_i,
    input  logic            [LaneCount-1:0][SlotSetWidth-1:0] read_set_s1_i,
    output slot_lane_view_t [LaneCount-1:0][SlotWayCount-1:0] read_data_s2_o,

    input  logic                                  report_read_valid_i,
    input  logic         [    SlotSetWidth-1:0]   report_read_set_i,
    output slot_record_t [    SlotWayCount-1:0]   report_read_data_o,

    input slot_write_t [LaneCount-1:0] write_i,
    input slot_write_t                 report_write_i,
    input slot_write_t [2*LaneCount-1:0] restore_i,

    output logic store_hold_o,
    output logic store_low_o,
    output logic store_init_done_o
);

  localparam int unsigned SetCount = SlotCount / SlotWayCount;
  localparam int unsigned BankWidth = $clog2(SlotBankCount);
  localparam int unsigned RowCount = SetCount / SlotBankCount;
  localparam int unsigned RowWidth = $clog2(RowCount);
  localparam int unsigned Copies = SlotCopyCount;
  localparam int unsigned ReportCopy = LaneCount;
  localparam int unsigned Ports = SlotWritePortCount;
  localparam int unsigned HoldMark = slot_hold_mark(WriteDelay);
  localparam int unsigned PoolDepth = slot_pool_depth(WriteDelay);
  localparam int unsigned PoolCountWidth = $clog2(PoolDepth + 1);
  localparam int unsigned ReserveWidth = $clog2(WriteDelay * LaneCount + 1);
  localparam int unsigned OccupancyWidth = $clog2(PoolDepth + WriteDelay * LaneCount + 1);

  if (SlotBankCount < 2 || SetCount % SlotBankCount != 0
      || (SlotBankCount & (SlotBankCount - 1)) != 0) begin : g_bad_banks
    $error("ptr_slot_store needs a power-of-two bank count of at least two that divides the sets");
  end

  if (WriteDelay < 1) begin : g_bad_delay
    $error("ptr_slot_store needs the write stage after the ingest stage");
  end

  // Parts as the copies keep them
  typedef struct packed {
    logic                       valid;
    logic [AccountWidth-1:0]    account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t                quote;
  } lane_quote_t;

  typedef struct packed {
    logic                       valid;
    logic [AccountWidth-1:0]    account;
    logic [InstrumentWidth-1:0] instrument;
    slot_quote_t                quote;
  } report_quote_t;

  localparam int unsigned LaneQuoteWidth = $bits(lane_quote_t);
  localparam int unsigned ReportQuoteWidth = $bits(report_quote_t);
  localparam int unsigned HoldingWidth = $bits(slot_holding_t);

  // The pool and read modules are built at the build's sizes
  if (PoolDepth != SlotPoolDepth || LaneQuoteWidth != SlotQuotePartWidth
      || ReportQuoteWidth != SlotQuotePartWidth) begin : g_bad_sizes
    $error("ptr_slot_store needs the pool depth and quote part of the build");
  end

  // Each part takes only its own fields of the record, and a bank only the
  // low bits of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_quote_t lane_quote(input slot_record_t record);
    return '{
        valid: record.valid,
        account: record.account,
        instrument: record.instrument,
        quote: record.quote
    };
  endfunction

  function automatic report_quote_t report_quote(input slot_record_t record);
    return '{
        valid: record.valid,
        account: record.account,
        instrument: record.instrument,
        quote: record.quote
    };
  endfunction

  function automatic logic [BankWidth-1:0] set_bank(input logic [SlotSetWidth-1:0] set);
    return BankWidth'(set);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [RowWidth-1:0] set_row(input logic [SlotSetWidth-1:0] set);
    return RowWidth'(set >> BankWidth);
  endfunction

  // Init engine, one row of everything per cycle
  logic                init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_row_q != RowWidth'(RowCount - 1);
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign store_init_done_o = !init_busy_q;

  // Reads of every copy. A read during init goes to no RAM and returns zero.
  logic [Copies-1:0]                   read_valid;
  logic [Copies-1:0][SlotSetWidth-1:0] read_set;
  logic [Copies-1:0]                   read_ram;
  logic [SlotBankCount-1:0][Copies-1:0] free;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_valid[lane] = read_valid_s1_i[lane];
      read_set[lane]   = read_set_s1_i[lane];
    end
    read_valid[ReportCopy] = report_read_valid_i;
    read_set[ReportCopy]   = report_read_set_i;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      read_ram[copy] = read_valid[copy] && !init_busy_q;
      for (int unsigned bank = 0; bank < SlotBankCount; bank++) begin
        free[bank][copy] = !(read_ram[copy] && set_bank(read_set[copy]) == BankWidth'(bank));
      end
    end
  end

  // Write pool. A write that names no part changes nothing, and nothing is
  // written during init.
  slot_write_t [Ports-1:0] pool_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      pool_write[lane] = write_i[lane];
    end
    for (int unsigned restore = 0; restore < 2 * LaneCount; restore++) begin
      pool_write[LaneCount+1+restore] = restore_i[restore];
    end
    pool_write[LaneCount] = report_write_i;
    for (int unsigned port = 0; port < Ports; port++) begin
      pool_write[port].valid = pool_write[port].valid && !init_busy_q
          && (pool_write[port].parts.quote || pool_write[port].parts.holding);
    end
  end

  logic         [     PoolDepth-1:0][SlotSetWidth-1:0]                pool_set;
  logic         [     PoolDepth-1:0][SlotWayWidth-1:0]                pool_way;
  slot_parts_t  [     PoolDepth-1:0]                                  pool_parts;
  slot_record_t [     PoolDepth-1:0]                                  pool_record;
  logic         [     PoolDepth-1:0][      Copies-1:0]                pool_pending;
  logic         [PoolCountWidth-1:0]                                  pool_live_count;
  logic         [ SlotBankCount-1:0]                                  drain_valid;
  logic         [ SlotBankCount-1:0][      Copies-1:0]                drain_copy;
  logic         [ SlotBankCount-1:0][SlotSetWidth-1:0]                drain_set;
  logic         [ SlotBankCount-1:0][SlotWayWidth-1:0]                drain_way;
  slot_parts_t  [ SlotBankCount-1:0]                                  drain_parts;
  slot_record_t [ SlotBankCount-1:0]                                  drain_record;
  logic         [        Copies-1:0][SlotWayCount-1:0][PoolDepth-1:0] overlay_hit;

  ptr_slot_queue #(
      .Depth (PoolDepth),
      .Ports (Ports),
      .Copies(Copies),
      .Banks (SlotBankCount)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (pool_write),
      .drain_enable_i (!init_busy_q),
      .free_i         (free),
      .read_set_i     (read_set),
      .read_hit_o     (overlay_hit),
      .entry_set_o    (pool_set),
      .entry_way_o    (pool_way),
      .entry_parts_o  (pool_parts),
      .entry_record_o (pool_record),
      .entry_pending_o(pool_pending),
      .live_count_o   (pool_live_count),
      .drain_valid_o  (drain_valid),
      .drain_copy_o   (drain_copy),
      .drain_set_o    (drain_set),
      .drain_way_o    (drain_way),
      .drain_parts_o  (drain_parts),
      .drain_record_o (drain_record)
  );

  // Banks of every copy. The init engine clears a row of every way and part,
  // and otherwise the pool drains into the ways of the copies it names.
  logic [SlotBankCount-1:0][RowWidth-1:0]                   write_row;
  logic [SlotBankCount-1:0][Copies-1:0][SlotWayCount-1:0]   write_quote;
  logic [SlotBankCount-1:0][Copies-1:0][SlotWayCount-1:0]   write_holding;
  lane_quote_t   [SlotBankCount-1:0]                        write_lane_quote;
  report_quote_t [SlotBankCount-1:0]                        write_report_quote;
  slot_holding_t [SlotBankCount-1:0]                        write_holding_data;

  always_comb begin
    for (int unsigned bank = 0; bank < SlotBankCount; bank++) begin
      write_row[bank] = init_busy_q ? init_row_q : set_row(drain_set[bank]);
      write_lane_quote[bank] = init_busy_q ? '0 : lane_quote(drain_record[bank]);
      write_report_quote[bank] = init_busy_q ? '0 : report_quote(drain_record[bank]);
      write_holding_data[bank] = init_busy_q ? '0 : drain_record[bank].holding;
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          logic drain_here;
          drain_here = drain_valid[bank] && drain_copy[bank][copy]
              && drain_way[bank] == SlotWayWidth'(way);
          write_quote[bank][copy][way] = init_busy_q || (drain_here && drain_parts[bank].quote);
          write_holding[bank][copy][way] = init_busy_q
              || (drain_here && drain_parts[bank].holding);
        end
      end
    end
  end

  // Pool entries as each kind of copy keeps them
  lane_quote_t   [PoolDepth-1:0] pool_lane_quote;
  report_quote_t [PoolDepth-1:0] pool_report_quote;
  slot_holding_t [PoolDepth-1:0] pool_holding;

  always_comb begin
    for (int unsigned index = 0; index < PoolDepth; index++) begin
      pool_lane_quote[index] = lane_quote(pool_record[index]);
      pool_report_quote[index] = report_quote(pool_record[index]);
      pool_holding[index] = pool_record[index].holding;
    end
  end

  // Rows of the lane copies and of the report copy, with the pool after the
  // read's edge laid over
  logic          [      Copies-1:0]                   read_ram_s2;
  lane_quote_t   [   LaneCount-1:0][SlotWayCount-1:0] lane_quote_s2;
  slot_holding_t [   LaneCount-1:0][SlotWayCount-1:0] lane_holding_s2;
  report_quote_t [SlotWayCount-1:0]                   report_quote_s2;
  slot_holding_t [SlotWayCount-1:0]                   report_holding_s2;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    localparam int unsigned QuoteWidth = (copy == ReportCopy) ? ReportQuoteWidth : LaneQuoteWidth;

    logic          [SlotBankCount-1:0][SlotWayCount-1:0][  QuoteWidth-1:0] bank_quote;
    logic          [SlotBankCount-1:0][SlotWayCount-1:0][HoldingWidth-1:0] bank_holding;
    logic          [    PoolDepth-1:0][  QuoteWidth-1:0]                   pool_quote;
    logic          [ SlotWayCount-1:0][  QuoteWidth-1:0]                   read_quote;
    slot_holding_t [ SlotWayCount-1:0]                                     read_holding;

    for (genvar bank = 0; bank < SlotBankCount; bank++) begin : g_bank
      logic [QuoteWidth-1:0] quote_data;

      if (copy == ReportCopy) begin : g_report
        assign quote_data = write_report_quote[bank];
      end else begin : g_lane
        assign quote_data = write_lane_quote[bank];
      end

      ptr_slot_bank #(
          .Rows        (RowCount),
          .Ways        (SlotWayCount),
          .QuoteWidth  (QuoteWidth),
          .HoldingWidth(HoldingWidth)
      ) u_bank (
          .clk_i               (clk_i),
          .read_valid_i        (read_ram[copy] && set_bank(read_set[copy]) == BankWidth'(bank)),
          .read_row_i          (set_row(read_set[copy])),
          .read_quote_o        (bank_quote[bank]),
          .read_holding_o      (bank_holding[bank]),
          .write_row_i         (write_row[bank]),
          .write_quote_i       (write_quote[bank][copy]),
          .write_holding_i     (write_holding[bank][copy]),
          .write_quote_data_i  (quote_data),
          .write_holding_data_i(write_holding_data[bank])
      );
    end

    if (copy == ReportCopy) begin : g_report_pool
      assign pool_quote = pool_report_quote;
    end else begin : g_lane_pool
      assign pool_quote = pool_lane_quote;
    end

    ptr_slot_store_read u_read (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .read_i        (read_ram[copy]),
        .read_bank_i   (set_bank(read_set[copy])),
        .bank_quote_i  (bank_quote),
        .bank_holding_i(bank_holding),
        .hit_i         (overlay_hit[copy]),
        .pool_parts_i  (pool_parts),
        .pool_quote_i  (pool_quote),
        .pool_holding_i(pool_holding),
        .read_s2_o     (read_ram_s2[copy]),
        .quote_o       (read_quote),
        .holding_o     (read_holding)
    );

    if (copy == ReportCopy) begin : g_report_row
      always_comb begin
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          report_quote_s2[way]   = report_quote_t'(read_quote[way]);
          report_holding_s2[way] = read_holding[way];
        end
      end
    end else begin : g_lane_row
      always_comb begin
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          lane_quote_s2[copy][way]   = lane_quote_t'(read_quote[way]);
          lane_holding_s2[copy][way] = read_holding[way];
        end
      end
    end
  end

  // Read data, zero without a read
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        lane_quote_t   quote;
        slot_holding_t holding;
        quote = lane_quote_s2[lane][way];
        holding = lane_holding_s2[lane][way];
        read_data_s2_o[lane][way] = '0;
        if (read_ram_s2[lane]) begin
          read_data_s2_o[lane][way].valid = quote.valid;
          read_data_s2_o[lane][way].account = quote.account;
          read_data_s2_o[lane][way].instrument = quote.instrument;
          read_data_s2_o[lane][way].quote = quote.quote;
          read_data_s2_o[lane][way].holding = holding;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      report_quote_t quote;
      slot_holding_t holding;
      quote = report_quote_s2[way];
      holding = report_holding_s2[way];
      report_read_data_o[way] = '0;
      if (read_ram_s2[ReportCopy]) begin
        report_read_data_o[way].valid = quote.valid;
        report_read_data_o[way].account = quote.account;
        report_read_data_o[way].instrument = quote.instrument;
        report_read_data_o[way].quote = quote.quote;
        report_read_data_o[way].holding = holding;
      end
    end
  end

  // Reservations of the lane reads of this cycle and the WriteDelay - 1 before
  logic [WriteDelay-1:0][LaneCount-1:0] reserve_q;
  logic [ReserveWidth-1:0]              reserve_count;
  logic [OccupancyWidth-1:0]            occupancy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else begin
      reserve_q[0] <= read_ram[LaneCount-1:0];
      for (int unsigned stage = 1; stage < WriteDelay; stage++) begin
        reserve_q[stage] <= reserve_q[stage-1];
      end
    end
  end

  assign reserve_count = ReserveWidth'($countones(reserve_q));

  assign occupancy = OccupancyWidth'(pool_live_count) + OccupancyWidth'(reserve_count);
  assign store_hold_o = 32'(occupancy) > HoldMark;
  assign store_low_o = !store_hold_o;

endmodule

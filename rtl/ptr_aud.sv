// Audit record writer and statistics counters
//
// Records from the decision unit wait in a small FIFO, and the planner cuts the head record into
// INCR bursts of 16-byte beats that fit the host ring, split at the ring end and at 4 KiB
// boundaries. Address, data and the bursts awaiting responses each have their own queue, and the
// head moves past a record once all its responses are OKAY. An error response halts the writer
// until the host clears the error and every outstanding response is in.
module ptr_aud
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    // Records from the decision unit, one per message at its end
    input logic                                       dec_aud_valid_i,
    input logic [AuditRecordBeats*AuditDataWidth-1:0] dec_aud_record_i,

    // Ring registers
    input  logic                      csr_aud_enable_i,
    input  logic [AuditAddrWidth-1:0] csr_aud_base_i,
    input  logic [  CsrDataWidth-1:0] csr_aud_size_i,
    input  logic [  CsrDataWidth-1:0] csr_aud_tail_i,
    input  logic                      csr_aud_size_write_i,
    input  logic                      csr_aud_control_write_i,
    output logic [  CsrDataWidth-1:0] aud_csr_head_o,
    output logic [  CsrDataWidth-1:0] aud_csr_drops_o,
    output logic                      aud_csr_error_o,

    // Statistics events
    input  logic [StatCount-1:0][StatStepWidth-1:0] dec_aud_stat_i,
    input  logic                                    ing_aud_frame_error_i,
    input  logic                                    ing_aud_stall_i,
    input  logic                                    xrp_aud_reports_in_i,
    input  logic                                    xrp_aud_reports_unknown_i,
    input  logic                                    slot_aud_report_unknown_i,
    output logic [StatCount-1:0][ CsrDataWidth-1:0] aud_csr_stat_o,

    // AXI4 write master
    output logic                        aud_awvalid_o,
    input  logic                        aud_awready_i,
    output logic [  AuditAddrWidth-1:0] aud_awaddr_o,
    output logic [                 7:0] aud_awlen_o,
    output logic [                 2:0] aud_awsize_o,
    output logic [                 1:0] aud_awburst_o,
    output logic [                 3:0] aud_awcache_o,
    output logic [                 2:0] aud_awprot_o,
    output logic                        aud_wvalid_o,
    input  logic                        aud_wready_i,
    output logic [  AuditDataWidth-1:0] aud_wdata_o,
    output logic [AuditDataWidth/8-1:0] aud_wstrb_o,
    output logic                        aud_wlast_o,
    input  logic                        aud_bvalid_i,
    input  logic [                 1:0] aud_bresp_i
);

  localparam int unsigned BeatBytes = AuditDataWidth / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned RecordWidth = AuditRecordBeats * AuditDataWidth;
  localparam int unsigned BeatSelWidth = $clog2(AuditRecordBeats);
  localparam int unsigned BeatCountWidth = $clog2(AuditRecordBeats + 1);
  localparam int unsigned OffsetWidth = CsrDataWidth;
  localparam int unsigned PageBits = 12;
  localparam int unsigned MinRingBytes = 256;
  localparam int unsigned CountLsb = 80;
  localparam int unsigned SecondBitmapCount = 48;
  localparam int unsigned ThirdBitmapCount = 176;
  localparam int unsigned AddressDepth = 2;
  localparam int unsigned DataDepth = 4;
  localparam int unsigned ResponseDepth = 16;
  localparam int unsigned DropStepWidth = 2;
  localparam logic [2:0] BeatSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef struct packed {
    logic [AuditAddrWidth-1:0] addr;
    logic [7:0] len;
  } address_t;

  typedef struct packed {
    logic last;
    logic [AuditDataWidth-1:0] data;
  } data_t;

  // Each burst remembers whether it ends its record, and where the record ends
  typedef struct packed {
    logic record_last;
    logic [OffsetWidth-1:0] record_end;
  } response_t;

  // Ring shape
  logic                      ring_valid;
  logic [   OffsetWidth-1:0] ring_mask;
  logic [AuditAddrWidth-1:0] ring_base;

  assign ring_valid = (csr_aud_size_i >= CsrDataWidth'(MinRingBytes))
      && ((csr_aud_size_i & (csr_aud_size_i - 1'b1)) == '0);
  assign ring_mask = csr_aud_size_i - 1'b1;
  assign ring_base = {csr_aud_base_i[AuditAddrWidth-1:BeatShift], BeatShift'(0)};

  // Record FIFO
  logic                                  record_push;
  logic                                  record_push_ready;
  logic                                  record_valid;
  logic                                  record_pop;
  logic [               RecordWidth-1:0] record;
  logic                                  drop_full;
  logic [$clog2(AuditRecordDepth+1)-1:0] record_level;

  assign record_push = dec_aud_valid_i && csr_aud_enable_i;
  assign drop_full   = record_push && !record_push_ready;

  ptr_fifo #(
      .Width(RecordWidth),
      .Depth(AuditRecordDepth)
  ) u_record_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(record_push),
      .push_ready_o(record_push_ready),
      .push_data_i (dec_aud_record_i),
      .pop_valid_o (record_valid),
      .pop_ready_i (record_pop),
      .pop_data_o  (record),
      .level_o     (record_level)
  );

  // Record length, 32 bytes and 16 more for each further 128 bitmap entries
  logic [    CountWidth-1:0] record_count;
  logic [BeatCountWidth-1:0] record_beats;

  assign record_count = record[CountLsb+:CountWidth];

  always_comb begin
    if (record_count > CountWidth'(ThirdBitmapCount)) begin
      record_beats = BeatCountWidth'(4);
    end else if (record_count > CountWidth'(SecondBitmapCount)) begin
      record_beats = BeatCountWidth'(3);
    end else begin
      record_beats = BeatCountWidth'(2);
    end
  end

  // Planner state
  logic [BeatSelWidth-1:0] beat_q;
  logic [ OffsetWidth-1:0] write_q;
  logic [ OffsetWidth-1:0] head_q;
  logic                    halted_q;
  logic                    error_q;

  // Fit, counted from the write pointer so that records in flight take their room. The room is
  // registered from the next write pointer and the tail of this cycle, which keeps the 32-bit
  // arithmetic off the path into the queues. A tail that moves only adds room, so a tail one
  // cycle old is safe. The size write reaches us straight from the bus decode, so the room
  // ignores it and no record starts in the cycle after it.
  //
  // We keep (tail - write - 1) mod size, the free bytes less one. That is 15 more than the size
  // less 16 and less the bytes in use, so a record of n bytes fits when n + 15 is at most it.
  logic [ OffsetWidth-1:0] write_d;
  logic [ OffsetWidth-1:0] room_d;
  logic [ OffsetWidth-1:0] room_q;
  logic                    ring_valid_q;
  logic                    size_write_q;
  logic                    fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      ring_valid_q <= 1'b0;
      size_write_q <= 1'b0;
    end else begin
      room_q <= room_d;
      ring_valid_q <= ring_valid;
      size_write_q <= csr_aud_size_write_i;
    end
  end

  assign fits = ring_valid_q
      && ((OffsetWidth'(record_beats) << BeatShift) | OffsetWidth'(BeatBytes - 1)) <= room_q;

  // Beat addresses and burst starts of the head record
  logic [AuditRecordBeats-1:0][   OffsetWidth-1:0] beat_offset;
  logic [AuditRecordBeats-1:0][AuditAddrWidth-1:0] beat_addr;
  logic [AuditRecordBeats-1:0]                     burst_start;
  logic [AuditRecordBeats-1:0]                     beat_used;

  always_comb begin
    for (int beat = 0; beat < AuditRecordBeats; beat++) begin
      beat_offset[beat] = (write_q + OffsetWidth'(beat * BeatBytes)) & ring_mask;
      beat_addr[beat] = ring_base + AuditAddrWidth'(beat_offset[beat]);
      beat_used[beat] = BeatCountWidth'(beat) < record_beats;
      burst_start[beat] = (beat == 0) || (beat_offset[beat] == '0)
          || (beat_addr[beat][PageBits-1:0] == '0);
    end
  end

  // The current beat, its burst length and whether it ends its burst
  logic [7:0] burst_len;
  logic       beat_last;
  logic       record_last;

  logic       burst_ends_record;

  always_comb begin
    burst_len = '0;
    burst_ends_record = 1'b1;
    for (int beat = 0; beat < AuditRecordBeats; beat++) begin
      if (BeatSelWidth'(beat) > beat_q && beat_used[beat]) begin
        if (burst_start[beat]) begin
          burst_ends_record = 1'b0;
        end else if (burst_ends_record) begin
          burst_len = burst_len + 8'd1;
        end
      end
    end
  end

  // The beat ends its burst when the next one starts a burst or there is none
  logic next_start;

  always_comb begin
    next_start = 1'b0;
    for (int beat = 1; beat < AuditRecordBeats; beat++) begin
      if (BeatSelWidth'(beat - 1) == beat_q) begin
        next_start = burst_start[beat];
      end
    end
  end

  assign record_last = BeatCountWidth'(beat_q) == record_beats - BeatCountWidth'(1);
  assign beat_last   = record_last || next_start;

  // Queues
  logic      address_ready;
  logic      data_ready;
  logic      response_ready;
  logic      address_push;
  logic      data_push;
  logic      response_push;
  address_t  address_entry;
  data_t     data_entry;
  response_t response_entry;

  // A record is dropped at its first beat, while halted or when it does not fit
  logic      start;
  logic      drop_ring;
  logic      emit;

  assign start = record_valid && beat_q == '0 && !size_write_q;
  assign drop_ring = start && (halted_q || !fits);
  assign emit = record_valid && !(beat_q == '0 && size_write_q) && !drop_ring && data_ready
      && (!burst_start[beat_q] || (address_ready && response_ready));

  assign record_pop = drop_ring || (emit && record_last);
  assign data_push = emit;
  assign address_push = emit && burst_start[beat_q];
  assign response_push = address_push;

  assign data_entry.data = record[beat_q*AuditDataWidth+:AuditDataWidth];
  assign data_entry.last = beat_last;
  assign address_entry.addr = beat_addr[beat_q];
  assign address_entry.len = burst_len;
  assign response_entry.record_last = burst_ends_record;
  assign response_entry.record_end = (write_q
      + OffsetWidth'(record_beats) * OffsetWidth'(BeatBytes)) & ring_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (emit) begin
      beat_q <= record_last ? '0 : beat_q + BeatSelWidth'(1);
    end
  end

  // The address queue holds bursts whose first beat has been planned
  address_t                              address_head;
  logic                                  address_valid;
  data_t                                 data_head;
  logic                                  data_valid;
  logic     [$clog2(AddressDepth+1)-1:0] address_level;
  logic     [   $clog2(DataDepth+1)-1:0] data_level;

  // The port side of both queues is registered, and cleared from the reset pin on, so the valids
  // are low from the assertion of the reset
  ptr_fifo_out #(
      .Width($bits(address_t)),
      .Depth(AddressDepth)
  ) u_address_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_pin_ni),
      .clear_i     (!rst_ni),
      .push_valid_i(address_push),
      .push_ready_o(address_ready),
      .push_data_i (address_entry),
      .pop_valid_o (address_valid),
      .pop_ready_i (aud_awready_i),
      .pop_data_o  (address_head),
      .level_o     (address_level)
  );

  ptr_fifo_out #(
      .Width($bits(data_t)),
      .Depth(DataDepth)
  ) u_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_pin_ni),
      .clear_i     (!rst_ni),
      .push_valid_i(data_push),
      .push_ready_o(data_ready),
      .push_data_i (data_entry),
      .pop_valid_o (data_valid),
      .pop_ready_i (aud_wready_i),
      .pop_data_o  (data_head),
      .level_o     (data_level)
  );

  assign aud_awvalid_o = address_valid;
  assign aud_awaddr_o  = address_head.addr;
  assign aud_awlen_o   = address_head.len;
  assign aud_awsize_o  = BeatSize;
  assign aud_awburst_o = BurstIncr;
  assign aud_awcache_o = CacheBufferable;
  assign aud_awprot_o  = '0;
  assign aud_wvalid_o  = data_valid;
  assign aud_wdata_o   = data_head.data;
  assign aud_wstrb_o   = '1;
  // The head register is reset and keeps its last entry when the queue runs empty, so last is
  // known but may stay high after the burst has gone
  assign aud_wlast_o   = data_head.last;

  // Responses. A response that matches no burst is left from before a reset and is ignored. The
  // top level drives bready high whenever the internal reset is not asserted.
  response_t                               response_head;
  logic                                    response_valid;
  logic                                    response_pop;
  logic                                    response_bad;
  logic                                    record_error_q;
  logic                                    record_error_d;
  logic      [$clog2(ResponseDepth+1)-1:0] response_level;

  assign response_pop   = aud_bvalid_i && response_valid;
  assign response_bad   = aud_bresp_i != AxiRespOkay;
  assign record_error_d = record_error_q || response_bad;

  ptr_fifo #(
      .Width($bits(response_t)),
      .Depth(ResponseDepth)
  ) u_response_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(response_push),
      .push_ready_o(response_ready),
      .push_data_i (response_entry),
      .pop_valid_o (response_valid),
      .pop_ready_i (response_pop),
      .pop_data_o  (response_head),
      .level_o     (response_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_error_q <= 1'b0;
    end else if (response_pop) begin
      record_error_q <= record_error_d && !response_head.record_last;
    end
  end

  // Head, halt and restart. After an error we wait for every response before the write
  // pointer goes back to the head, so no burst of the old pass is still on its way.
  logic idle;
  logic restart;

  assign idle = !record_valid || beat_q == '0;
  assign restart = halted_q && !error_q && idle && !address_valid && !data_valid
      && (response_level == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (csr_aud_size_write_i) begin
      head_q <= '0;
    end else if (response_pop && response_head.record_last && !record_error_d && !halted_q) begin
      head_q <= response_head.record_end;
    end
  end

  always_comb begin
    if (csr_aud_size_write_i) begin
      write_d = '0;
    end else if (restart) begin
      write_d = head_q;
    end else if (emit && record_last) begin
      write_d = response_entry.record_end;
    end else begin
      write_d = write_q;
    end
  end

  // Room for each next write pointer, chosen last so that the choice stays off the adders. After
  // a record the write pointer moves by its length, which the room takes from the sum with the
  // old pointer rather than from the new pointer, so only one carry chain runs.
  logic [OffsetWidth-1:0] room_stay;
  logic [OffsetWidth-1:0] room_restart;
  logic [OffsetWidth-1:0] room_record;

  always_comb begin
    room_stay = (csr_aud_tail_i + ~write_q) & ring_mask;
    room_restart = (csr_aud_tail_i + ~head_q) & ring_mask;
    unique case (record_beats)
      BeatCountWidth'(4):
      room_record = (csr_aud_tail_i + ~write_q - OffsetWidth'(4 * BeatBytes)) & ring_mask;
      BeatCountWidth'(3):
      room_record = (csr_aud_tail_i + ~write_q - OffsetWidth'(3 * BeatBytes)) & ring_mask;
      default: room_record = (csr_aud_tail_i + ~write_q - OffsetWidth'(2 * BeatBytes)) & ring_mask;
    endcase

    if (restart) begin
      room_d = room_restart;
    end else if (emit && record_last) begin
      room_d = room_record;
    end else begin
      room_d = room_stay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q  <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      if (response_pop && response_bad) begin
        error_q <= 1'b1;
      end else if (csr_aud_control_write_i) begin
        error_q <= 1'b0;
      end
      if (response_pop && response_bad) begin
        halted_q <= 1'b1;
      end else if (restart) begin
        halted_q <= 1'b0;
      end
    end
  end

  // Drops. A record whose responses end while halted or with an error is lost as well, so
  // every record made is either behind the head or counted, and all three can meet in a cycle.
  logic [CsrDataWidth-1:0] drops_q;
  logic [DropStepWidth-1:0] drop_step;
  logic drop_response;

  assign drop_response = response_pop && response_head.record_last && (record_error_d || halted_q);
  assign drop_step = DropStepWidth'(drop_full) + DropStepWidth'(drop_ring)
      + DropStepWidth'(drop_response);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else if (drop_step != '0) begin
      drops_q <= drops_q + CsrDataWidth'(drop_step);
    end
  end

  assign aud_csr_head_o  = head_q;
  assign aud_csr_drops_o = drops_q;
  assign aud_csr_error_o = error_q;

  // Statistics, one counter per event. Two sources of unknown reports can fire together.
  localparam int unsigned EventWidth = StatStepWidth + 1;

  logic [StatCount-1:0][  EventWidth-1:0] stat_step;
  logic [StatCount-1:0][CsrDataWidth-1:0] stat_q;

  always_comb begin
    for (int index = 0; index < StatCount; index++) begin
      stat_step[index] = EventWidth'(dec_aud_stat_i[index]);
    end
    stat_step[StatReportsIn] = EventWidth'(xrp_aud_reports_in_i);
    stat_step[StatReportsLost] = EventWidth'(xrp_aud_reports_unknown_i)
        + EventWidth'(slot_aud_report_unknown_i);
    stat_step[StatFrameErrors] = EventWidth'(ing_aud_frame_error_i);
    stat_step[StatStallCycles] = EventWidth'(ing_aud_stall_i);
  end

  for (genvar index = 0; index < StatCount; index++) begin : g_stat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_q[index] <= '0;
      end else if (stat_step[index] != '0) begin
        stat_q[index] <= stat_q[index] + CsrDataWidth'(stat_step[index]);
      end
    end
  end

  assign aud_csr_stat_o = stat_q;

  // The base is 16-byte aligned, and the levels serve the checker
  logic unused_aud;
  assign unused_aud = ^{csr_aud_base_i[BeatShift-1:0], record_level, address_level, data_level};

endmodule

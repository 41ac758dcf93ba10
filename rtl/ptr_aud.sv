// Audit record writer and statistics counters
//
// Records from the decision unit wait in a FIFO of 8, which counts the record being written until
// its last beat is taken. The writer starts one record at a time, checks it against the room in
// the host ring and loads its beats straight into the data port register, cut into INCR bursts at
// the ring end and at 4 KiB boundaries. The head moves past a record once all its responses are
// OKAY, and an error response halts the writer until the host clears the error and every
// response is in.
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
    input  logic [  StatCount-1:0][StatStepWidth-1:0] dec_aud_stat_i,
    input  logic                                      ing_aud_frame_error_i,
    input  logic                                      ing_aud_stall_i,
    input  logic                                      xrp_aud_reports_in_i,
    input  logic                                      xrp_aud_reports_unknown_i,
    input  logic                                      slot_aud_report_unknown_i,
    output logic [  StatCount-1:0][ CsrDataWidth-1:0] aud_csr_stat_o,
    input  logic [MdStatCount-1:0][StatStepWidth-1:0] mdp_aud_stat_i,
    output logic [MdStatCount-1:0][ CsrDataWidth-1:0] aud_csr_md_stat_o,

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
  localparam int unsigned RecordLevelWidth = $clog2(AuditRecordDepth + 1);
  localparam int unsigned OffsetWidth = CsrDataWidth;
  localparam int unsigned PageBits = 12;
  localparam int unsigned MinRingBytes = 256;
  localparam int unsigned CountLsb = 80;
  localparam int unsigned SecondBitmapCount = 48;
  localparam int unsigned ThirdBitmapCount = 176;
  localparam int unsigned ResponseDepth = 16;
  localparam int unsigned ResponseLevelWidth = $clog2(ResponseDepth + 2);
  localparam int unsigned AddressDepth = ResponseDepth;
  localparam int unsigned DropStepWidth = 2;
  localparam logic [2:0] BeatSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef struct packed {
    logic [AuditAddrWidth-1:0] addr;
    logic [7:0] len;
  } address_t;

  typedef struct packed {
    logic record_last;
    logic last;
    logic [AuditDataWidth-1:0] data;
  } data_t;

  // Each burst remembers whether it ends its record, where the record ends, and whether an error
  // has already dropped the record
  typedef struct packed {
    logic record_last;
    logic dropped;
    logic [OffsetWidth-1:0] record_end;
  } response_t;

  // One beat as planned: its burst, if it starts one, and where it ends
  typedef struct packed {
    logic burst_start;
    logic burst_last;
    logic record_last;
    logic ends_record;
    logic [7:0] len;
    logic [AuditAddrWidth-1:0] addr;
  } beat_plan_t;

  // Ring shape
  logic                      ring_valid;
  logic [   OffsetWidth-1:0] ring_mask;
  logic [AuditAddrWidth-1:0] ring_base;

  assign ring_valid = (csr_aud_size_i >= CsrDataWidth'(MinRingBytes))
      && ((csr_aud_size_i & (csr_aud_size_i - 1'b1)) == '0);
  assign ring_mask = csr_aud_size_i - 1'b1;
  assign ring_base = {csr_aud_base_i[AuditAddrWidth-1:BeatShift], BeatShift'(0)};

  // Record length, 32 bytes and 16 more for each further 128 bitmap entries
  function automatic logic [BeatCountWidth-1:0] record_beats(input logic [CountWidth-1:0] count);
    if (count > CountWidth'(ThirdBitmapCount)) begin
      return BeatCountWidth'(4);
    end else if (count > CountWidth'(SecondBitmapCount)) begin
      return BeatCountWidth'(3);
    end
    return BeatCountWidth'(2);
  endfunction

  // Burst plan of one beat of a record that starts at an offset. A burst starts at the first
  // beat, at the ring start and at every 4 KiB page.
  function automatic beat_plan_t plan_beat(
      input logic [OffsetWidth-1:0] offset, input logic [BeatCountWidth-1:0] beats,
      input logic [BeatSelWidth-1:0] beat, input logic [OffsetWidth-1:0] mask,
      input logic [AuditAddrWidth-1:0] base);
    logic [AuditRecordBeats-1:0][OffsetWidth-1:0] beat_offset;
    logic [AuditRecordBeats-1:0] starts;
    logic [AuditRecordBeats-1:0] used;
    logic [PageBits-1:0] page_offset;
    logic [7:0] burst_len;
    logic burst_ends_record;
    beat_plan_t plan;
    for (int index = 0; index < AuditRecordBeats; index++) begin
      beat_offset[index] = (offset + OffsetWidth'(index * BeatBytes)) & mask;
      used[index] = BeatCountWidth'(index) < beats;
      page_offset = base[PageBits-1:0] + beat_offset[index][PageBits-1:0];
      starts[index] = (index == 0) || (beat_offset[index] == '0) || (page_offset == '0);
    end
    plan.burst_start = starts[beat];
    plan.record_last = BeatCountWidth'(beat) == beats - BeatCountWidth'(1);
    plan.burst_last = plan.record_last;
    burst_len = '0;
    burst_ends_record = 1'b1;
    for (int index = 1; index < AuditRecordBeats; index++) begin
      if (BeatSelWidth'(index) > beat && used[index]) begin
        if (starts[index]) begin
          burst_ends_record = 1'b0;
        end else if (burst_ends_record) begin
          burst_len = burst_len + 8'd1;
        end
      end
      if (BeatSelWidth'(index - 1) == beat && starts[index]) begin
        plan.burst_last = 1'b1;
      end
    end
    plan.len = burst_len;
    plan.ends_record = burst_ends_record;
    plan.addr = base + AuditAddrWidth'(beat_offset[beat]);
    return plan;
  endfunction

  // Record FIFO. The waiting records sit in the queue and the record being written in the
  // current registers, so the FIFO holds both and a record that finds it full is dropped.
  logic                        record_push;
  logic                        record_accept;
  logic                        drop_full;
  logic                        waiting_push;
  logic                        waiting_pop;
  logic                        waiting_valid;
  logic                        waiting_ready;
  logic [     RecordWidth-1:0] waiting_record;
  logic [RecordLevelWidth-1:0] waiting_level;
  logic [RecordLevelWidth-1:0] record_level;
  logic                        active_q;

  assign record_push = dec_aud_valid_i && csr_aud_enable_i;
  assign record_level = waiting_level + RecordLevelWidth'(active_q);
  assign drop_full = record_push && record_level == RecordLevelWidth'(AuditRecordDepth);
  assign record_accept = record_push && !drop_full;

  // Start of the next record. The writer is free in the cycle its record leaves, and a record
  // that arrives at a free writer with nothing waiting starts from the input.
  logic                    sending_q;
  logic                    leave;
  logic                    free;
  logic                    start;
  logic                    start_send;
  logic                    start_drop;
  logic  [RecordWidth-1:0] candidate;
  data_t                   data_q;
  logic                    data_valid_q;

  assign leave = active_q && (!sending_q || (data_valid_q && aud_wready_i && data_q.record_last));
  assign free = !active_q || leave;
  assign start = free && (waiting_valid || record_accept) && !csr_aud_size_write_i;
  assign candidate = waiting_valid ? waiting_record : dec_aud_record_i;
  assign waiting_pop = start && waiting_valid;
  assign waiting_push = record_accept && (waiting_valid || !start);

  ptr_fifo #(
      .Width(RecordWidth),
      .Depth(AuditRecordDepth)
  ) u_record_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(waiting_push),
      .push_ready_o(waiting_ready),
      .push_data_i (dec_aud_record_i),
      .pop_valid_o (waiting_valid),
      .pop_ready_i (waiting_pop),
      .pop_data_o  (waiting_record),
      .level_o     (waiting_level)
  );

  // Room between the write offset and the tail of this cycle. We keep (tail - write - 1) mod
  // size, the free bytes less one, so a record of n bytes fits when n + 15 is at most it.
  logic [   OffsetWidth-1:0] write_q;
  logic [   OffsetWidth-1:0] room;
  logic [BeatCountWidth-1:0] candidate_beats;
  logic                      fits;

  assign room = (csr_aud_tail_i + ~write_q) & ring_mask;
  assign candidate_beats = record_beats(candidate[CountLsb+:CountWidth]);
  assign fits = ring_valid
      && ((OffsetWidth'(candidate_beats) << BeatShift) | OffsetWidth'(BeatBytes - 1)) <= room;

  // Responses and the halt. The writer is halted from an error response until the error is
  // cleared and every burst taken by the slave has its response, and the start in the cycle
  // after that edge already sees the new state.
  logic                               response_pop;
  logic                               response_bad;
  logic                               error_q;
  logic                               error_d;
  logic                               halted_q;
  logic                               halted_d;
  logic                               restart;
  logic [$clog2(ResponseDepth+1)-1:0] outstanding_q;
  logic [$clog2(ResponseDepth+1)-1:0] outstanding_d;
  logic                               address_taken;

  assign address_taken = aud_awvalid_o && aud_awready_i;
  assign response_pop = aud_bvalid_i && outstanding_q != '0;
  assign response_bad = response_pop && aud_bresp_i[1];
  assign error_d = response_bad || (error_q && !csr_aud_control_write_i);
  assign outstanding_d = outstanding_q + $bits(
      outstanding_q
  )'(address_taken) - $bits(
      outstanding_q
  )'(response_pop);
  assign restart = halted_q && !error_d && outstanding_d == '0;
  assign halted_d = response_bad || (halted_q && !restart);

  assign start_drop = start && (halted_d || !fits);
  assign start_send = start && !halted_d && fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      error_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      error_q <= error_d;
      halted_q <= halted_d;
    end
  end

  // Record being written
  logic [   RecordWidth-1:0] current_q;
  logic [BeatCountWidth-1:0] current_beats_q;
  logic [   OffsetWidth-1:0] current_offset_q;
  logic [   OffsetWidth-1:0] current_end_q;
  logic [BeatCountWidth-1:0] beat_q;
  logic                      current_dropped_q;
  logic [   OffsetWidth-1:0] candidate_end;

  assign candidate_end = (write_q + (OffsetWidth'(candidate_beats) << BeatShift)) & ring_mask;

  always_ff @(posedge clk_i) begin
    if (start) begin
      current_q <= candidate;
      current_beats_q <= candidate_beats;
      current_offset_q <= write_q;
      current_end_q <= candidate_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      sending_q <= 1'b0;
    end else if (start || leave) begin
      active_q  <= start;
      sending_q <= start_send;
    end
  end

  // Beats. The first beat of a starting record comes from the candidate, later ones from the
  // current registers, and each one waits for a free data port and, when it starts a burst,
  // for room in the address and response queues.
  beat_plan_t                          first_plan;
  beat_plan_t                          current_plan;
  beat_plan_t                          plan;
  logic                                beat_pending;
  logic                                beat_send;
  logic                                slot_free;
  logic                                burst_room;
  logic                                address_ready;
  logic       [    AuditDataWidth-1:0] beat_data;
  logic       [ResponseLevelWidth-1:0] response_level;

  assign first_plan = plan_beat(write_q, candidate_beats, '0, ring_mask, ring_base);
  assign current_plan = plan_beat(
      current_offset_q, current_beats_q, BeatSelWidth'(beat_q), ring_mask, ring_base
  );
  assign plan = start ? first_plan : current_plan;
  assign beat_data = start ? candidate[0+:AuditDataWidth]
      : current_q[BeatSelWidth'(beat_q)*AuditDataWidth+:AuditDataWidth];
  assign beat_pending = start ? start_send : sending_q && beat_q < current_beats_q;
  assign slot_free = !data_valid_q || aud_wready_i;
  assign burst_room = address_ready
      && (response_level < ResponseLevelWidth'(ResponseDepth) || response_pop);
  assign beat_send = beat_pending && slot_free && (!plan.burst_start || burst_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (start || beat_send) begin
      beat_q <= start ? BeatCountWidth'(beat_send) : beat_q + BeatCountWidth'(1);
    end
  end

  // Data port register, cleared from the reset pin on so that the valid is low from the
  // assertion of the reset. The last flags load only with a beat, because the plan is unknown
  // while no record is sent and wlast must be known after reset.
  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      data_valid_q <= 1'b0;
      data_q <= '0;
    end else if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else if (slot_free) begin
      data_valid_q <= beat_send;
      data_q.record_last <= beat_send && plan.record_last;
      data_q.last <= beat_send && plan.burst_last;
      data_q.data <= beat_data;
    end
  end

  // Address queue. It holds no more bursts than wait for responses, so it never holds a beat.
  address_t                              address_head;
  address_t                              address_entry;
  logic                                  address_valid;
  logic                                  address_push;
  logic     [$clog2(AddressDepth+1)-1:0] address_level;

  assign address_push = beat_send && plan.burst_start;
  assign address_entry.addr = plan.addr;
  assign address_entry.len = plan.len;

  ptr_fifo #(
      .Width($bits(address_t)),
      .Depth(AddressDepth),
      .RegisteredOutput(1'b1)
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

  assign aud_awvalid_o = address_valid;
  assign aud_awaddr_o  = address_head.addr;
  assign aud_awlen_o   = address_head.len;
  assign aud_awsize_o  = BeatSize;
  assign aud_awburst_o = BurstIncr;
  assign aud_awcache_o = CacheBufferable;
  assign aud_awprot_o  = '0;
  assign aud_wvalid_o  = data_valid_q;
  assign aud_wdata_o   = data_q.data;
  assign aud_wstrb_o   = '1;
  assign aud_wlast_o   = data_q.last;

  // Response queue, one entry per burst from its address on. It takes a push in the cycle of a
  // response with 16 bursts queued, so it is one entry deeper than the limit.
  response_t                               response_head;
  response_t                               response_entry;
  logic                                    response_valid;
  logic                                    response_ready;
  logic                                    response_dropped;
  logic      [$clog2(ResponseDepth+1)-1:0] skip_q;

  assign response_entry.record_last = plan.ends_record;
  assign response_entry.dropped = !start && current_dropped_q;
  assign response_entry.record_end = start ? candidate_end : current_end_q;

  ptr_fifo #(
      .Width($bits(response_t)),
      .Depth(ResponseDepth + 1)
  ) u_response_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(address_push),
      .push_ready_o(response_ready),
      .push_data_i (response_entry),
      .pop_valid_o (response_valid),
      .pop_ready_i (response_pop),
      .pop_data_o  (response_head),
      .level_o     (response_level)
  );

  // An error drops every record written and not yet complete: the bursts queued at that edge are
  // skipped, and the rest of the record being sent carries the mark
  assign response_dropped = response_bad || skip_q != '0 || response_head.dropped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (response_bad) begin
      skip_q <= $bits(skip_q)'(response_level - 1'b1 + ResponseLevelWidth'(address_push));
    end else if (response_pop && skip_q != '0) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_dropped_q <= 1'b0;
    end else if (start || response_bad) begin
      current_dropped_q <= !start;
    end
  end

  // Head and write offset. An error puts the write offset back at the head, where the writer
  // starts again once it is released.
  logic [OffsetWidth-1:0] head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (csr_aud_size_write_i) begin
      head_q <= '0;
    end else if (response_pop && response_head.record_last && !response_dropped) begin
      head_q <= response_head.record_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else if (csr_aud_size_write_i) begin
      write_q <= '0;
    end else if (response_bad) begin
      write_q <= head_q;
    end else if (start_send) begin
      write_q <= candidate_end;
    end
  end

  // Drops at the FIFO, at the start and at the last response of a record an error dropped
  logic [ CsrDataWidth-1:0] drops_q;
  logic [DropStepWidth-1:0] drop_step;
  logic                     drop_response;
  logic                     start_drop_q;

  // The start decision runs a cycle ahead of the record's start, and a record dropped there
  // leaves at the end of its start cycle, so its count waits one edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_drop_q <= 1'b0;
    end else begin
      start_drop_q <= start_drop;
    end
  end

  assign drop_response = response_pop && response_head.record_last && response_dropped;
  assign drop_step = DropStepWidth'(drop_full) + DropStepWidth'(start_drop_q)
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

  // Market-data counters
  logic [MdStatCount-1:0][CsrDataWidth-1:0] md_stat_q;

  for (genvar index = 0; index < MdStatCount; index++) begin : g_md_stat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        md_stat_q[index] <= '0;
      end else if (mdp_aud_stat_i[index] != '0) begin
        md_stat_q[index] <= md_stat_q[index] + CsrDataWidth'(mdp_aud_stat_i[index]);
      end
    end
  end

  assign aud_csr_md_stat_o = md_stat_q;

  // The base is 16-byte aligned, only the upper response bit tells an error, and the level serves
  // the checker
  logic unused_aud;
  assign unused_aud = ^{csr_aud_base_i[BeatShift-1:0], aud_bresp_i[0], address_level};

endmodule

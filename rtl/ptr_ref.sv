// Instrument table, one read per lane per cycle
//
// The table is held in InstrumentCopyCount copies, each serving its own group of lanes. Updates go
// into a pending FIFO, and its head is offered to every copy that still needs it. A copy refuses a
// write only while the target bank still holds an earlier write and is being read, so the FIFO lets
// further updates in behind such a head. Every lane read compares its row with the update arriving
// in that cycle and with every pending entry, and the newest match replaces the RAM data, so the
// new record is seen from the beat that carries the update marker on.
module ptr_ref
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t   ing_ref_beat_s1_i,
    input update_t ing_ref_update_s1_i,

    output instr_rec_t [LaneCount-1:0] ref_lane_instr_s2_o,
    output logic                       ref_ing_update_ready_o,
    output logic                       ref_init_done_o
);

  localparam int unsigned ReadPorts = LaneCount / InstrumentCopyCount;
  localparam int unsigned RecordWidth = $bits(instr_rec_t);
  localparam int unsigned AddrWidth = InstrumentWidth;
  localparam int unsigned TableBanks = 4;
  localparam logic [AddrWidth-1:0] LastRow = AddrWidth'(InstrumentCount - 1);
  localparam int unsigned PendingDepth = UpdateQueueDepth;
  localparam int unsigned PendingIndexWidth = $clog2(PendingDepth);
  localparam int unsigned PendingLevelWidth = $clog2(PendingDepth + 1);

  if (InstrumentCopyCount * ReadPorts != LaneCount) begin : g_bad_copies
    $error("ptr_ref needs InstrumentCopyCount to divide LaneCount");
  end

  if ((PendingDepth & (PendingDepth - 1)) != 0 || PendingDepth < 2) begin : g_bad_pending_depth
    $error("ptr_ref needs a power-of-two pending FIFO of at least two entries");
  end

  typedef struct packed {
    logic [AddrWidth-1:0] row;
    instr_rec_t record;
  } instr_write_t;

  // Lane addresses
  logic [LaneCount-1:0]                lane_read;
  logic [LaneCount-1:0][AddrWidth-1:0] lane_addr;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [31:0] instrument;
      instrument = ing_ref_beat_s1_i.data[lane*LaneWidth+:32];
      lane_read[lane] = ing_ref_beat_s1_i.valid && ing_ref_beat_s1_i.entry_valid[lane]
          && instrument < 32'(InstrumentCount);
      lane_addr[lane] = instrument[AddrWidth-1:0];
    end
  end

  // The rest of the beat is for other units
  logic unused_beat;

  assign unused_beat = ^ing_ref_beat_s1_i;

  // Init engine
  logic                           init_done_q;
  logic [          AddrWidth-1:0] init_row_q;
  logic                           init_step;
  logic [InstrumentCopyCount-1:0] copy_wr_valid;
  logic [InstrumentCopyCount-1:0] copy_wr_ready;

  assign init_step = !init_done_q && &copy_wr_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (init_step) begin
      init_row_q  <= init_row_q + AddrWidth'(1);
      init_done_q <= init_row_q == LastRow;
    end
  end

  // New update
  logic                update_take;
  logic         [15:0] update_index;
  instr_write_t        update_write;

  // An index beyond the table has no row to write, so the update is dropped.
  assign update_index = ing_ref_update_s1_i.index;
  assign update_take = init_done_q && ing_ref_update_s1_i.kind == UpdInstrument
      && update_index < 16'(InstrumentCount);
  assign update_write.row = update_index[AddrWidth-1:0];
  assign update_write.record = decode_instr(ing_ref_update_s1_i);

  // Pending FIFO. An entry is live while some copy still needs it.
  instr_write_t                                                    pending_q       [PendingDepth];
  logic         [       PendingDepth-1:0][InstrumentCopyCount-1:0] pending_need_q;
  logic         [  PendingIndexWidth-1:0]                          pending_head_q;
  logic         [  PendingIndexWidth-1:0]                          pending_tail_q;
  logic         [  PendingLevelWidth-1:0]                          pending_level_q;
  logic         [InstrumentCopyCount-1:0]                          head_need;
  logic         [InstrumentCopyCount-1:0]                          copy_accept;
  logic                                                            pending_push;
  logic                                                            pending_pop;

  assign head_need = pending_need_q[pending_head_q];
  assign copy_accept = copy_wr_valid & copy_wr_ready;
  assign pending_push = update_take;
  assign pending_pop = init_done_q && (head_need != '0) && ((head_need & ~copy_accept) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_head_q <= '0;
    end else if (pending_pop) begin
      pending_head_q <= pending_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_tail_q <= '0;
    end else if (pending_push) begin
      pending_tail_q <= pending_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_level_q <= '0;
    end else if (pending_push != pending_pop) begin
      pending_level_q <= pending_push ? pending_level_q + 1'b1 : pending_level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_need_q <= '0;
    end else begin
      if (init_done_q) begin
        pending_need_q[pending_head_q] <= head_need & ~copy_accept;
      end
      if (pending_push) begin
        pending_need_q[pending_tail_q] <= '1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_push) begin
      pending_q[pending_tail_q] <= update_write;
    end
  end

  // The framer pops on this cycle's ready, so we keep room for the update arriving now and for one
  // more on the next edge. A pop in this cycle is not counted, because it depends on the reads.
  assign ref_ing_update_ready_o = init_done_q
      && (32'(pending_level_q) + 32'(update_take) < PendingDepth);
  assign ref_init_done_o = init_done_q;

  // Write port, the init rows first, then the FIFO head
  logic       [AddrWidth-1:0] wr_addr;
  instr_rec_t                 wr_rec;

  always_comb begin
    if (!init_done_q) begin
      wr_addr = init_row_q;
      wr_rec  = '0;
    end else begin
      wr_addr = pending_q[pending_head_q].row;
      wr_rec  = pending_q[pending_head_q].record;
    end
  end

  // Copies
  logic [LaneCount-1:0][RecordWidth-1:0] lane_rdata;

  for (genvar copy = 0; copy < InstrumentCopyCount; copy++) begin : g_copy
    assign copy_wr_valid[copy] = !init_done_q || head_need[copy];

    ptr_ram_nr1w #(
        .Depth    (InstrumentCount),
        .Width    (RecordWidth),
        .ReadPorts(ReadPorts),
        .Banks    (TableBanks)
    ) u_table (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .rd_req_i  (lane_read[copy*ReadPorts+:ReadPorts]),
        .rd_addr_i (lane_addr[copy*ReadPorts+:ReadPorts]),
        .rd_data_o (lane_rdata[copy*ReadPorts+:ReadPorts]),
        .wr_valid_i(copy_wr_valid[copy]),
        .wr_ready_o(copy_wr_ready[copy]),
        .wr_addr_i (wr_addr),
        .wr_data_i (wr_rec)
    );
  end

  // Bypass. A copy returns the old row when it is read in the cycle it takes a write, and before
  // that cycle, so a read takes the newest pending record of its row instead. The new update is
  // newer than every entry and lands at the tail. Only the entry index is registered, because a
  // matched entry stays in place for the next cycle.
  logic [LaneCount-1:0]                        lane_hit;
  logic [LaneCount-1:0][PendingIndexWidth-1:0] lane_hit_index;
  logic [LaneCount-1:0]                        lane_read_q;
  logic [LaneCount-1:0]                        lane_hit_q;
  logic [LaneCount-1:0][PendingIndexWidth-1:0] lane_hit_index_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [PendingDepth-1:0] match;
      logic                    update_match;
      logic                    found_below;

      for (int entry = 0; entry < PendingDepth; entry++) begin
        match[entry] = (pending_need_q[entry] != '0) && (pending_q[entry].row == lane_addr[lane]);
      end
      update_match = update_take && (update_write.row == lane_addr[lane]);

      // Live entries run from the head up to the tail, so the newest match is the highest one
      // below the tail, or failing that the highest one above it
      found_below = 1'b0;
      lane_hit_index[lane] = pending_tail_q;
      if (!update_match) begin
        for (int entry = 0; entry < PendingDepth; entry++) begin
          if (match[entry]) begin
            if (PendingIndexWidth'(entry) < pending_tail_q) begin
              lane_hit_index[lane] = PendingIndexWidth'(entry);
              found_below = 1'b1;
            end else if (!found_below) begin
              lane_hit_index[lane] = PendingIndexWidth'(entry);
            end
          end
        end
      end
      lane_hit[lane] = lane_read[lane] && (update_match || (match != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_read_q <= '0;
      lane_hit_q  <= '0;
    end else begin
      lane_read_q <= lane_read;
      lane_hit_q  <= lane_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (lane_hit[lane]) begin
        lane_hit_index_q[lane] <= lane_hit_index[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!lane_read_q[lane]) begin
        ref_lane_instr_s2_o[lane] = '0;
      end else if (lane_hit_q[lane]) begin
        ref_lane_instr_s2_o[lane] = pending_q[lane_hit_index_q[lane]].record;
      end else begin
        ref_lane_instr_s2_o[lane] = instr_rec_t'(lane_rdata[lane]);
      end
    end
  end

endmodule

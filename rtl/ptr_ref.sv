// Instrument table, one read per lane per cycle
//
// The table is held in InstrumentCopyCount copies, each serving its own group of lanes. An update
// is offered to every copy at once and stays pending in a copy until that copy takes it. Until
// then reads of the same row are served from the update register, so the new record is seen from
// the beat that carries the update marker on.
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

  if (InstrumentCopyCount * ReadPorts != LaneCount) begin : g_bad_copies
    $error("ptr_ref needs InstrumentCopyCount to divide LaneCount");
  end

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

  // New update and its pending copies
  logic                                 update_take;
  logic       [                   15:0] update_index;
  logic       [InstrumentCopyCount-1:0] pend_q;
  logic       [          AddrWidth-1:0] update_addr_q;
  instr_rec_t                           update_rec_q;

  // An index beyond the table has no row to write, so the update is dropped.
  assign update_index = ing_ref_update_s1_i.index;
  assign update_take = init_done_q && ing_ref_update_s1_i.kind == UpdInstrument
      && update_index < 16'(InstrumentCount);

  always_ff @(posedge clk_i) begin
    if (update_take) begin
      update_addr_q <= update_index[AddrWidth-1:0];
      update_rec_q  <= decode_instr(ing_ref_update_s1_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int copy = 0; copy < InstrumentCopyCount; copy++) begin
        pend_q[copy] <= init_done_q && copy_wr_valid[copy] && !copy_wr_ready[copy];
      end
    end
  end

  // Ready is also low in the cycle an update arrives. The framer pops on this cycle's ready, and
  // a second update must not land before we know whether every copy took the first.
  assign ref_ing_update_ready_o = init_done_q && !(|pend_q) && !update_take;
  assign ref_init_done_o = init_done_q;

  // Write port
  logic       [AddrWidth-1:0] wr_addr;
  instr_rec_t                 wr_rec;

  always_comb begin
    if (!init_done_q) begin
      wr_addr = init_row_q;
      wr_rec  = '0;
    end else if (update_take) begin
      wr_addr = update_index[AddrWidth-1:0];
      wr_rec  = decode_instr(ing_ref_update_s1_i);
    end else begin
      wr_addr = update_addr_q;
      wr_rec  = update_rec_q;
    end
  end

  // Copies
  logic [LaneCount-1:0][RecordWidth-1:0] lane_rdata;

  for (genvar copy = 0; copy < InstrumentCopyCount; copy++) begin : g_copy
    assign copy_wr_valid[copy] = !init_done_q || update_take || pend_q[copy];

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

  // Bypass. A read in the cycle an update is offered to a copy, or while it is pending there,
  // returns the old row from that copy, so we take the record from the update register.
  logic [LaneCount-1:0] lane_hit;
  logic [LaneCount-1:0] lane_read_q;
  logic [LaneCount-1:0] lane_hit_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lane_hit[lane] = lane_read[lane]
          && ((update_take && lane_addr[lane] == update_index[AddrWidth-1:0])
              || (pend_q[lane/ReadPorts] && lane_addr[lane] == update_addr_q));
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

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!lane_read_q[lane]) begin
        ref_lane_instr_s2_o[lane] = '0;
      end else if (lane_hit_q[lane]) begin
        ref_lane_instr_s2_o[lane] = update_rec_q;
      end else begin
        ref_lane_instr_s2_o[lane] = instr_rec_t'(lane_rdata[lane]);
      end
    end
  end

endmodule

// Instrument table, one read per lane per cycle
//
// Every lane reads its own copy of the table, split into four single-port banks by the low bits
// of the instrument id. An update is applied with its marker: it goes into its bank's store, and
// every read compares its row with the store and with the update arriving in that cycle, so the
// newest record is seen from the marker's beat on. A lane writes the oldest store entry it still
// lacks into a bank in any cycle it does not read a new row there. A lane that reads the row it
// read in the cycle before takes the previous data again and leaves the bank free, so a hot
// instrument never blocks its bank. When a store gets close to full we hold the ingress for a
// cycle, which frees every bank.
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
    output logic                       ref_ing_hold_o,
    output logic                       ref_init_done_o
);

  localparam int unsigned RecordWidth = $bits(instr_rec_t);
  localparam int unsigned AddrWidth = InstrumentWidth;
  localparam int unsigned TableBanks = 4;
  localparam int unsigned BankBits = $clog2(TableBanks);
  localparam int unsigned BankDepth = InstrumentCount / TableBanks;
  localparam int unsigned RowWidth = $clog2(BankDepth);
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(BankDepth - 1);
  localparam int unsigned StoreDepth = UpdateQueueDepth;
  localparam int unsigned StoreIndexWidth = $clog2(StoreDepth);
  localparam int unsigned StorePtrWidth = StoreIndexWidth + 1;
  localparam int unsigned StoreHoldLevel = StoreDepth - 1;

  if ((StoreDepth & (StoreDepth - 1)) != 0 || StoreDepth < 4) begin : g_bad_store_depth
    $error("ptr_ref needs a power-of-two store of at least four entries");
  end

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    instr_rec_t record;
  } instr_write_t;

  // Lane reads. A lane that reads the row of its last cycle again reuses that data.
  logic [LaneCount-1:0]                lane_read;
  logic [LaneCount-1:0][AddrWidth-1:0] lane_addr;
  logic [LaneCount-1:0][ BankBits-1:0] lane_bank;
  logic [LaneCount-1:0][ RowWidth-1:0] lane_row;
  logic [LaneCount-1:0]                lane_reuse;
  logic [LaneCount-1:0]                lane_read_q;
  logic [LaneCount-1:0][AddrWidth-1:0] lane_addr_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [31:0] instrument;
      instrument = ing_ref_beat_s1_i.data[lane*LaneWidth+:32];
      lane_read[lane] = ing_ref_beat_s1_i.valid && ing_ref_beat_s1_i.entry_valid[lane]
          && instrument < 32'(InstrumentCount);
      lane_addr[lane] = instrument[AddrWidth-1:0];
      lane_bank[lane] = lane_addr[lane][BankBits-1:0];
      lane_row[lane] = lane_addr[lane][AddrWidth-1:BankBits];
      lane_reuse[lane] = lane_read[lane] && lane_read_q[lane] && lane_addr_q[lane] == lane_addr[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_read_q <= '0;
      lane_addr_q <= '0;
    end else begin
      lane_read_q <= lane_read;
      lane_addr_q <= lane_addr;
    end
  end

  // The rest of the beat is for other units
  logic unused_beat;

  assign unused_beat = ^ing_ref_beat_s1_i;

  // Init engine, one row of every bank per cycle
  logic                init_done_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + RowWidth'(1);
      init_done_q <= init_row_q == LastRow;
    end
  end

  assign ref_init_done_o = init_done_q;
  assign ref_ing_update_ready_o = init_done_q;

  // New update. An index beyond the table has no row to write, so the update is dropped.
  logic                update_take;
  logic         [15:0] update_index;
  instr_write_t        update_write;
  logic [BankBits-1:0] update_bank;

  assign update_index = ing_ref_update_s1_i.index;
  assign update_take = init_done_q && ing_ref_update_s1_i.kind == UpdInstrument
      && update_index < 16'(InstrumentCount);
  assign update_write.addr = update_index[AddrWidth-1:0];
  assign update_write.record = decode_instr(ing_ref_update_s1_i);
  assign update_bank = update_write.addr[BankBits-1:0];

  // Stores, one ring per bank. An entry lives from head to tail, and each lane keeps its own
  // write pointer between them.
  instr_write_t [TableBanks-1:0][StoreDepth-1:0]                    store_q;
  logic         [TableBanks-1:0][StorePtrWidth-1:0]                 store_head_q;
  logic         [TableBanks-1:0][StorePtrWidth-1:0]                 store_tail_q;
  logic         [ LaneCount-1:0][TableBanks-1:0][StorePtrWidth-1:0] write_ptr_q;
  logic         [ LaneCount-1:0][TableBanks-1:0]                    bank_busy;
  logic         [ LaneCount-1:0][TableBanks-1:0]                    bank_drain;
  logic         [TableBanks-1:0][StorePtrWidth-1:0]                 store_head_d;
  logic         [TableBanks-1:0][StorePtrWidth-1:0]                 store_tail_d;
  logic         [TableBanks-1:0]                                    store_retire;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        bank_busy[lane][bank] = lane_read[lane] && !lane_reuse[lane]
            && lane_bank[lane] == BankBits'(bank);
        bank_drain[lane][bank] = init_done_q && write_ptr_q[lane][bank] != store_tail_q[bank]
            && !bank_busy[lane][bank];
      end
    end
  end

  // The head entry leaves once every lane has written it, counting this cycle's writes
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      store_retire[bank] = store_head_q[bank] != store_tail_q[bank];
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (write_ptr_q[lane][bank] == store_head_q[bank] && !bank_drain[lane][bank]) begin
          store_retire[bank] = 1'b0;
        end
      end
      store_head_d[bank] = store_head_q[bank] + StorePtrWidth'(store_retire[bank]);
      store_tail_d[bank] = store_tail_q[bank]
          + StorePtrWidth'(update_take && update_bank == BankBits'(bank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_head_q <= '0;
      store_tail_q <= '0;
      write_ptr_q  <= '0;
    end else begin
      store_head_q <= store_head_d;
      store_tail_q <= store_tail_d;
      for (int lane = 0; lane < LaneCount; lane++) begin
        for (int bank = 0; bank < TableBanks; bank++) begin
          if (bank_drain[lane][bank]) begin
            write_ptr_q[lane][bank] <= write_ptr_q[lane][bank] + StorePtrWidth'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      if (update_take && update_bank == BankBits'(bank)) begin
        store_q[bank][store_tail_q[bank][StoreIndexWidth-1:0]] <= update_write;
      end
    end
  end

  // Ingress hold on the levels after this edge. Two more updates can arrive before the hold
  // takes effect, and a held cycle frees every bank.
  logic [TableBanks-1:0][StorePtrWidth-1:0] store_level_d;

  always_comb begin
    ref_ing_hold_o = 1'b0;
    for (int bank = 0; bank < TableBanks; bank++) begin
      store_level_d[bank] = store_tail_d[bank] - store_head_d[bank];
      if (store_level_d[bank] >= StorePtrWidth'(StoreHoldLevel)) begin
        ref_ing_hold_o = 1'b1;
      end
    end
  end

  // Lane copies
  logic [LaneCount-1:0][TableBanks-1:0][RecordWidth-1:0] bank_rdata;
  logic [LaneCount-1:0][ BankBits-1:0]                   lane_bank_q;

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    for (genvar bank = 0; bank < TableBanks; bank++) begin : g_bank
      logic                 bank_req;
      logic                 bank_we;
      logic [RowWidth-1:0]  bank_row;
      instr_write_t         drain_entry;

      assign drain_entry = store_q[bank][write_ptr_q[lane][bank][StoreIndexWidth-1:0]];
      assign bank_we = !init_done_q || bank_drain[lane][bank];
      assign bank_req = bank_we || bank_busy[lane][bank];

      always_comb begin
        if (!init_done_q) begin
          bank_row = init_row_q;
        end else if (bank_drain[lane][bank]) begin
          bank_row = drain_entry.addr[AddrWidth-1:BankBits];
        end else begin
          bank_row = lane_row[lane];
        end
      end

      ptr_ram_1p #(
          .Depth(BankDepth),
          .Width(RecordWidth)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (bank_req),
          .we_i   (bank_we),
          .addr_i (bank_row),
          .wdata_i(init_done_q ? drain_entry.record : '0),
          .rdata_o(bank_rdata[lane][bank])
      );
    end
  end

  // Bypass. A read takes the newest store entry of its row, or the update arriving now, and a
  // reused row takes the data the lane returned in this cycle. The choice is registered with
  // its record, since a store entry can leave and be replaced before the data is used.
  logic       [LaneCount-1:0] lane_capture;
  instr_rec_t [LaneCount-1:0] lane_capture_rec;
  logic       [LaneCount-1:0] lane_capture_q;
  instr_rec_t [LaneCount-1:0] lane_capture_rec_q;
  instr_rec_t [LaneCount-1:0] lane_data;

  logic [LaneCount-1:0] lane_store_hit;
  instr_rec_t [LaneCount-1:0] lane_store_rec;

  always_comb begin
    lane_store_hit = '0;
    lane_store_rec = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        for (int age = 0; age < StoreDepth; age++) begin
          logic [StoreIndexWidth-1:0] slot;
          slot = store_head_q[bank][StoreIndexWidth-1:0] + StoreIndexWidth'(age);
          if (lane_bank[lane] == BankBits'(bank)
              && StorePtrWidth'(age) < store_tail_q[bank] - store_head_q[bank]
              && store_q[bank][slot].addr == lane_addr[lane]) begin
            lane_store_hit[lane] = 1'b1;
            lane_store_rec[lane] = store_q[bank][slot].record;
          end
        end
      end
    end
  end

  always_comb begin
    lane_capture = '0;
    lane_capture_rec = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (update_take && update_write.addr == lane_addr[lane]) begin
        lane_capture[lane] = lane_read[lane];
        lane_capture_rec[lane] = update_write.record;
      end else if (lane_store_hit[lane]) begin
        lane_capture[lane] = lane_read[lane];
        lane_capture_rec[lane] = lane_store_rec[lane];
      end else begin
        lane_capture[lane] = lane_reuse[lane];
        lane_capture_rec[lane] = lane_data[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_capture_q <= '0;
      lane_bank_q <= '0;
    end else begin
      lane_capture_q <= lane_capture;
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (lane_read[lane]) begin
          lane_bank_q[lane] <= lane_bank[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (lane_capture[lane]) begin
        lane_capture_rec_q[lane] <= lane_capture_rec[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (lane_capture_q[lane]) begin
        lane_data[lane] = lane_capture_rec_q[lane];
      end else begin
        lane_data[lane] = instr_rec_t'(bank_rdata[lane][lane_bank_q[lane]]);
      end
      ref_lane_instr_s2_o[lane] = lane_read_q[lane] ? lane_data[lane] : '0;
    end
  end

endmodule

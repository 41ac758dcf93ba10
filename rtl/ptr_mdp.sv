// Market-data reference prices
//
// One copy of the table per lane, each InstrumentCount words of {valid, stamp, price} in the
// kit's 128x64 two-port register files. A lane reads its copy on the read port in every cycle
// it has an entry, at the edge of its instrument read, and every taken record is written into
// every copy on the write ports two edges after its handshake, so the writes need no
// arbitration. A read that meets the write of its word at its edge takes the written word
// through a forwarding register, since the register file returns unknown data then. A clear
// (host or reset) sweeps the table, one row of every macro per cycle, while the market-data
// port is not ready, and every read from the clear's read edge to the end of the sweep is
// forced invalid. The peek reads lane 0's copy in a cycle in which lane 0 reads nothing.
module ptr_mdp
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned           AgeUnitLog2 = MdAgeUnitLog2,
    parameter logic [MdAgeWidth-1:0] AgeLimit    = MdAgeLimit
) (
    input logic clk_i,
    input logic rst_ni,

    // Market-data records
    input  logic                   md_tvalid_i,
    output logic                   md_tready_o,
    input  logic [MdDataWidth-1:0] md_tdata_i,

    // Lane reads and queued updates, with the beat in its ingest cycle
    input beat_t   ing_mdp_beat_s1_i,
    input update_t ing_mdp_update_s1_i,

    // Words and age terms for the beat in its lookup cycle
    output md_word_t [ LaneCount-1:0] mdp_lane_word_s2_o,
    output logic     [MdAgeWidth-1:0] mdp_lane_now_s2_o,
    output logic                      mdp_lane_saturated_s2_o,
    output logic     [MdAgeWidth-1:0] mdp_lane_max_age_s2_o,

    // Peek
    input  logic            csr_mdp_peek_valid_i,
    input  logic [    31:0] csr_mdp_peek_instrument_i,
    output logic            mdp_csr_peek_done_o,
    output md_peek_result_t mdp_csr_peek_o,

    // Counter steps: records taken, records dropped, clears applied
    output logic mdp_aud_record_o,
    output logic mdp_aud_drop_o,
    output logic mdp_aud_clear_o,

    output logic mdp_init_done_o
);

  localparam int unsigned AddrWidth = InstrumentWidth;
  localparam int unsigned WordWidth = $bits(md_word_t);
  localparam logic [MdRowWidth-1:0] LastRow = MdRowWidth'(MdTableRows - 1);

  if (WordWidth != 64) begin : g_bad_word
    $error("ptr_mdp needs a 64-bit market-data word");
  end

  if (InstrumentCount % MdTableRows != 0) begin : g_bad_count
    $error("ptr_mdp needs an instrument count that is a multiple of 128");
  end

  // Queued updates, applied in the cycle they are held (edge e to e + 1)
  logic clear_s1;
  logic max_age_s1;

  assign clear_s1 = ing_mdp_update_s1_i.kind == UpdMdClear;
  assign max_age_s1 = ing_mdp_update_s1_i.kind == UpdMdMaxAge;
  assign mdp_aud_clear_o = clear_s1;

  logic [MdAgeWidth-1:0] max_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_age_q <= '0;
    end else if (max_age_s1) begin
      max_age_q <= ing_mdp_update_s1_i.data[0][MdAgeWidth-1:0];
    end
  end

  // Age counter C, in units of 2^AgeUnitLog2 cycles. It is 0 from the edge after a clear
  // and after reset, and stops at AgeLimit.
  logic                  age_step;
  logic [MdAgeWidth-1:0] age_q;

  if (AgeUnitLog2 == 0) begin : g_no_prescale
    assign age_step = 1'b1;
  end else begin : g_prescale
    logic [AgeUnitLog2-1:0] prescale_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prescale_q <= '0;
      end else if (clear_s1) begin
        prescale_q <= '0;
      end else begin
        prescale_q <= prescale_q + AgeUnitLog2'(1);
      end
    end

    assign age_step = &prescale_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (clear_s1) begin
      age_q <= '0;
    end else if (age_step && age_q != AgeLimit) begin
      age_q <= age_q + MdAgeWidth'(1);
    end
  end

  // Records. A record accepted at edge m is in rec_q from m to m + 1, where it is counted and
  // stamped with C(m).
  md_record_t rec_q;
  logic       rec_valid_q;
  logic       rec_known;
  logic       rec_take;
  logic       md_tready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= md_tvalid_i && md_tready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_tvalid_i && md_tready_q) begin
      rec_q <= md_record_t'(md_tdata_i);
    end
  end

  assign rec_known = rec_q.instrument < MdInstrumentWidth'(InstrumentCount);
  assign rec_take = rec_valid_q && rec_known;
  assign mdp_aud_record_o = rec_take;
  assign mdp_aud_drop_o = rec_valid_q && !rec_known;

  // Write register, from m + 1 to m + 2 for a record accepted at m, or one row of a sweep.
  // A clear held from e to e + 1 starts the sweep at e + 1, so rows 0 to 127 are written at
  // edges e + 2 to e + 129 and the records accepted at e and e + 1 are never written. Reset
  // leaves the register as a clear at e = r - 1 would.
  logic                     sweep_next;
  logic                     wr_all_q;
  logic                     wr_one_q;
  logic     [AddrWidth-1:0] wr_addr_q;
  md_word_t                 wr_word_q;
  logic                     init_done_q;

  assign sweep_next = clear_s1 || (wr_all_q && wr_addr_q[MdRowWidth-1:0] != LastRow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_all_q    <= 1'b1;
      wr_one_q    <= 1'b0;
      wr_addr_q   <= '0;
      wr_word_q   <= '0;
      md_tready_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      wr_all_q    <= sweep_next;
      wr_one_q    <= !sweep_next && rec_take;
      md_tready_q <= !sweep_next;
      if (!sweep_next) begin
        init_done_q <= 1'b1;
      end
      if (clear_s1) begin
        wr_addr_q <= '0;
        wr_word_q <= '0;
      end else if (sweep_next) begin
        // The row counts up in the low bits
        wr_addr_q <= wr_addr_q + AddrWidth'(1);
        wr_word_q <= '0;
      end else begin
        wr_addr_q       <= AddrWidth'(rec_q.instrument);
        wr_word_q.valid <= !rec_q.flags[MdFlagClear];
        wr_word_q.stamp <= age_q;
        wr_word_q.price <= rec_q.flags[MdFlagClear] ? '0 : rec_q.price;
      end
    end
  end

  assign md_tready_o = md_tready_q;
  assign mdp_init_done_o = init_done_q;

  // Lane reads, with the beat in its ingest cycle: the address goes to the register file in
  // this cycle and the word comes back in the lookup cycle
  logic [LaneCount-1:0]                lane_read;
  logic [LaneCount-1:0][AddrWidth-1:0] lane_addr;

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane_read
    logic [31:0] instrument;

    assign instrument = ing_mdp_beat_s1_i.data[lane*LaneWidth+:32];
    assign lane_read[lane] = ing_mdp_beat_s1_i.valid && ing_mdp_beat_s1_i.entry_valid[lane]
        && instrument < 32'(InstrumentCount);
    assign lane_addr[lane] = instrument[AddrWidth-1:0];
  end

  // The rest of the beat and of the update is for other units
  logic unused_inputs;

  assign unused_inputs = ^{ing_mdp_beat_s1_i, ing_mdp_update_s1_i.index,
                           ing_mdp_update_s1_i.data[StageWordCount-1:1],
                           ing_mdp_update_s1_i.data[0][31:MdAgeWidth]};

  // Peek. A start held from w to w + 1 waits from w + 1 for a cycle in which lane 0 reads
  // nothing, and reads lane 0's copy at the end of that cycle (edge x).
  logic                 peek_pend_q;
  logic                 peek_known_q;
  logic [AddrWidth-1:0] peek_addr_q;
  logic                 peek_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_pend_q <= 1'b0;
    end else if (csr_mdp_peek_valid_i) begin
      peek_pend_q <= 1'b1;
    end else if (peek_go) begin
      peek_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_mdp_peek_valid_i) begin
      peek_known_q <= csr_mdp_peek_instrument_i < 32'(InstrumentCount);
      peek_addr_q  <= csr_mdp_peek_instrument_i[AddrWidth-1:0];
    end
  end

  assign peek_go = peek_pend_q && !lane_read[0];

  // Read ports. Lane 0's port takes the peek when lane 0 has no read.
  logic [LaneCount-1:0]                port_read;
  logic [LaneCount-1:0][AddrWidth-1:0] port_addr;

  always_comb begin
    port_read = lane_read;
    port_addr = lane_addr;
    if (peek_go) begin
      port_read[0] = peek_known_q;
      port_addr[0] = peek_addr_q;
    end
  end

  // Forwarding, decided in the cycle of the read. A read at the edge that writes its word takes
  // the written word. A read in the cycle of a clear or during a sweep sees the word invalid,
  // and a port that reads nothing shows a zero word. The forwarded word does not wait for the
  // address compare, which only picks it.
  logic                     read_forced;
  logic     [LaneCount-1:0] fwd_d;
  md_word_t [LaneCount-1:0] fwd_word_d;
  logic     [LaneCount-1:0] fwd_q;
  md_word_t [LaneCount-1:0] fwd_word_q;
  logic     [LaneCount-1:0] write_hit;

  assign read_forced = clear_s1 || wr_all_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      write_hit[lane] = port_read[lane] && wr_one_q && wr_addr_q == port_addr[lane];
      fwd_d[lane] = !port_read[lane] || read_forced || write_hit[lane];
      fwd_word_d[lane] = (port_read[lane] && !read_forced) ? wr_word_q : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q      <= '1;
      fwd_word_q <= '0;
    end else begin
      fwd_q      <= fwd_d;
      fwd_word_q <= fwd_word_d;
    end
  end

  // Table copies
  logic [LaneCount-1:0][WordWidth-1:0] copy_rdata;

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_copy
    ptr_ram_rf #(
        .Depth(InstrumentCount)
    ) u_copy (
        .clk_i    (clk_i),
        .rd_req_i (port_read[lane]),
        .rd_addr_i(port_addr[lane]),
        .rd_data_o(copy_rdata[lane]),
        .wr_req_i (wr_all_q || wr_one_q),
        .wr_all_i (wr_all_q),
        .wr_addr_i(wr_addr_q),
        .wr_data_i(wr_word_q)
    );
  end

  // Lookup cycle: the macro read, the macro select in the wrapper and the forwarding mux
  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      mdp_lane_word_s2_o[lane] = fwd_q[lane] ? fwd_word_q[lane] : md_word_t'(copy_rdata[lane]);
    end
  end

  // Age terms of the beat in its lookup cycle: C(t) and the maximum age in force at its edge
  logic [MdAgeWidth-1:0] now_q;
  logic                  saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q       <= '0;
      saturated_q <= 1'b0;
    end else begin
      now_q       <= age_q;
      saturated_q <= age_q == AgeLimit;
    end
  end

  assign mdp_lane_now_s2_o = now_q;
  assign mdp_lane_saturated_s2_o = saturated_q;
  assign mdp_lane_max_age_s2_o = max_age_q;

  // Peek result. Lane 0's word of the cycle after the read (x to x + 1) is registered with
  // C(x - 1) at x + 1, and the age is formed from those registers from x + 1 to x + 2, so the
  // subtraction does not follow the register-file read in one cycle.
  logic                      peek_read_q;
  logic                      peek_done_q;
  md_word_t                  peek_word_q;
  logic     [MdAgeWidth-1:0] peek_now_q;
  logic                      peek_saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_read_q      <= 1'b0;
      peek_done_q      <= 1'b0;
      peek_word_q      <= '0;
      peek_now_q       <= '0;
      peek_saturated_q <= 1'b0;
    end else begin
      peek_read_q <= peek_go;
      peek_done_q <= peek_read_q;
      if (peek_read_q) begin
        peek_word_q      <= mdp_lane_word_s2_o[0];
        peek_now_q       <= now_q;
        peek_saturated_q <= saturated_q;
      end
    end
  end

  assign mdp_csr_peek_done_o = peek_done_q;
  assign mdp_csr_peek_o.valid = peek_word_q.valid;
  assign mdp_csr_peek_o.saturated = peek_saturated_q;
  assign mdp_csr_peek_o.price = peek_word_q.valid ? peek_word_q.price : '0;
  assign mdp_csr_peek_o.age = peek_word_q.valid ? peek_now_q - peek_word_q.stamp : '0;

endmodule

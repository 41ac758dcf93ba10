// Instrument table handshakes, init and read invariants
module ptr_ref_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned AddrWidth = InstrumentWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input beat_t                      ing_ref_beat_s1_i,
    input update_t                    ing_ref_update_s1_i,
    input instr_rec_t [LaneCount-1:0] ref_lane_instr_s2_o,
    input logic                       ref_ing_update_ready_o,
    input logic                       ref_init_done_o,

    input logic       [InstrumentCopyCount-1:0] copy_wr_valid,
    input logic       [InstrumentCopyCount-1:0] copy_wr_ready,
    input logic       [          AddrWidth-1:0] wr_addr,
    input instr_rec_t                           wr_rec,
    input logic       [InstrumentCopyCount-1:0] pend_q
);

  localparam int unsigned InitLimit = InstrumentCount + 16;
  localparam int unsigned InitCountWidth = $clog2(InitLimit + 1);

  // Only the lane ids and the update kind are checked here
  logic unused_inputs;
  logic reset_active;

  assign unused_inputs = ^{ing_ref_beat_s1_i, ing_ref_update_s1_i};
  assign reset_active  = !rst_ni;

  // Init
  logic [InitCountWidth-1:0] init_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cycles_q <= '0;
    end else if (!ref_init_done_o && init_cycles_q != InitCountWidth'(InitLimit)) begin
      init_cycles_q <= init_cycles_q + InitCountWidth'(1);
    end
  end

  init_time_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !ref_init_done_o |-> init_cycles_q != InitCountWidth'(InitLimit));

  init_stays_a :
  assert property (@(posedge clk_i) disable iff (reset_active) ref_init_done_o |=> ref_init_done_o);

  ready_after_init_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !ref_init_done_o |-> !ref_ing_update_ready_o);

  no_beat_in_init_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !ref_init_done_o |-> !ing_ref_beat_s1_i.valid);

  // Updates arrive only after a ready cycle
  update_ready_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ##1 ing_ref_update_s1_i.kind == UpdInstrument |-> $past(
      ref_ing_update_ready_o
  ));

  // Write ports hold a refused write
  for (genvar copy = 0; copy < InstrumentCopyCount; copy++) begin : g_copy
    write_hold_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      copy_wr_valid[copy] && !copy_wr_ready[copy] |=> copy_wr_valid[copy]
          && $stable(
        wr_addr
    ) && $stable(
        wr_rec
    ));

    pending_ready_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      pend_q[copy] |-> !ref_ing_update_ready_o);
  end

  // Lanes without a read return an invalid record
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    logic [31:0] instrument;
    logic        in_range;

    assign instrument = ing_ref_beat_s1_i.data[lane*LaneWidth+:32];
    assign in_range   = instrument < 32'(InstrumentCount);

    no_read_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      !(ing_ref_beat_s1_i.valid && ing_ref_beat_s1_i.entry_valid[lane] && in_range)
          |=> ref_lane_instr_s2_o[lane] == '0);
  end

endmodule

bind ptr_ref ptr_ref_chk #(
    .AddrWidth(AddrWidth)
) u_ptr_ref_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ing_ref_beat_s1_i     (ing_ref_beat_s1_i),
    .ing_ref_update_s1_i   (ing_ref_update_s1_i),
    .ref_lane_instr_s2_o   (ref_lane_instr_s2_o),
    .ref_ing_update_ready_o(ref_ing_update_ready_o),
    .ref_init_done_o       (ref_init_done_o),
    .copy_wr_valid         (copy_wr_valid),
    .copy_wr_ready         (copy_wr_ready),
    .wr_addr               (wr_addr),
    .wr_rec                (wr_rec),
    .pend_q                (pend_q)
);

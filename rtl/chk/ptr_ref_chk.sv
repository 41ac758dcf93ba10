// Instrument table init, bank stores, hold and read invariants
module ptr_ref_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned TableBanks = 4,
    parameter int unsigned StoreDepth = UpdateQueueDepth,
    parameter int unsigned StorePtrWidth = $clog2(UpdateQueueDepth) + 1,
    parameter int unsigned BankBits = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input beat_t                      ing_ref_beat_s1_i,
    input update_t                    ing_ref_update_s1_i,
    input instr_rec_t [LaneCount-1:0] ref_lane_instr_s2_o,
    input logic                       ref_ing_update_ready_o,
    input logic                       ref_ing_hold_o,
    input logic                       ref_init_done_o,

    input logic update_take,
    input logic [BankBits-1:0] update_bank,
    input logic [TableBanks-1:0][StorePtrWidth-1:0] store_head_q,
    input logic [TableBanks-1:0][StorePtrWidth-1:0] store_tail_q,
    input logic [LaneCount-1:0][TableBanks-1:0][StorePtrWidth-1:0] write_ptr_q,
    input logic [LaneCount-1:0][TableBanks-1:0] bank_busy,
    input logic [LaneCount-1:0][TableBanks-1:0] bank_drain,
    input logic [LaneCount-1:0] lane_read,
    input logic [LaneCount-1:0] lane_reuse
);

  localparam int unsigned InitLimit = InstrumentCount / TableBanks + 16;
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

  ready_is_init_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ref_ing_update_ready_o == ref_init_done_o);

  no_beat_in_init_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !ref_init_done_o |-> !ing_ref_beat_s1_i.valid);

  // Stores never overflow, and every lane pointer sits between head and tail
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_bank
    logic [StorePtrWidth-1:0] level;

    assign level = store_tail_q[bank] - store_head_q[bank];

    level_range_a :
    assert property (@(posedge clk_i) disable iff (reset_active) 32'(level) <= StoreDepth);

    push_room_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      update_take && update_bank == BankBits'(bank) |-> 32'(level) < StoreDepth);

    hold_level_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      32'(level) >= StoreDepth - 1 |-> $past(ref_ing_hold_o));

    for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
      logic [StorePtrWidth-1:0] written;

      assign written = write_ptr_q[lane][bank] - store_head_q[bank];

      pointer_range_a :
      assert property (@(posedge clk_i) disable iff (reset_active) written <= level);

      // A bank is written only in a cycle the lane does not read a new row of it
      drain_free_a :
      assert property (@(posedge clk_i) disable iff (reset_active)
        bank_drain[lane][bank] |-> !bank_busy[lane][bank]);
    end
  end

  no_unknown_store_a :
  assert property (@(posedge clk_i) disable iff (reset_active) !$isunknown(
      {store_head_q, store_tail_q, write_ptr_q, ref_ing_hold_o, ref_ing_update_ready_o}
  ));

  // Lanes without a read return an invalid record, and a reused row was read in the cycle before
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane_read
    logic [31:0] instrument;
    logic        in_range;

    assign instrument = ing_ref_beat_s1_i.data[lane*LaneWidth+:32];
    assign in_range   = instrument < 32'(InstrumentCount);

    no_read_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      !(ing_ref_beat_s1_i.valid && ing_ref_beat_s1_i.entry_valid[lane] && in_range)
          |=> ref_lane_instr_s2_o[lane] == '0);

    reuse_after_read_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      lane_reuse[lane] |-> lane_read[lane] && $past(lane_read[lane]));
  end

endmodule

bind ptr_ref ptr_ref_chk #(
    .TableBanks   (TableBanks),
    .StoreDepth   (StoreDepth),
    .StorePtrWidth(StorePtrWidth),
    .BankBits     (BankBits)
) u_ptr_ref_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ing_ref_beat_s1_i     (ing_ref_beat_s1_i),
    .ing_ref_update_s1_i   (ing_ref_update_s1_i),
    .ref_lane_instr_s2_o   (ref_lane_instr_s2_o),
    .ref_ing_update_ready_o(ref_ing_update_ready_o),
    .ref_ing_hold_o        (ref_ing_hold_o),
    .ref_init_done_o       (ref_init_done_o),
    .update_take           (update_take),
    .update_bank           (update_bank),
    .store_head_q          (store_head_q),
    .store_tail_q          (store_tail_q),
    .write_ptr_q           (write_ptr_q),
    .bank_busy             (bank_busy),
    .bank_drain            (bank_drain),
    .lane_read             (lane_read),
    .lane_reuse            (lane_reuse)
);

// Instrument table handshakes, init, pending FIFO and read invariants
module ptr_ref_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned AddrWidth = InstrumentWidth,
    parameter int unsigned PendingDepth = UpdateQueueDepth,
    parameter int unsigned PendingIndexWidth = $clog2(UpdateQueueDepth),
    parameter int unsigned PendingLevelWidth = $clog2(UpdateQueueDepth + 1),
    localparam int unsigned EntryWidth = AddrWidth + $bits(instr_rec_t)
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

    input logic [EntryWidth-1:0] pending_q[PendingDepth],
    input logic [PendingDepth-1:0][InstrumentCopyCount-1:0] pending_need_q,
    input logic [PendingIndexWidth-1:0] pending_head_q,
    input logic [PendingIndexWidth-1:0] pending_tail_q,
    input logic [PendingLevelWidth-1:0] pending_level_q,
    input logic pending_push,
    input logic pending_pop,
    input logic update_take,
    input logic [EntryWidth-1:0] update_write,
    input logic [LaneCount-1:0] lane_read,
    input logic [LaneCount-1:0][AddrWidth-1:0] lane_addr,
    input logic [LaneCount-1:0] lane_hit,
    input logic [LaneCount-1:0][PendingIndexWidth-1:0] lane_hit_index,
    input logic [LaneCount-1:0] lane_hit_q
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

  // Ready drops only with the FIFO within two entries of full
  ready_room_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ref_init_done_o |-> ref_ing_update_ready_o == (32'(pending_level_q) + 32'(update_take)
        < PendingDepth));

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
  end

  // Pending FIFO
  logic        [PendingDepth-1:0] entry_live;
  int unsigned                    live_count;

  always_comb begin
    live_count = 0;
    for (int unsigned entry = 0; entry < PendingDepth; entry++) begin
      entry_live[entry] = pending_need_q[entry] != '0;
      live_count += 32'(entry_live[entry]);
    end
  end

  level_range_a :
  assert property (@(posedge clk_i) disable iff (reset_active) 32'(pending_level_q) <= PendingDepth);

  level_live_a :
  assert property (@(posedge clk_i) disable iff (reset_active) 32'(pending_level_q) == live_count);

  level_step_a :
  assert property (@(posedge clk_i) disable iff (reset_active) 1'b1 |=> pending_level_q == $past(
      pending_level_q
  ) + PendingLevelWidth'($past(
      pending_push
  )) - PendingLevelWidth'($past(
      pending_pop
  )));

  push_room_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    pending_push |-> 32'(pending_level_q) < PendingDepth && !entry_live[pending_tail_q]);

  head_live_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    pending_level_q != '0 |-> entry_live[pending_head_q]);

  pop_head_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    pending_pop |-> (pending_need_q[pending_head_q] & ~(copy_wr_valid & copy_wr_ready)) == '0);

  offer_need_a :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ref_init_done_o |-> copy_wr_valid == pending_need_q[pending_head_q]);

  no_unknown_fifo_a :
  assert property (@(posedge clk_i) disable iff (reset_active) !$isunknown(
      {pending_level_q, pending_head_q, pending_tail_q, pending_need_q, ref_ing_update_ready_o}
  ));

  // Lanes without a read return an invalid record, and a bypassed record stays in place
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    logic       [          31:0] instrument;
    logic                        in_range;
    logic       [EntryWidth-1:0] hit_entry;
    instr_rec_t                  hit_record_q;

    assign instrument = ing_ref_beat_s1_i.data[lane*LaneWidth+:32];
    assign in_range   = instrument < 32'(InstrumentCount);

    no_read_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      !(ing_ref_beat_s1_i.valid && ing_ref_beat_s1_i.entry_valid[lane] && in_range)
          |=> ref_lane_instr_s2_o[lane] == '0);

    hit_target_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      lane_hit[lane] |-> lane_read[lane] && (entry_live[lane_hit_index[lane]]
          || (update_take && lane_hit_index[lane] == pending_tail_q)));

    assign hit_entry = update_take && lane_hit_index[lane] == pending_tail_q ? update_write :
        pending_q[lane_hit_index[lane]];

    always_ff @(posedge clk_i) begin
      hit_record_q <= instr_rec_t'(hit_entry[$bits(instr_rec_t)-1:0]);
    end

    hit_row_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      lane_hit[lane] |-> hit_entry[EntryWidth-1:$bits(
        instr_rec_t
    )] == lane_addr[lane]);

    hit_hold_a :
    assert property (@(posedge clk_i) disable iff (reset_active)
      lane_hit[lane] |=>
        lane_hit_q[lane] && ref_lane_instr_s2_o[lane] == hit_record_q);
  end

endmodule

bind ptr_ref ptr_ref_chk #(
    .AddrWidth        (AddrWidth),
    .PendingDepth     (PendingDepth),
    .PendingIndexWidth(PendingIndexWidth),
    .PendingLevelWidth(PendingLevelWidth)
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
    .pending_q             (pending_q),
    .pending_need_q        (pending_need_q),
    .pending_head_q        (pending_head_q),
    .pending_tail_q        (pending_tail_q),
    .pending_level_q       (pending_level_q),
    .pending_push          (pending_push),
    .pending_pop           (pending_pop),
    .update_take           (update_take),
    .update_write          (update_write),
    .lane_read             (lane_read),
    .lane_addr             (lane_addr),
    .lane_hit              (lane_hit),
    .lane_hit_index        (lane_hit_index),
    .lane_hit_q            (lane_hit_q)
);

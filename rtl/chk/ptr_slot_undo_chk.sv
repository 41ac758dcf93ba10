// Assertions for the undo log of the slot table
module ptr_slot_undo_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_undo_valid_s6_i,
    input logic slot_undo_first_s6_i,
    input logic append_blocked,
    input logic replay_push,
    input logic replay_full,
    input logic ring_overrun
);

  // Appends and the replay walk meet in one bank for a cycle or two at most
  append_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !append_blocked);

  replay_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_push |-> !replay_full);

  ring_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ring_overrun);

  // One take-back per message
  logic pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
    end else if (slot_undo_valid_s6_i) begin
      pushed_q <= replay_push || (pushed_q && !slot_undo_first_s6_i);
    end
  end

  single_take_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_push |-> (slot_undo_first_s6_i || !pushed_q));

endmodule

bind ptr_slot_undo ptr_slot_undo_chk ptr_slot_undo_chk_i (.*);

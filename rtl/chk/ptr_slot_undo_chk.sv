// Assertions for the undo log of the slot table
module ptr_slot_undo_chk (
    input logic clk_i,
    input logic rst_ni,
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

endmodule

bind ptr_slot_undo ptr_slot_undo_chk ptr_slot_undo_chk_i (.*);

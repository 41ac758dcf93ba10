// Assertions for the drain of one bank of the write pool
module ptr_slot_queue_drain_chk
  import ptr_slot_store_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SlotPoolIndexWidth-1:0] pointer_q
);

  pointer_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pointer_q) < SlotPoolDepth);

endmodule

bind ptr_slot_queue_drain ptr_slot_queue_drain_chk u_ptr_slot_queue_drain_chk (.*);

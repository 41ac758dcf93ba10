// Drain of one bank of the write pool
//
// In each cycle the bank takes the first eligible entry from its pointer on,
// wrapping, and hands out that entry's slot, parts and record and the free
// copies it is pending in. The pointer then moves past the entry. The pick is
// a parallel prefix OR over the whole pool, so it stays a few gates deep.
module ptr_slot_queue_drain
  import ptr_slot_pkg::*;
  import ptr_slot_store_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SlotPoolDepth-1:0] eligible_i,
    input logic [SlotCopyCount-1:0] free_i,

    input slot_id_t     [SlotPoolDepth-1:0]                    entry_id_i,
    input slot_parts_t  [SlotPoolDepth-1:0]                    entry_parts_i,
    input slot_record_t [SlotPoolDepth-1:0]                    entry_record_i,
    input logic         [SlotPoolDepth-1:0][SlotCopyCount-1:0] entry_pending_i,

    output logic                                  drain_valid_o,
    output logic         [     SlotPoolDepth-1:0] drain_pick_o,
    output logic         [SlotPoolIndexWidth-1:0] drain_index_o,
    output logic         [     SlotCopyCount-1:0] drain_copy_o,
    output slot_id_t                              drain_id_o,
    output slot_parts_t                           drain_parts_o,
    output slot_record_t                          drain_record_o
);

  localparam int unsigned Depth = SlotPoolDepth;
  localparam int unsigned IndexWidth = SlotPoolIndexWidth;

  function automatic logic [Depth-1:0] lowest_one(input logic [Depth-1:0] bits);
    logic [Depth-1:0] below;
    below = bits << 1;
    for (int unsigned step = 1; step < Depth; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  // Pick at or after the pointer, else from the bottom
  logic [IndexWidth-1:0] pointer_q;
  logic [     Depth-1:0] high;
  logic [     Depth-1:0] eligible_high;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      high[index] = IndexWidth'(index) >= pointer_q;
    end
  end

  assign eligible_high = eligible_i & high;
  assign drain_pick_o  = (eligible_high != '0) ? lowest_one(eligible_high) : lowest_one(eligible_i);
  assign drain_valid_o = eligible_i != '0;

  // Picked entry
  always_comb begin
    drain_index_o = '0;
    drain_copy_o = '0;
    drain_id_o = '0;
    drain_parts_o = '0;
    drain_record_o = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (drain_pick_o[index]) begin
        drain_index_o |= IndexWidth'(index);
        drain_copy_o |= entry_pending_i[index] & free_i;
        drain_id_o |= entry_id_i[index];
        drain_parts_o |= entry_parts_i[index];
        drain_record_o |= entry_record_i[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (drain_valid_o) begin
      pointer_q <= (32'(drain_index_o) + 1 == Depth) ? '0 : drain_index_o + 1'b1;
    end
  end

endmodule

// Assertions for the quote-slot table copies and their write pool
module ptr_slot_store_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter  int unsigned WriteDelay = 5,
    parameter  int unsigned PoolDepth  = 16,
    localparam int unsigned Copies     = LaneCount + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            init_busy_q,
    // Only the lane reads, and the valid flags, parts and slots of the
    // writes are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [     Copies-1:0]                   read_ram,
    input logic        [     Copies-1:0][SlotSetWidth-1:0] read_set,
    input slot_write_t [  LaneCount-1:0]                   write_i,
    input slot_write_t                                     report_write_i,
    input slot_write_t [2*LaneCount-1:0]                   restore_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            store_hold_o,
    input logic                                            store_low_o,

    input logic [   Copies-1:0]                                  read_ram_s2,
    input logic [PoolDepth-1:0][      Copies-1:0]                pool_pending,
    input logic [PoolDepth-1:0][SlotSetWidth-1:0]                pool_set,
    input logic [PoolDepth-1:0][SlotWayWidth-1:0]                pool_way,
    input logic [   Copies-1:0][SlotWayCount-1:0][PoolDepth-1:0] overlay_hit
);

  // Nothing writes the table while init clears it
  init_no_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !report_write_i.valid)
  else $error("slot table written during init");

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    init_no_write_lane_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !write_i[lane].valid);

    // Each order write was reserved by the same lane's read of the same set
    // exactly WriteDelay cycles before
    write_reserved_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_i[lane].valid |-> $past(
        read_ram[lane], WriteDelay
    ) && $past(
        read_set[lane], WriteDelay
    ) == write_i[lane].set)
    else
      $error(
          "lane %0d writes set %h without a read of it %0d cycles before",
          lane,
          write_i[lane].set,
          WriteDelay
      );

    // The order path writes one slot once per cycle at most
    for (genvar other = lane + 1; other < LaneCount; other++) begin : g_other
      write_slot_once_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          write_i[lane].valid && write_i[other].valid |->
              {write_i[lane].set, write_i[lane].way} != {write_i[other].set, write_i[other].way})
      else $error("lanes %0d and %0d write one slot in one cycle", lane, other);
    end
  end

  // The bound on the pool rests on the ingress and the restore path obeying
  // the hold: a lane reads two cycles after a cycle with the hold low (the
  // ingress registers its ready), and a restore row follows a cycle with room
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_obey
    read_obeys_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_ram[lane] |-> !$past(
        store_hold_o, 2
    ))
    else $error("lane %0d reads although the hold was up two cycles before", lane);

  end

  for (genvar restore = 0; restore < 2 * LaneCount; restore++) begin : g_restore
    init_no_restore_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_busy_q |-> !restore_i[restore].valid);

    // A restore puts back the quote part alone
    restore_quote_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restore_i[restore].valid |-> restore_i[restore].parts.quote
            && !restore_i[restore].parts.holding);

    restore_obeys_low_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) restore_i[restore].valid |-> $past(
        store_low_o
    ))
    else $error("restore port %0d writes without room in the cycle before", restore);
  end

  // The hits the pool worked out before the read's edge must be the entries
  // that hold the read's slots after it and are pending in the reading copy
  logic [Copies-1:0][SlotSetWidth-1:0] read_set_q;

  always_ff @(posedge clk_i) begin
    read_set_q <= read_set;
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_hit
    for (genvar way = 0; way < SlotWayCount; way++) begin : g_way
      logic [PoolDepth-1:0] late_hit;

      always_comb begin
        for (int unsigned index = 0; index < PoolDepth; index++) begin
          late_hit[index] = pool_pending[index][copy] && pool_set[index] == read_set_q[copy]
              && pool_way[index] == SlotWayWidth'(way);
        end
      end

      overlay_hit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_ram_s2[copy] |-> overlay_hit[copy][way] == late_hit)
      else
        $error(
            "copy %0d way %0d: early pool hits %h, entries of the slot %h",
            copy,
            way,
            $sampled(
                overlay_hit[copy][way]
            ),
            $sampled(
                late_hit
            )
        );
    end
  end

  hold_low_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_low_o == !store_hold_o);

endmodule

bind ptr_slot_store ptr_slot_store_chk #(
    .WriteDelay(WriteDelay),
    .PoolDepth (PoolDepth)
) u_ptr_slot_store_chk (.*);

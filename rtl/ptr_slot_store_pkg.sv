// Copy, port and pool sizes of the quote-slot table store
package ptr_slot_store_pkg;

  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  // A copy for each lane and one for reports, and the lane, report and
  // restore writes in that port order
  localparam int unsigned SlotCopyCount = LaneCount + 1;
  localparam int unsigned SlotWritePortCount = 3 * LaneCount + 1;
  localparam int unsigned SlotBankWidth = $clog2(SlotBankCount);

  // A copy keeps a slot as a quote part, the record less its holding part,
  // and a holding part
  localparam int unsigned SlotQuotePartWidth = $bits(slot_record_t) - $bits(slot_holding_t);

  // Cycles from a lane read at ingest to the lane write at the write stage
  localparam int unsigned SlotWriteDelay = StageSelect + 1 - StageIngest;

  // Pool sizes, see Quote-slot storage in the microarchitecture
  function automatic int unsigned slot_hold_mark(input int unsigned write_delay);
    return (write_delay + 4) * LaneCount + 8;
  endfunction

  function automatic int unsigned slot_pool_depth(input int unsigned write_delay);
    return slot_hold_mark(write_delay) + 7 * LaneCount + 8;
  endfunction

  localparam int unsigned SlotPoolDepth = slot_pool_depth(SlotWriteDelay);
  localparam int unsigned SlotPoolIndexWidth = $clog2(SlotPoolDepth);

endpackage

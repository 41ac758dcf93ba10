// Proof parameters: two lanes, four sets of four slots in two banks
package ptr_cfg_pkg;

  localparam string BuildName = "formal";

  localparam int unsigned DataWidth = 256;
  localparam int unsigned LaneCount = 2;
  localparam int unsigned SessionCount = 2;
  localparam int unsigned AccountCount = 4;
  localparam int unsigned InstrumentCount = 16;
  localparam int unsigned SlotCount = 16;
  localparam int unsigned SlotBankCount = 2;
  localparam int unsigned OrderCount = 64;
  localparam int unsigned OrderBankCount = 4;
  localparam int unsigned InstrumentCopyCount = 1;

endpackage

// Proof parameters: one lane as in the small build, four sets of four slots
// in two banks
package ptr_cfg_pkg;

  localparam string BuildName = "formal";

  localparam int unsigned DataWidth = 128;
  localparam int unsigned LaneCount = 1;
  localparam int unsigned SessionCount = 2;
  localparam int unsigned AccountCount = 4;
  localparam int unsigned InstrumentCount = 16;
  localparam int unsigned SlotCount = 16;
  localparam int unsigned SlotBankCount = 2;
  localparam int unsigned OrderCount = 64;
  localparam int unsigned OrderBankCount = 4;
  localparam int unsigned InstrumentCopyCount = 1;

endpackage

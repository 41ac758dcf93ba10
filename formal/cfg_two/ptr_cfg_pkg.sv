// Proof parameters: two lanes, few accounts
package ptr_cfg_pkg;

  localparam string BuildName = "formal";

  localparam int unsigned DataWidth = 512;
  localparam int unsigned LaneCount = 2;
  localparam int unsigned SessionCount = 2;
  localparam int unsigned AccountCount = 4;
  localparam int unsigned InstrumentCount = 4096;
  localparam int unsigned SlotCount = 8192;
  localparam int unsigned SlotBankCount = 4;
  localparam int unsigned OrderCount = 2048;
  localparam int unsigned OrderBankCount = 4;
  localparam int unsigned InstrumentCopyCount = 1;

endpackage

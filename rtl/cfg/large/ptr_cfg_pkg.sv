// Large build parameters
package ptr_cfg_pkg;

  localparam string BuildName = "large";

  localparam int unsigned DataWidth = 512;
  localparam int unsigned LaneCount = 4;
  localparam int unsigned SessionCount = 8;
  localparam int unsigned AccountCount = 1024;
  localparam int unsigned InstrumentCount = 16384;
  localparam int unsigned SlotCount = 65536;
  localparam int unsigned SlotBankCount = 16;
  localparam int unsigned OrderCount = 16384;
  localparam int unsigned OrderBankCount = 4;
  localparam int unsigned InstrumentCopyCount = 2;

endpackage

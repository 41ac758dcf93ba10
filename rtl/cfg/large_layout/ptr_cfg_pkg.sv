// Large build parameters at the layout's table sizes
package ptr_cfg_pkg;

  localparam string BuildName = "large_layout";

  localparam int unsigned DataWidth = 512;
  localparam int unsigned LaneCount = 4;
  localparam int unsigned SessionCount = 8;
  localparam int unsigned AccountCount = 64;
  localparam int unsigned InstrumentCount = 4096;
  localparam int unsigned SlotCount = 16384;
  localparam int unsigned SlotBankCount = 16;
  localparam int unsigned OrderCount = 2048;
  localparam int unsigned OrderBankCount = 4;
  localparam int unsigned InstrumentCopyCount = 2;

endpackage

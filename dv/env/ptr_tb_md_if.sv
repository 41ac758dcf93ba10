// Market-data records

// Signals are driven and read by classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ptr_tb_md_if (
    input logic clk
);

  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;

endinterface

// Reset, kill pin and time of day

// Signals are driven and read by classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ptr_tb_ctrl_if (
    input logic clk
);

  logic          rst_n;
  bit            rst_driven;
  logic          kill;
  logic   [63:0] tod_ns;
  longint        edge_count;

endinterface

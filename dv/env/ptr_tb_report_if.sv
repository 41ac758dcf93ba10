// Execution report stream

// Signals are driven and read by classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ptr_tb_report_if (
    input logic clk
);

  logic         tvalid;
  logic         tready;
  logic [ptr_cfg_pkg::DataWidth-1:0] tdata;
  logic [ptr_cfg_pkg::DataWidth/8-1:0] tkeep;
  logic         tlast;

endinterface

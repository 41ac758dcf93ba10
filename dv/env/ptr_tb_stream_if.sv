// Order ingress, egress and notice stream

// Signals are driven and read by classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ptr_tb_stream_if
  import ptr_cfg_pkg::*;
(
    input logic clk
);

  logic                   tvalid;
  logic                   tready;
  logic [  DataWidth-1:0] tdata;
  logic [DataWidth/8-1:0] tkeep;
  logic                   tlast;
  logic                   tuser;

endinterface

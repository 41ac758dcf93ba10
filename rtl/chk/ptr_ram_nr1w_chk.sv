// Assertions for ptr_ram_nr1w
module ptr_ram_nr1w_chk #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned ReadPorts = 1,
    parameter int unsigned Banks = 2,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic [ReadPorts-1:0]                           rd_req_i,
    input logic [ReadPorts-1:0][    Width-1:0]            rd_data_o,
    input logic                                           wr_valid_i,
    input logic                                           wr_ready_o,
    input logic [AddrWidth-1:0]                           wr_addr_i,
    input logic [ReadPorts-1:0][    Banks-1:0]            pend_valid_q,
    input logic [ReadPorts-1:0][    Banks-1:0][Width-1:0] pend_data_q,
    input logic [ReadPorts-1:0][    Banks-1:0]            bank_drain,
    input logic [ReadPorts-1:0]                           rd_bypass,
    input logic [ReadPorts-1:0]                           rd_bypass_q,
    input logic [ReadPorts-1:0][BankWidth-1:0]            rd_bank,
    input logic [BankWidth-1:0]                           wr_bank
);

  logic [ReadPorts-1:0][Width-1:0] bypass_data_q;
  logic [ReadPorts-1:0] pend_blocks_write;

  for (genvar port = 0; port < ReadPorts; port++) begin : g_port
    assign pend_blocks_write[port] = pend_valid_q[port][wr_bank] && !bank_drain[port][wr_bank];
  end

  // Write ready is low only when a target bank is still occupied
  write_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ready_o == !(|pend_blocks_write));

  // A read hit on a pending entry sees that entry unchanged one cycle later
  for (genvar port = 0; port < ReadPorts; port++) begin : g_bypass
    logic [Width-1:0] pend_data;

    assign pend_data = pend_data_q[port][rd_bank[port]];

    always_ff @(posedge clk_i) begin
      if (rd_req_i[port] && rd_bypass[port]) begin
        bypass_data_q[port] <= pend_data;
      end
    end

    bypass_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[port] && rd_bypass[port] |=> rd_bypass_q[port] &&
        rd_data_o[port] == bypass_data_q[port]);
  end

  no_unknown_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wr_ready_o));

  logic unused_inputs;
  assign unused_inputs = ^{wr_valid_i, wr_addr_i};

endmodule

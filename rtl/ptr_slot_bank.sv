// One bank of one quote-slot table copy
//
// Each way is a pair of single-port RAMs, one for the quote part of a slot and
// one for its holding part, so a write of one part never needs the other. A
// read returns the two parts of every way of one row a cycle later. A write
// goes into the ways and parts it enables, all at one row, and never comes in
// the cycle of a read. The write pool of the slot table lays queued writes
// over the read data and drains them here.
module ptr_slot_bank #(
    parameter  int unsigned Rows         = 512,
    parameter  int unsigned Ways         = 4,
    parameter  int unsigned QuoteWidth   = 64,
    parameter  int unsigned HoldingWidth = 64,
    localparam int unsigned RowWidth     = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,

    input  logic                                read_valid_i,
    input  logic [    RowWidth-1:0]             read_row_i,
    output logic [Ways-1:0][  QuoteWidth-1:0]   read_quote_o,
    output logic [Ways-1:0][HoldingWidth-1:0]   read_holding_o,

    input logic [    RowWidth-1:0] write_row_i,
    input logic [        Ways-1:0] write_quote_i,
    input logic [        Ways-1:0] write_holding_i,
    input logic [  QuoteWidth-1:0] write_quote_data_i,
    input logic [HoldingWidth-1:0] write_holding_data_i
);

  logic [RowWidth-1:0] addr;

  assign addr = read_valid_i ? read_row_i : write_row_i;

  for (genvar way = 0; way < Ways; way++) begin : g_way
    ptr_ram_1p #(
        .Depth(Rows),
        .Width(QuoteWidth)
    ) u_quote (
        .clk_i  (clk_i),
        .req_i  (read_valid_i || write_quote_i[way]),
        .we_i   (!read_valid_i),
        .addr_i (addr),
        .wdata_i(write_quote_data_i),
        .rdata_o(read_quote_o[way])
    );

    ptr_ram_1p #(
        .Depth(Rows),
        .Width(HoldingWidth)
    ) u_holding (
        .clk_i  (clk_i),
        .req_i  (read_valid_i || write_holding_i[way]),
        .we_i   (!read_valid_i),
        .addr_i (addr),
        .wdata_i(write_holding_data_i),
        .rdata_o(read_holding_o[way])
    );
  end

endmodule

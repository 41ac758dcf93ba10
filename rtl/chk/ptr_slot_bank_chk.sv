// Assertions for one bank of one quote-slot table copy
module ptr_slot_bank_chk #(
    parameter  int unsigned Rows         = 512,
    parameter  int unsigned Ways         = 4,
    parameter  int unsigned QuoteWidth   = 64,
    parameter  int unsigned HoldingWidth = 64,
    localparam int unsigned RowWidth     = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,

    input logic                                read_valid_i,
    input logic [    RowWidth-1:0]             read_row_i,
    input logic [Ways-1:0][  QuoteWidth-1:0]   read_quote_o,
    input logic [Ways-1:0][HoldingWidth-1:0]   read_holding_o,
    input logic [    RowWidth-1:0]             write_row_i,
    input logic [        Ways-1:0]             write_quote_i,
    input logic [        Ways-1:0]             write_holding_i
);

  // The way RAMs are single-port, so a read and a write never meet
  bank_port_a :
  assert property (@(posedge clk_i) read_valid_i |-> write_quote_i == '0 && write_holding_i == '0)
  else $error("bank read and written in one cycle");

  bank_read_row_a :
  assert property (@(posedge clk_i) read_valid_i |-> !$isunknown(read_row_i) && 32'(read_row_i) < Rows);

  bank_write_row_a :
  assert property (@(posedge clk_i)
      (write_quote_i != '0 || write_holding_i != '0) |-> !$isunknown(write_row_i)
          && 32'(write_row_i) < Rows);

  // Every row is cleared by init before it is read
  bank_read_known_a :
  assert property (@(posedge clk_i)
      read_valid_i |=> !$isunknown(read_quote_o) && !$isunknown(read_holding_o))
  else $error("bank read data unknown");

endmodule

bind ptr_slot_bank ptr_slot_bank_chk #(
    .Rows        (Rows),
    .Ways        (Ways),
    .QuoteWidth  (QuoteWidth),
    .HoldingWidth(HoldingWidth)
) u_ptr_slot_bank_chk (.*);

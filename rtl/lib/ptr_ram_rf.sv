// One-read, one-write RAM of Depth 64-bit words from the kit's 128x64 two-port register files
//
// Depth/128 macros sit side by side in depth: the low seven address bits give the row and the
// high bits the macro. A read enables only its macro, and the read data is picked by the high
// address bits registered at the read, in the cycle after it. A write with wr_all_i writes its
// row in every macro at once, so the whole RAM is written in 128 cycles. Read data is only
// valid in the cycle after a read, and a read of a word written at the same edge (by wr_all_i
// too) returns unknown data: the caller forwards that write.
module ptr_ram_rf #(
    parameter int unsigned Depth = 4096,
    localparam int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic clk_i,

    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,

    input logic                 wr_req_i,
    input logic                 wr_all_i,
    input logic [AddrWidth-1:0] wr_addr_i,
    input logic [    Width-1:0] wr_data_i
);

  localparam int unsigned MacroRows = 128;
  localparam int unsigned RowWidth = $clog2(MacroRows);
  localparam int unsigned Macros = Depth / MacroRows;
  localparam int unsigned SelWidth = (Macros > 1) ? $clog2(Macros) : 1;
  localparam int unsigned SelSlots = 2 ** SelWidth;

  if (Depth < MacroRows || Depth % MacroRows != 0) begin : g_bad_depth
    $error("ptr_ram_rf needs a Depth that is a multiple of 128");
  end

  // Address split
  logic [RowWidth-1:0] rd_row;
  logic [RowWidth-1:0] wr_row;
  logic [SelWidth-1:0] rd_sel;
  logic [SelWidth-1:0] wr_sel;

  assign rd_row = rd_addr_i[RowWidth-1:0];
  assign wr_row = wr_addr_i[RowWidth-1:0];

  if (Macros > 1) begin : g_sel
    assign rd_sel = rd_addr_i[AddrWidth-1:RowWidth];
    assign wr_sel = wr_addr_i[AddrWidth-1:RowWidth];
  end else begin : g_one_macro
    assign rd_sel = '0;
    assign wr_sel = '0;
  end

  // Macros, the unused select slots read as zero
  logic [SelSlots-1:0][Width-1:0] macro_rdata;

  for (genvar macro = 0; macro < SelSlots; macro++) begin : g_macro
    if (macro < Macros) begin : g_used
      localparam logic [SelWidth-1:0] MacroIndex = SelWidth'(macro);

      logic ren;
      logic wen;

      assign ren = rd_req_i && rd_sel == MacroIndex;
      assign wen = wr_req_i && (wr_all_i || wr_sel == MacroIndex);

      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (ren),
          .raddr_in (rd_row),
          .rdata_out(macro_rdata[macro]),
          .wclk     (clk_i),
          .wen_in   (wen),
          .waddr_in (wr_row),
          .wdata_in (wr_data_i),
          .wmask_in ('1)
      );
    end else begin : g_unused
      assign macro_rdata[macro] = '0;
    end
  end

  // Read select, one cycle after the read
  logic [SelWidth-1:0] rd_sel_q;

  always_ff @(posedge clk_i) begin
    if (rd_req_i) begin
      rd_sel_q <= rd_sel;
    end
  end

  assign rd_data_o = macro_rdata[rd_sel_q];

endmodule

// Single-port RAM with one cycle of read latency. Arrays of up to 4,096 bits
// are built from flops. Larger ones are tiled from one kind of ASAP7 SRAM
// macro in rows (depth) and columns (width), the kind with the least cost in
// area and count, and the row of the last read is registered to pick the read
// data. Read data is only valid in the cycle after a read.
module ptr_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopBitLimit = 4096;

  typedef enum int unsigned {
    MacroFlops,
    Macro2048x39,
    Macro256x256,
    Macro256x32,
    Macro128x64
  } macro_e;

  // Macro table
  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Macro2048x39: return 2048;
      Macro256x256: return 256;
      Macro256x32: return 256;
      Macro128x64: return 128;
      MacroFlops: return 1;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Macro2048x39: return 39;
      Macro256x256: return 256;
      Macro256x32: return 32;
      Macro128x64: return 64;
      MacroFlops: return 1;
      default: return 1;
    endcase
  endfunction

  // Footprint of one macro with a 2 um keep-out on every side, in 0.01 um2
  function automatic longint unsigned macro_footprint(macro_e macro);
    case (macro)
      Macro2048x39: return 415070;
      Macro256x256: return 327800;
      Macro256x32: return 56856;
      Macro128x64: return 53043;
      MacroFlops: return 0;
      default: return 0;
    endcase
  endfunction

  // Every macro is also charged the footprint of the smallest one, for its
  // pins, its power hookup and its place in the floorplan. A tiling of many
  // small macros must then save that much area for each extra macro, which
  // puts a 256-deep bank of up to 256 bits into one 256x256 macro and a deep,
  // narrow table into 2048x39 macros.
  localparam longint unsigned MacroCharge = 53043;

  function automatic longint unsigned macro_cost(macro_e macro);
    if (macro == MacroFlops) begin
      return 0;
    end
    return macro_footprint(macro) + MacroCharge;
  endfunction

  function automatic longint unsigned tiling_cost(macro_e macro);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + macro_depth(macro) - 1) / macro_depth(macro);
    cols = (Width + macro_width(macro) - 1) / macro_width(macro);
    return 64'(rows) * 64'(cols) * macro_cost(macro);
  endfunction

  // Cheapest tiling, the first listed on a tie
  function automatic macro_e pick_macro();
    macro_e best;
    longint unsigned best_cost;
    best = Macro2048x39;
    best_cost = tiling_cost(Macro2048x39);
    for (int unsigned kind = Macro256x256; kind <= Macro128x64; kind++) begin
      if (tiling_cost(macro_e'(kind)) < best_cost) begin
        best = macro_e'(kind);
        best_cost = tiling_cost(macro_e'(kind));
      end
    end
    return best;
  endfunction

  localparam macro_e Macro = (Depth * Width <= FlopBitLimit) ? MacroFlops : pick_macro();

  if (Depth < 1 || Width < 1) begin : g_bad_size
    $error("ptr_ram_1p needs a nonzero Depth and Width");
  end

  if (Macro == MacroFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int unsigned TileDepth = macro_depth(Macro);
    localparam int unsigned TileWidth = macro_width(Macro);
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row_sel;
    logic [Rows-1:0] row_ce;
    logic [Rows-1:0] row_read_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] row_rdata;
    logic [PadWidth-1:0] rdata_pad;

    // Address split
    assign tile_addr = TileAddrWidth'(addr_i);
    if (Rows > 1) begin : g_rows
      assign row_sel = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row_ce
      localparam logic [RowWidth-1:0] RowIndex = RowWidth'(row);

      assign row_ce[row] = req_i && (row_sel == RowIndex);
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Macro == Macro2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
          );
        end else if (Macro == Macro256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
          );
        end else if (Macro == Macro256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_read_q <= row_ce;
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (row_read_q[row]) begin
          rdata_pad |= row_rdata[row];
        end
      end
    end

    assign rdata_o = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : g_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_pad[PadWidth-1:Width];
    end
  end

endmodule

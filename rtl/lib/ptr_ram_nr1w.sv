// Multi-read, single-write RAM built from single-port banks. Every read port
// has its own copy of the contents, split into Banks banks by the low address
// bits. A write waits in a pending register per bank of every copy and is
// written to the bank in a cycle when that copy's read port leaves the bank
// free. Reads of a pending address are served from the pending register.
// Note that a bank read in every cycle never drains, so its writes wait.
module ptr_ram_nr1w #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned ReadPorts = 1,
    parameter int unsigned Banks = 2,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [ReadPorts-1:0]                rd_req_i,
    input  logic [ReadPorts-1:0][AddrWidth-1:0] rd_addr_i,
    output logic [ReadPorts-1:0][    Width-1:0] rd_data_o,
    input  logic                                wr_valid_i,
    output logic                                wr_ready_o,
    input  logic [AddrWidth-1:0]                wr_addr_i,
    input  logic [    Width-1:0]                wr_data_i
);

  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned BankWidth = (Banks > 1) ? BankBits : 1;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned RowWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;

  if (Banks < 1 || (Banks & (Banks - 1)) != 0 || Depth % Banks != 0) begin : g_bad_banks
    $error("ptr_ram_nr1w needs a power-of-two Banks that divides Depth");
  end

  logic [ReadPorts-1:0][BankWidth-1:0] rd_bank;
  logic [ReadPorts-1:0][RowWidth-1:0] rd_row;
  logic [BankWidth-1:0] wr_bank;
  logic [RowWidth-1:0] wr_row;

  // Address split, bank from the low bits so that sequential writes spread
  if (Banks > 1) begin : g_bank_split
    for (genvar port = 0; port < ReadPorts; port++) begin : g_rd_split
      assign rd_bank[port] = rd_addr_i[port][BankBits-1:0];
      assign rd_row[port]  = RowWidth'(rd_addr_i[port] >> BankBits);
    end
    assign wr_bank = wr_addr_i[BankBits-1:0];
    assign wr_row  = RowWidth'(wr_addr_i >> BankBits);
  end else begin : g_one_bank
    for (genvar port = 0; port < ReadPorts; port++) begin : g_rd_split
      assign rd_bank[port] = '0;
      assign rd_row[port]  = RowWidth'(rd_addr_i[port]);
    end
    assign wr_bank = '0;
    assign wr_row  = RowWidth'(wr_addr_i);
  end

  logic [ReadPorts-1:0][Banks-1:0] pend_valid_q;
  logic [ReadPorts-1:0][Banks-1:0][RowWidth-1:0] pend_row_q;
  logic [ReadPorts-1:0][Banks-1:0][Width-1:0] pend_data_q;
  logic [ReadPorts-1:0][Banks-1:0] rd_bank_sel;
  logic [ReadPorts-1:0][Banks-1:0] rd_bank_hit;
  logic [ReadPorts-1:0][Banks-1:0] bank_drain;
  logic [ReadPorts-1:0][Banks-1:0] bank_blocks_write;
  logic [ReadPorts-1:0][Banks-1:0] bank_bypass;
  logic [ReadPorts-1:0][Banks-1:0] pend_load;
  logic [ReadPorts-1:0][Banks-1:0][Width-1:0] bank_rdata;
  logic [Banks-1:0] wr_bank_sel;
  logic [ReadPorts-1:0] copy_can_take;
  logic [ReadPorts-1:0] rd_bypass;
  logic [ReadPorts-1:0] rd_bypass_q;
  logic [ReadPorts-1:0][Banks-1:0] rd_source_q;
  logic wr_accept;

  // Bank use and drains
  for (genvar port = 0; port < ReadPorts; port++) begin : g_copy
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      localparam logic [BankWidth-1:0] BankIndex = BankWidth'(bank);

      logic bank_req;
      logic [RowWidth-1:0] bank_row;

      assign rd_bank_sel[port][bank] = (rd_bank[port] == BankIndex);
      assign rd_bank_hit[port][bank] = rd_req_i[port] && rd_bank_sel[port][bank];
      assign bank_drain[port][bank] = pend_valid_q[port][bank] && !rd_bank_hit[port][bank];
      assign bank_blocks_write[port][bank] = wr_bank_sel[bank] && pend_valid_q[port][bank] &&
          !bank_drain[port][bank];
      assign bank_bypass[port][bank] = rd_bank_sel[port][bank] && pend_valid_q[port][bank] &&
          (pend_row_q[port][bank] == rd_row[port]);
      assign pend_load[port][bank] = wr_accept && wr_bank_sel[bank];
      assign bank_req = rd_bank_hit[port][bank] || bank_drain[port][bank];
      assign bank_row = bank_drain[port][bank] ? pend_row_q[port][bank] : rd_row[port];

      ptr_ram_1p #(
          .Depth(BankDepth),
          .Width(Width)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (bank_req),
          .we_i   (bank_drain[port][bank]),
          .addr_i (bank_row),
          .wdata_i(pend_data_q[port][bank]),
          .rdata_o(bank_rdata[port][bank])
      );
    end

    assign copy_can_take[port] = !(|bank_blocks_write[port]);
    assign rd_bypass[port] = |bank_bypass[port];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_wr_sel
    localparam logic [BankWidth-1:0] BankIndex = BankWidth'(bank);

    assign wr_bank_sel[bank] = (wr_bank == BankIndex);
  end

  // Write acceptance, all copies at once
  assign wr_ready_o = &copy_can_take;
  assign wr_accept  = wr_valid_i && wr_ready_o;

  // Pending registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < ReadPorts; port++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (pend_load[port][bank]) begin
            pend_valid_q[port][bank] <= 1'b1;
          end else if (bank_drain[port][bank]) begin
            pend_valid_q[port][bank] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (pend_load[port][bank]) begin
          pend_row_q[port][bank]  <= wr_row;
          pend_data_q[port][bank] <= wr_data_i;
        end
      end
    end
  end

  // Read select. A bypassed entry cannot drain or be replaced in the read
  // cycle, because its bank is busy with the read, so it is still there when
  // the data is returned.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bypass_q <= '0;
      rd_source_q <= '0;
    end else begin
      for (int unsigned port = 0; port < ReadPorts; port++) begin
        if (rd_req_i[port]) begin
          rd_bypass_q[port] <= rd_bypass[port];
          rd_source_q[port] <= rd_bank_sel[port];
        end
      end
    end
  end

  always_comb begin
    rd_data_o = '0;
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (rd_source_q[port][bank]) begin
          rd_data_o[port] |= rd_bypass_q[port] ? pend_data_q[port][bank] : bank_rdata[port][bank];
        end
      end
    end
  end

endmodule

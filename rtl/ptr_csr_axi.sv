// AXI4-Lite handshakes of the register file
//
// Every channel output is a register cleared at once by the reset pin and held clear by the
// internal reset, the readies included, so each ready is computed a cycle ahead from the
// response it leaves pending. A write whose address and data come together is taken at one edge. One that comes alone is held, and the write
// goes to the register file at the edge that takes the other. A read is taken when no read
// response waits, and its data and response are registered at that edge.
module ptr_csr_axi
  import ptr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input  logic                    csr_awvalid_i,
    output logic                    csr_awready_o,
    input  logic [CsrAddrWidth-1:0] csr_awaddr_i,
    input  logic                    csr_wvalid_i,
    output logic                    csr_wready_o,
    input  logic [CsrDataWidth-1:0] csr_wdata_i,
    output logic                    csr_bvalid_o,
    input  logic                    csr_bready_i,
    output logic [             1:0] csr_bresp_o,
    input  logic                    csr_arvalid_i,
    output logic                    csr_arready_o,
    input  logic [CsrAddrWidth-1:0] csr_araddr_i,
    output logic                    csr_rvalid_o,
    input  logic                    csr_rready_i,
    output logic [CsrDataWidth-1:0] csr_rdata_o,
    output logic [             1:0] csr_rresp_o,

    output logic                    axi_csr_write_o,
    output logic [CsrAddrWidth-1:0] axi_csr_write_address_o,
    output logic [CsrDataWidth-1:0] axi_csr_write_data_o,
    input  logic                    csr_axi_write_error_i,
    output logic [CsrAddrWidth-1:0] axi_csr_read_address_o,
    input  logic [CsrDataWidth-1:0] csr_axi_read_data_i,
    input  logic                    csr_axi_read_error_i
);

  // Write address and data
  logic                    address_take;
  logic                    data_take;
  logic                    address_have;
  logic                    data_have;
  logic                    write_fire;
  logic                    awready_q;
  logic                    wready_q;
  logic                    address_held_q;
  logic                    data_held_q;
  logic [CsrAddrWidth-1:0] address_q;
  logic [CsrDataWidth-1:0] data_q;
  logic                    bvalid_d;
  logic                    bvalid_q;
  logic [             1:0] bresp_q;

  assign address_take = csr_awvalid_i && awready_q;
  assign data_take    = csr_wvalid_i && wready_q;
  assign address_have = address_take || address_held_q;
  assign data_have    = data_take || data_held_q;
  assign write_fire   = address_have && data_have;
  assign bvalid_d     = write_fire || (bvalid_q && !csr_bready_i);

  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      address_held_q <= 1'b0;
      data_held_q    <= 1'b0;
      awready_q      <= 1'b0;
      wready_q       <= 1'b0;
    end else if (!rst_ni) begin
      address_held_q <= 1'b0;
      data_held_q    <= 1'b0;
      awready_q      <= 1'b0;
      wready_q       <= 1'b0;
    end else begin
      address_held_q <= address_have && !write_fire;
      data_held_q    <= data_have && !write_fire;
      awready_q      <= !bvalid_d && !(address_have && !write_fire);
      wready_q       <= !bvalid_d && !(data_have && !write_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (address_take) begin
      address_q <= csr_awaddr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_take) begin
      data_q <= csr_wdata_i;
    end
  end

  assign axi_csr_write_o         = write_fire;
  assign axi_csr_write_address_o = address_held_q ? address_q : csr_awaddr_i;
  assign axi_csr_write_data_o    = data_held_q ? data_q : csr_wdata_i;

  // Write response
  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AxiRespOkay;
    end else if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AxiRespOkay;
    end else begin
      bvalid_q <= bvalid_d;
      if (write_fire) begin
        bresp_q <= csr_axi_write_error_i ? AxiRespSlverr : AxiRespOkay;
      end
    end
  end

  assign csr_awready_o = awready_q;
  assign csr_wready_o  = wready_q;
  assign csr_bvalid_o  = bvalid_q;
  assign csr_bresp_o   = bresp_q;

  // Read address and response
  logic                    read_fire;
  logic                    arready_q;
  logic                    rvalid_d;
  logic                    rvalid_q;
  logic [             1:0] rresp_q;
  logic [CsrDataWidth-1:0] rdata_q;

  assign read_fire = csr_arvalid_i && arready_q;
  assign rvalid_d  = read_fire || (rvalid_q && !csr_rready_i);

  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= AxiRespOkay;
      rdata_q   <= '0;
    end else if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= AxiRespOkay;
      rdata_q   <= '0;
    end else begin
      arready_q <= !rvalid_d;
      rvalid_q  <= rvalid_d;
      if (read_fire) begin
        rresp_q <= csr_axi_read_error_i ? AxiRespSlverr : AxiRespOkay;
        rdata_q <= csr_axi_read_data_i;
      end
    end
  end

  assign axi_csr_read_address_o = csr_araddr_i;

  assign csr_arready_o = arready_q;
  assign csr_rvalid_o = rvalid_q;
  assign csr_rresp_o = rresp_q;
  assign csr_rdata_o = rdata_q;

endmodule

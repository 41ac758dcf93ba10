// Peek request and result registers
//
// The slot peek and the market-data peek share one handshake. A start that the register file
// lets through sets busy and sends the request as a one-cycle pulse from the same edge, and the
// unit answers with a one-cycle done that loads the results and clears busy. A done that comes
// while the peek is not busy loads nothing.
module ptr_csr_peek
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    csr_peek_account_write_i,
    input logic                    csr_peek_instrument_write_i,
    input logic                    csr_peek_start_i,
    input logic                    csr_md_peek_instrument_write_i,
    input logic                    csr_md_peek_start_i,
    input logic [CsrDataWidth-1:0] csr_wdata_i,

    output logic          csr_slot_peek_valid_o,
    output peek_request_t csr_slot_peek_o,
    input  logic          slot_csr_peek_done_i,
    input  peek_result_t  slot_csr_peek_i,

    output logic                               csr_mdp_peek_valid_o,
    output logic            [CsrDataWidth-1:0] csr_mdp_peek_instrument_o,
    input  logic                               mdp_csr_peek_done_i,
    input  md_peek_result_t                    mdp_csr_peek_i,

    output logic            [PeekAccountWidth-1:0]                   peek_csr_account_o,
    output logic            [    CsrDataWidth-1:0]                   peek_csr_instrument_o,
    output logic                                                     peek_csr_busy_o,
    output logic                                                     peek_csr_found_o,
    output logic            [ PeekResultWords-1:0][CsrDataWidth-1:0] peek_csr_words_o,
    output logic            [    CsrDataWidth-1:0]                   peek_csr_md_instrument_o,
    output logic                                                     peek_csr_md_busy_o,
    output md_peek_result_t                                          peek_csr_md_result_o
);

  localparam int unsigned PeekSlot = 0;
  localparam int unsigned PeekMarketData = 1;
  localparam int unsigned PeekCount = 2;

  // Handshakes
  logic [PeekCount-1:0] start;
  logic [PeekCount-1:0] done;
  logic [PeekCount-1:0] load;
  logic [PeekCount-1:0] busy_q;
  logic [PeekCount-1:0] valid_q;

  always_comb begin
    start[PeekSlot]       = csr_peek_start_i;
    start[PeekMarketData] = csr_md_peek_start_i;
    done[PeekSlot]        = slot_csr_peek_done_i;
    done[PeekMarketData]  = mdp_csr_peek_done_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= start;
      busy_q  <= start | (busy_q & ~done);
    end
  end

  assign load = done & busy_q;

  // Slot request registers
  logic [PeekAccountWidth-1:0] peek_account_q;
  logic [    CsrDataWidth-1:0] peek_instrument_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_account_q <= '0;
    end else if (csr_peek_account_write_i) begin
      peek_account_q <= csr_wdata_i[PeekAccountWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_instrument_q <= '0;
    end else if (csr_peek_instrument_write_i) begin
      peek_instrument_q <= csr_wdata_i;
    end
  end

  assign csr_slot_peek_valid_o = valid_q[PeekSlot];
  assign csr_slot_peek_o.account = peek_account_q;
  assign csr_slot_peek_o.instrument = peek_instrument_q;

  // Slot result words in register order. The slot fields read 0 when no slot holds the key.
  logic         [PeekResultWords-1:0][CsrDataWidth-1:0] peek_words_d;
  logic         [PeekResultWords-1:0][CsrDataWidth-1:0] peek_words_q;
  logic                                                 peek_found_q;
  slot_record_t                                         peek_record;

  always_comb begin
    peek_record = slot_csr_peek_i.found ? slot_csr_peek_i.record : '0;
    peek_words_d = '0;
    peek_words_d[0] = slot_csr_peek_i.headroom[31:0];
    peek_words_d[1] = slot_csr_peek_i.headroom[63:32];
    peek_words_d[2] = peek_record.quote.notional[31:0];
    peek_words_d[3] = peek_record.quote.notional[63:32];
    peek_words_d[4] = peek_record.holding.open_notional[31:0];
    peek_words_d[5] = peek_record.holding.open_notional[63:32];
    peek_words_d[6] = CsrDataWidth'(peek_record.holding.position);
    peek_words_d[7] = {peek_record.quote.live_ask, peek_record.quote.live_bid};
    peek_words_d[8] = CsrDataWidth'(peek_record.holding.open_buy);
    peek_words_d[9] = CsrDataWidth'(peek_record.holding.open_sell);
    peek_words_d[10] = peek_record.quote.version;
    peek_words_d[11][0] = peek_record.quote.closed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_found_q <= 1'b0;
      peek_words_q <= '0;
    end else if (load[PeekSlot]) begin
      peek_found_q <= slot_csr_peek_i.found;
      peek_words_q <= peek_words_d;
    end
  end

  // The key and prices of the slot record are not shown
  logic unused_peek;
  assign unused_peek = ^{
    peek_record.valid,
    peek_record.account,
    peek_record.instrument,
    peek_record.quote.bid_px,
    peek_record.quote.ask_px,
    peek_record.quote.multiplier
  };

  // Market-data request. The instrument is copied at the start, so a write of
  // MD_PEEK_INSTRUMENT while busy changes the register but not the peek in flight.
  logic [CsrDataWidth-1:0] md_instrument_q;
  logic [CsrDataWidth-1:0] md_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_instrument_q <= '0;
    end else if (csr_md_peek_instrument_write_i) begin
      md_instrument_q <= csr_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_request_q <= '0;
    end else if (start[PeekMarketData]) begin
      md_request_q <= md_instrument_q;
    end
  end

  assign csr_mdp_peek_valid_o = valid_q[PeekMarketData];
  assign csr_mdp_peek_instrument_o = md_request_q;

  // Market-data result. Price and age read 0 when the word is not valid.
  md_peek_result_t md_result_d;
  md_peek_result_t md_result_q;

  always_comb begin
    md_result_d = mdp_csr_peek_i;
    if (!mdp_csr_peek_i.valid) begin
      md_result_d.price = '0;
      md_result_d.age   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_result_q <= '0;
    end else if (load[PeekMarketData]) begin
      md_result_q <= md_result_d;
    end
  end

  assign peek_csr_account_o = peek_account_q;
  assign peek_csr_instrument_o = peek_instrument_q;
  assign peek_csr_busy_o = busy_q[PeekSlot];
  assign peek_csr_found_o = peek_found_q;
  assign peek_csr_words_o = peek_words_q;
  assign peek_csr_md_instrument_o = md_instrument_q;
  assign peek_csr_md_busy_o = busy_q[PeekMarketData];
  assign peek_csr_md_result_o = md_result_q;

endmodule

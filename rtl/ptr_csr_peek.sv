// Peek request and result registers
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
    input logic [CsrDataWidth-1:0] csr_wdata_i,

    output logic          csr_slot_peek_valid_o,
    output peek_request_t csr_slot_peek_o,
    input  logic          slot_csr_peek_done_i,
    input  peek_result_t  slot_csr_peek_i,

    output logic [PeekAccountWidth-1:0]                   peek_csr_account_o,
    output logic [    CsrDataWidth-1:0]                   peek_csr_instrument_o,
    output logic                                          peek_csr_busy_o,
    output logic                                          peek_csr_found_o,
    output logic [ PeekResultWords-1:0][CsrDataWidth-1:0] peek_csr_words_o
);

  // Request registers. The request goes out one edge after the PEEK_START write.
  logic [PeekAccountWidth-1:0] peek_account_q;
  logic [    CsrDataWidth-1:0] peek_instrument_q;
  logic                        peek_busy_q;
  logic                        peek_valid_q;
  logic                        peek_found_q;
  logic                        peek_start;

  assign peek_start = csr_peek_start_i;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_busy_q  <= 1'b0;
      peek_valid_q <= 1'b0;
    end else begin
      peek_valid_q <= peek_start;
      if (peek_start) begin
        peek_busy_q <= 1'b1;
      end else if (slot_csr_peek_done_i) begin
        peek_busy_q <= 1'b0;
      end
    end
  end

  assign csr_slot_peek_valid_o = peek_valid_q;
  assign csr_slot_peek_o.account = peek_account_q;
  assign csr_slot_peek_o.instrument = peek_instrument_q;

  // Result words in register order. The slot fields read 0 when no slot holds the key.
  logic         [PeekResultWords-1:0][CsrDataWidth-1:0] peek_words_d;
  logic         [PeekResultWords-1:0][CsrDataWidth-1:0] peek_words_q;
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
    end else if (slot_csr_peek_done_i && peek_busy_q) begin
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

  assign peek_csr_account_o = peek_account_q;
  assign peek_csr_instrument_o = peek_instrument_q;
  assign peek_csr_busy_o = peek_busy_q;
  assign peek_csr_found_o = peek_found_q;
  assign peek_csr_words_o = peek_words_q;

endmodule

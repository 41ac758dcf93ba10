// Read data of one copy of the quote-slot table
//
// Each way takes the row of the bank that the copy read a cycle before, with
// the write pool laid over. A slot has one live entry at most, so a way takes
// the parts of at most one entry, which the queue names in its registered
// hits, and the RAM's parts otherwise.
module ptr_slot_store_read
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
  import ptr_slot_store_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     read_i,
    input logic [SlotBankWidth-1:0] read_bank_i,

    input logic [SlotBankCount-1:0][SlotWayCount-1:0][SlotQuotePartWidth-1:0] bank_quote_i,
    input slot_holding_t [SlotBankCount-1:0][SlotWayCount-1:0] bank_holding_i,
    input logic [SlotWayCount-1:0][SlotPoolDepth-1:0] hit_i,
    input slot_parts_t [SlotPoolDepth-1:0] pool_parts_i,
    input logic [SlotPoolDepth-1:0][SlotQuotePartWidth-1:0] pool_quote_i,
    input slot_holding_t [SlotPoolDepth-1:0] pool_holding_i,

    output logic                                                     read_s2_o,
    output logic          [SlotWayCount-1:0][SlotQuotePartWidth-1:0] quote_o,
    output slot_holding_t [SlotWayCount-1:0]                         holding_o
);

  localparam int unsigned QuoteWidth = SlotQuotePartWidth;
  localparam int unsigned BankWidth = SlotBankWidth;

  // Read of the cycle before and its bank
  logic                 read_s2;
  logic [BankWidth-1:0] read_bank_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s2 <= 1'b0;
    end else begin
      read_s2 <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_bank_s2 <= read_bank_i;
    end
  end

  assign read_s2_o = read_s2;

  // Pool over the RAM
  always_comb begin
    for (int unsigned way = 0; way < SlotWayCount; way++) begin
      logic                           overlay_quote;
      logic                           overlay_holding;
      logic          [QuoteWidth-1:0] pool_quote;
      slot_holding_t                  pool_holding;

      overlay_quote = 1'b0;
      overlay_holding = 1'b0;
      pool_quote = '0;
      pool_holding = '0;
      for (int unsigned index = 0; index < SlotPoolDepth; index++) begin
        if (hit_i[way][index]) begin
          overlay_quote |= pool_parts_i[index].quote;
          overlay_holding |= pool_parts_i[index].holding;
          pool_quote |= pool_quote_i[index];
          pool_holding |= pool_holding_i[index];
        end
      end
      quote_o[way]   = overlay_quote ? pool_quote : bank_quote_i[read_bank_s2][way];
      holding_o[way] = overlay_holding ? pool_holding : bank_holding_i[read_bank_s2][way];
    end
  end

endmodule

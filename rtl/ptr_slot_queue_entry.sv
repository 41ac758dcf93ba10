// One entry of the write pool of the quote-slot table
//
// The entry holds one slot, the parts written, the whole record and a pending
// bit per copy. Every port whose write lands in the entry adds the parts it
// names, and the last such port wins each part of the record. An entry that
// opens starts from no parts, and a part that no port writes keeps the record.
module ptr_slot_queue_entry
  import ptr_slot_pkg::*;
  import ptr_slot_store_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                  opened_i,
    input slot_id_t                              opened_id_i,
    input logic         [SlotWritePortCount-1:0] target_i,
    input slot_parts_t  [SlotWritePortCount-1:0] write_parts_i,
    input slot_record_t [SlotWritePortCount-1:0] write_record_i,
    input logic         [     SlotCopyCount-1:0] drained_i,

    output logic         [SlotCopyCount-1:0] pending_o,
    output slot_id_t                         id_o,
    output slot_parts_t                      parts_o,
    output slot_record_t                     record_o
);

  localparam int unsigned Ports = SlotWritePortCount;

  logic         [SlotCopyCount-1:0] pending_q;
  slot_id_t                         id_q;
  slot_parts_t                      parts_q;
  slot_record_t                     record_q;
  logic                             written;
  logic         [        Ports-1:0] quote_by;
  logic         [        Ports-1:0] holding_by;
  logic         [        Ports-1:0] quote_last;
  logic         [        Ports-1:0] holding_last;
  logic                             quote_later;
  logic                             holding_later;
  slot_parts_t                      parts;
  slot_record_t                     record;

  assign written = |target_i;

  // Last writer of each part
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      quote_by[port]   = target_i[port] && write_parts_i[port].quote;
      holding_by[port] = target_i[port] && write_parts_i[port].holding;
    end
    quote_later   = 1'b0;
    holding_later = 1'b0;
    for (int unsigned port = Ports; port > 0; port--) begin
      quote_last[port-1] = quote_by[port-1] && !quote_later;
      holding_last[port-1] = holding_by[port-1] && !holding_later;
      quote_later = quote_later || quote_by[port-1];
      holding_later = holding_later || holding_by[port-1];
    end
  end

  // Parts and record after the writes
  always_comb begin
    parts = opened_i ? '0 : parts_q;
    parts.quote = parts.quote || quote_later;
    parts.holding = parts.holding || holding_later;

    record = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (quote_last[port]) begin
        record.valid = record.valid | write_record_i[port].valid;
        record.account = record.account | write_record_i[port].account;
        record.instrument = record.instrument | write_record_i[port].instrument;
        record.quote = record.quote | write_record_i[port].quote;
      end
      if (holding_last[port]) begin
        record.holding = record.holding | write_record_i[port].holding;
      end
    end
    if (!quote_later) begin
      record.valid = record_q.valid;
      record.account = record_q.account;
      record.instrument = record_q.instrument;
      record.quote = record_q.quote;
    end
    if (!holding_later) begin
      record.holding = record_q.holding;
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (written) begin
      pending_q <= '1;
    end else begin
      pending_q <= pending_q & ~drained_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opened_i) begin
      id_q <= opened_id_i;
    end
    if (written) begin
      parts_q  <= parts;
      record_q <= record;
    end
  end

  assign pending_o = pending_q;
  assign id_o = id_q;
  assign parts_o = parts_q;
  assign record_o = record_q;

endmodule

// Host peek at one account's headroom and one slot
//
// It reads the report copy in a cycle the report path leaves free, and the
// headroom through the loop's peek port.
module ptr_slot_peek
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                              csr_peek_valid_i,
    input peek_request_t                     csr_peek_request_i,
    input logic                              report_peek_read_i,
    input logic          [ SlotSetWidth-1:0] report_peek_set_i,
    input slot_record_t  [ SlotWayCount-1:0] store_peek_row_i,
    input logic signed   [HeadroomWidth-1:0] loop_peek_headroom_i,

    output logic                            peek_store_read_o,
    output logic         [SlotSetWidth-1:0] peek_store_set_o,
    output logic         [AccountWidth-1:0] peek_loop_account_o,
    output logic                            peek_csr_done_o,
    output peek_result_t                    peek_csr_result_o
);

  localparam int unsigned WayCount = SlotWayCount;
  localparam int unsigned WayWidth = SlotWayWidth;

  logic                         peek_busy_q;
  logic                         peek_read_q;
  peek_request_t                peek_request_q;
  logic                         peek_read;
  slot_key_t                    peek_key;
  logic                         peek_in_range;
  logic                         peek_found;
  logic          [WayWidth-1:0] peek_way;

  assign peek_key = '{
          account: AccountWidth'(peek_request_q.account),
          instrument: InstrumentWidth'(peek_request_q.instrument)
      };
  assign peek_in_range = 32'(peek_request_q.account) < AccountCount
      && 32'(peek_request_q.instrument) < InstrumentCount;
  assign peek_read = peek_busy_q && !peek_read_q && !report_peek_read_i;
  assign peek_store_read_o = report_peek_read_i || peek_read;
  assign peek_store_set_o = report_peek_read_i ? report_peek_set_i : slot_set(peek_key);
  assign peek_loop_account_o = peek_key.account;

  always_comb begin
    peek_found = 1'b0;
    peek_way   = '0;
    for (int unsigned way = WayCount; way > 0; way--) begin
      if (same_key(store_peek_row_i[way-1], peek_key)) begin
        peek_found = peek_in_range;
        peek_way   = WayWidth'(way - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_busy_q     <= 1'b0;
      peek_read_q     <= 1'b0;
      peek_csr_done_o <= 1'b0;
    end else begin
      peek_csr_done_o <= peek_read_q;
      if (peek_read_q) begin
        peek_busy_q <= 1'b0;
        peek_read_q <= 1'b0;
      end else if (peek_read) begin
        peek_read_q <= 1'b1;
      end else if (csr_peek_valid_i && !peek_busy_q) begin
        peek_busy_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_peek_valid_i && !peek_busy_q) begin
      peek_request_q <= csr_peek_request_i;
    end
    if (peek_read_q) begin
      peek_csr_result_o.found    <= peek_found;
      peek_csr_result_o.headroom <= loop_peek_headroom_i;
      peek_csr_result_o.record   <= peek_found ? store_peek_row_i[peek_way] : '0;
    end
  end

endmodule

// Account limits of the exposure path
//
// The slot table keeps its own copy of each account's mode and limits for the
// lookup stage, and of the gross limit, which it turns into a headroom credit
// when an update changes it. Both tables are one-read, one-write RAMs, so an
// update is written in its marker's cycle whatever the header reads do, and
// the ingress never has to wait for this unit. The header read takes the
// arriving update when it names the same account, and the gross read returns
// the limit from before the update written in its cycle.
module ptr_slot_account
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       slot_account_read_s1_i,
    input logic    [AccountWidth-1:0] slot_account_addr_s1_i,
    input update_t                    ing_account_update_s1_i,

    output acct_rec_t    account_slot_record_s2_o,
    output loop_credit_t account_loop_credit_o,
    output logic         account_ing_update_ready_o,
    output logic         account_init_done_o
);

  localparam logic [AccountWidth-1:0] LastAddr = AccountWidth'(AccountCount - 1);

  typedef struct packed {
    logic valid;
    acct_mode_e mode;
    logic [LimitWidth-1:0] short_limit;
    logic [LimitWidth-1:0] long_limit;
  } header_rec_t;

  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] addr;
    acct_rec_t record;
  } account_write_t;

  // The gross limit has a table of its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic header_rec_t header_part(input acct_rec_t record);
    /* verilator lint_on UNUSEDSIGNAL */
    header_rec_t part;
    part.valid = record.valid;
    part.mode = record.mode;
    part.short_limit = record.short_limit;
    part.long_limit = record.long_limit;
    return part;
  endfunction

  // Init engine
  logic                    init_busy_q;
  logic [AccountWidth-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_addr_q != LastAddr;
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign account_init_done_o = !init_busy_q;

  // Arriving update
  account_write_t update_s1;

  assign update_s1.valid = (ing_account_update_s1_i.kind == UpdAccount)
      && (32'(ing_account_update_s1_i.index) < AccountCount);
  assign update_s1.addr = AccountWidth'(ing_account_update_s1_i.index);
  assign update_s1.record = decode_acct(ing_account_update_s1_i);

  // Write choice, the init engine first
  account_write_t write;

  always_comb begin
    write = '0;
    if (init_busy_q) begin
      write.valid = 1'b1;
      write.addr  = init_addr_q;
    end else if (update_s1.valid) begin
      write = update_s1;
    end
  end

  assign account_ing_update_ready_o = !init_busy_q;

  // Header records
  logic        header_read_s1;
  header_rec_t header_rdata_s2;

  assign header_read_s1 = slot_account_read_s1_i && !init_busy_q;

  ptr_ram_1r1w #(
      .Depth(AccountCount),
      .Width($bits(header_rec_t))
  ) u_headers (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (header_read_s1),
      .rd_addr_i(slot_account_addr_s1_i),
      .rd_data_o(header_rdata_s2),
      .wr_req_i (write.valid),
      .wr_addr_i(write.addr),
      .wr_data_i(header_part(write.record))
  );

  // Header bypass. The RAM returns the row from before a write of the same
  // cycle, so the header of the marker's own beat takes the update itself.
  logic        header_bypass_s2;
  header_rec_t header_bypass_record_s2;
  header_rec_t header_record_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_bypass_s2 <= 1'b0;
    end else if (slot_account_read_s1_i) begin
      header_bypass_s2 <= update_s1.valid && update_s1.addr == slot_account_addr_s1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_account_read_s1_i && update_s1.valid) begin
      header_bypass_record_s2 <= header_part(update_s1.record);
    end
  end

  assign header_record_s2 = header_bypass_s2 ? header_bypass_record_s2 : header_rdata_s2;

  always_comb begin
    account_slot_record_s2_o             = '0;
    account_slot_record_s2_o.valid       = header_record_s2.valid;
    account_slot_record_s2_o.mode        = header_record_s2.mode;
    account_slot_record_s2_o.short_limit = header_record_s2.short_limit;
    account_slot_record_s2_o.long_limit  = header_record_s2.long_limit;
  end

  // Gross limits. The read of the update's own row in its cycle returns the
  // old limit, and every earlier update has already been written.
  logic                     gross_read_s1;
  logic [HeadroomWidth-1:0] update_old_gross_s2;

  assign gross_read_s1 = update_s1.valid && !init_busy_q;

  ptr_ram_1r1w #(
      .Depth(AccountCount),
      .Width(HeadroomWidth)
  ) u_gross (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (gross_read_s1),
      .rd_addr_i(update_s1.addr),
      .rd_data_o(update_old_gross_s2),
      .wr_req_i (write.valid),
      .wr_addr_i(write.addr),
      .wr_data_i(write.record.gross_limit)
  );

  // Gross limit credit
  logic                     update_valid_s2;
  logic [ AccountWidth-1:0] update_addr_s2;
  logic [HeadroomWidth-1:0] update_gross_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_s2 <= 1'b0;
    end else begin
      update_valid_s2 <= gross_read_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_s1.valid) begin
      update_addr_s2  <= update_s1.addr;
      update_gross_s2 <= update_s1.record.gross_limit;
    end
  end

  // The credit reaches the loop in cycle 4 of the marker's beat, the sum
  // cycle of the first beat the update applies to. A cycle earlier it would
  // reach the beat ahead of the marker.
  loop_credit_t credit_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_s3             <= '0;
      account_loop_credit_o <= '0;
    end else begin
      credit_s3.valid <= update_valid_s2;
      if (update_valid_s2) begin
        credit_s3.account <= update_addr_s2;
        credit_s3.amount  <= loop_value_t'({1'b0, update_gross_s2})
            - loop_value_t'({1'b0, update_old_gross_s2});
      end
      account_loop_credit_o <= credit_s3;
    end
  end

endmodule

// Account limits of the exposure path
//
// The slot table keeps its own copy of each account's mode, limits and gross
// limit, because it needs them in the lookup stage and must turn a change of
// the gross limit into a headroom credit. The header read and the read of the
// old record for that credit each have a copy of their own. An update is
// written through a one-entry holding register when the header copy is busy,
// and every read lays the held and the arriving update over the RAM data.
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

  localparam int unsigned RecordWidth = $bits(acct_rec_t);
  localparam int unsigned ReadPortCount = 2;
  localparam int unsigned PortHeader = 0;
  localparam int unsigned PortUpdate = 1;
  localparam int unsigned BankCount = (AccountCount >= 4) ? 4 : 1;
  localparam logic [AccountWidth-1:0] LastAddr = AccountWidth'(AccountCount - 1);

  typedef struct packed {
    logic valid;
    logic [AccountWidth-1:0] addr;
    acct_rec_t record;
  } account_write_t;

  // Init engine
  logic                    init_busy_q;
  logic [AccountWidth-1:0] init_addr_q;
  logic                    write_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q && write_ready) begin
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

  // Holding register and write choice
  logic           held_valid_q;
  account_write_t held_q;
  account_write_t write;
  logic           write_held;
  logic           write_update;

  always_comb begin
    write_held   = 1'b0;
    write_update = 1'b0;
    write        = '0;
    if (init_busy_q) begin
      write.valid = 1'b1;
      write.addr  = init_addr_q;
    end else if (held_valid_q) begin
      write = held_q;
      write.valid = 1'b1;
      write_held = write_ready;
    end else if (update_s1.valid) begin
      write = update_s1;
      write_update = write_ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (update_s1.valid && !write_update) begin
      held_valid_q <= 1'b1;
    end else if (write_held) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_s1.valid && !write_update) begin
      held_q <= update_s1;
    end
  end

  // The ingress pops an update only when the holding register is free and no
  // update is arriving, so an arriving update always finds it empty
  assign account_ing_update_ready_o = !init_busy_q && !held_valid_q && !update_s1.valid;

  // Records
  logic [ReadPortCount-1:0]                   read_request;
  logic [ReadPortCount-1:0][AccountWidth-1:0] read_addr;
  logic [ReadPortCount-1:0][ RecordWidth-1:0] read_data;

  assign read_request[PortHeader] = slot_account_read_s1_i && !init_busy_q;
  assign read_addr[PortHeader]    = slot_account_addr_s1_i;
  assign read_request[PortUpdate] = update_s1.valid && !init_busy_q;
  assign read_addr[PortUpdate]    = update_s1.addr;

  ptr_ram_nr1w #(
      .Depth    (AccountCount),
      .Width    (RecordWidth),
      .ReadPorts(ReadPortCount),
      .Banks    (BankCount)
  ) u_records (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_req_i  (read_request),
      .rd_addr_i (read_addr),
      .rd_data_o (read_data),
      .wr_valid_i(write.valid),
      .wr_ready_o(write_ready),
      .wr_addr_i (write.addr),
      .wr_data_i (write.record)
  );

  // Header bypass, the arriving update first, then the held one
  logic      header_bypass_s2;
  acct_rec_t header_bypass_record_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_bypass_s2 <= 1'b0;
    end else if (slot_account_read_s1_i) begin
      header_bypass_s2 <= (update_s1.valid && update_s1.addr == slot_account_addr_s1_i)
          || (held_valid_q && held_q.addr == slot_account_addr_s1_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_account_read_s1_i) begin
      if (update_s1.valid && update_s1.addr == slot_account_addr_s1_i) begin
        header_bypass_record_s2 <= update_s1.record;
      end else begin
        header_bypass_record_s2 <= held_q.record;
      end
    end
  end

  assign account_slot_record_s2_o = header_bypass_s2 ? header_bypass_record_s2 :
      acct_rec_t'(read_data[PortHeader]);

  // Gross limit credit. The old record comes from the update copy, which has
  // seen every earlier update because the holding register is empty here.
  logic                     update_valid_s2;
  logic [ AccountWidth-1:0] update_addr_s2;
  logic [HeadroomWidth-1:0] update_gross_s2;
  logic [HeadroomWidth-1:0] update_old_gross_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_s2 <= 1'b0;
    end else begin
      update_valid_s2 <= update_s1.valid && !init_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_s1.valid) begin
      update_addr_s2  <= update_s1.addr;
      update_gross_s2 <= update_s1.record.gross_limit;
    end
  end

  assign update_old_gross_s2 = HeadroomWidth'(read_data[PortUpdate]);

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

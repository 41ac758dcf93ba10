// Lane copies of the quote-slot table
//
// Each lane has its own copy, banked by the low set bits, and every copy
// takes every write through the write queue of the target bank. A read
// returns the four ways of one row a cycle later. After reset the init engine
// clears every way of every row before the table is used.
module ptr_slot_store
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter  int unsigned RecordWidth = 64,
    localparam int unsigned WayCount    = 4,
    localparam int unsigned WayWidth    = $clog2(WayCount),
    localparam int unsigned SetWidth    = $clog2(SlotCount / WayCount)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [LaneCount-1:0]                                read_valid_s1_i,
    input  logic [LaneCount-1:0][SetWidth-1:0]                  read_set_s1_i,
    output logic [LaneCount-1:0][WayCount-1:0][RecordWidth-1:0] read_data_s2_o,

    input logic [LaneCount-1:0]                  write_valid_i,
    input logic [LaneCount-1:0][   SetWidth-1:0] write_set_i,
    input logic [LaneCount-1:0][   WayWidth-1:0] write_way_i,
    input logic [LaneCount-1:0][RecordWidth-1:0] write_record_i,

    input logic [LaneCount-1:0]                  restore_valid_i,
    input logic [LaneCount-1:0][   SetWidth-1:0] restore_set_i,
    input logic [LaneCount-1:0][   WayWidth-1:0] restore_way_i,
    input logic [LaneCount-1:0][RecordWidth-1:0] restore_record_i,

    output logic store_hold_o,
    output logic store_low_o,
    output logic store_init_done_o
);

  localparam int unsigned SetCount = SlotCount / WayCount;
  localparam int unsigned BankWidth = $clog2(SlotBankCount);
  localparam int unsigned RowCount = SetCount / SlotBankCount;
  localparam int unsigned RowWidth = $clog2(RowCount);
  localparam int unsigned WritePortCount = 2 * LaneCount;

  // A restore row goes out only while every queue holds at most this many
  // entries, so it never needs room of its own past the hold mark
  localparam int unsigned RestoreLevel = 4;

  // A beat accepted while the hold is still low can write up to LaneCount
  // slots into one bank, and the registered ingress ready lets up to eight
  // more beats in after a queue passes its mark
  localparam int unsigned HoldMargin = (StageSelect + 3) * LaneCount;
  localparam int unsigned HoldLevel = 2 * LaneCount + RestoreLevel;
  localparam int unsigned QueueDepth = HoldLevel + HoldMargin;
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);

  if (SlotBankCount < 2 || SetCount % SlotBankCount != 0
      || (SlotBankCount & (SlotBankCount - 1)) != 0) begin : g_bad_banks
    $error("ptr_slot_store needs a power-of-two bank count of at least two that divides the sets");
  end

  function automatic logic [RowWidth-1:0] set_row(input logic [SetWidth-1:0] set);
    return RowWidth'(set >> BankWidth);
  endfunction

  // Init engine, every way of every row of every bank cleared
  logic                         init_busy_q;
  logic [RowWidth+WayWidth-1:0] init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q  <= 1'b1;
      init_index_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q  <= init_index_q != '1;
      init_index_q <= init_index_q + 1'b1;
    end
  end

  assign store_init_done_o = !init_busy_q;

  // Copies
  logic [LaneCount-1:0][SlotBankCount-1:0][WayCount-1:0][RecordWidth-1:0] copy_read_data;
  logic [LaneCount-1:0][SlotBankCount-1:0][LevelWidth-1:0] copy_level;
  logic [LaneCount-1:0][BankWidth-1:0] read_bank_s2;

  for (genvar copy = 0; copy < LaneCount; copy++) begin : g_copy
    for (genvar bank = 0; bank < SlotBankCount; bank++) begin : g_bank
      logic                                       read_valid;
      logic [WritePortCount-1:0]                  write_valid;
      logic [WritePortCount-1:0][   RowWidth-1:0] write_row;
      logic [WritePortCount-1:0][   WayWidth-1:0] write_way;
      logic [WritePortCount-1:0][RecordWidth-1:0] write_data;

      assign read_valid = read_valid_s1_i[copy]
          && (read_set_s1_i[copy][BankWidth-1:0] == BankWidth'(bank));

      always_comb begin
        for (int unsigned port = 0; port < LaneCount; port++) begin
          write_valid[port] = write_valid_i[port]
              && (write_set_i[port][BankWidth-1:0] == BankWidth'(bank));
          write_row[port] = set_row(write_set_i[port]);
          write_way[port] = write_way_i[port];
          write_data[port] = write_record_i[port];
          write_valid[LaneCount+port] = restore_valid_i[port]
              && (restore_set_i[port][BankWidth-1:0] == BankWidth'(bank));
          write_row[LaneCount+port] = set_row(restore_set_i[port]);
          write_way[LaneCount+port] = restore_way_i[port];
          write_data[LaneCount+port] = restore_record_i[port];
        end
        if (init_busy_q) begin
          write_valid    = '0;
          write_valid[0] = 1'b1;
          write_row[0]   = init_index_q[RowWidth+WayWidth-1:WayWidth];
          write_way[0]   = init_index_q[WayWidth-1:0];
          write_data[0]  = '0;
        end
      end

      ptr_slot_bank #(
          .Rows      (RowCount),
          .Ways      (WayCount),
          .WayWidth  (RecordWidth),
          .QueueDepth(QueueDepth),
          .WritePorts(WritePortCount)
      ) u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .read_valid_i (read_valid),
          .read_row_i   (set_row(read_set_s1_i[copy])),
          .read_data_o  (copy_read_data[copy][bank]),
          .write_valid_i(write_valid),
          .write_row_i  (write_row),
          .write_way_i  (write_way),
          .write_data_i (write_data),
          .queue_level_o(copy_level[copy][bank])
      );
    end

    always_ff @(posedge clk_i) begin
      if (read_valid_s1_i[copy]) begin
        read_bank_s2[copy] <= read_set_s1_i[copy][BankWidth-1:0];
      end
    end

    assign read_data_s2_o[copy] = copy_read_data[copy][read_bank_s2[copy]];
  end

  // Queue hold and restore room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_hold_o <= 1'b0;
      store_low_o  <= 1'b0;
    end else begin
      store_hold_o <= 1'b0;
      store_low_o  <= 1'b1;
      for (int unsigned copy = 0; copy < LaneCount; copy++) begin
        for (int unsigned bank = 0; bank < SlotBankCount; bank++) begin
          if (32'(copy_level[copy][bank]) > HoldLevel) begin
            store_hold_o <= 1'b1;
          end
          if (32'(copy_level[copy][bank]) > RestoreLevel) begin
            store_low_o <= 1'b0;
          end
        end
      end
    end
  end

endmodule

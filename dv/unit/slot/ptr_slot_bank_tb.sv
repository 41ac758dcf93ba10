// Slot bank unit testbench against an array model
//
// A bank is four ways, each a quote RAM and a holding RAM. The test clears
// every row as the init engine does, then runs random reads and writes of
// single ways and parts (never in one cycle, the RAMs are single-port),
// including writes of one part of a way whose other part was written before,
// and checks every read a cycle later.
module ptr_slot_bank_tb;

  localparam int unsigned Rows = 256;
  localparam int unsigned Ways = 4;
  localparam int unsigned QuoteWidth = 121;
  localparam int unsigned HoldingWidth = 160;
  localparam int unsigned RowWidth = $clog2(Rows);

  logic                                clk;
  logic                                read_valid;
  logic [RowWidth-1:0]                 read_row;
  logic [Ways-1:0][  QuoteWidth-1:0]   read_quote;
  logic [Ways-1:0][HoldingWidth-1:0]   read_holding;
  logic [RowWidth-1:0]                 write_row;
  logic [Ways-1:0]                     write_quote;
  logic [Ways-1:0]                     write_holding;
  logic [  QuoteWidth-1:0]             write_quote_data;
  logic [HoldingWidth-1:0]             write_holding_data;

  ptr_slot_bank #(
      .Rows        (Rows),
      .Ways        (Ways),
      .QuoteWidth  (QuoteWidth),
      .HoldingWidth(HoldingWidth)
  ) dut (
      .clk_i               (clk),
      .read_valid_i        (read_valid),
      .read_row_i          (read_row),
      .read_quote_o        (read_quote),
      .read_holding_o      (read_holding),
      .write_row_i         (write_row),
      .write_quote_i       (write_quote),
      .write_holding_i     (write_holding),
      .write_quote_data_i  (write_quote_data),
      .write_holding_data_i(write_holding_data)
  );

  logic [  QuoteWidth-1:0] quote_model  [Rows][Ways];
  logic [HoldingWidth-1:0] holding_model[Rows][Ways];
  logic                    expect_valid;
  logic [Ways-1:0][  QuoteWidth-1:0] expect_quote;
  logic [Ways-1:0][HoldingWidth-1:0] expect_holding;
  int unsigned error_count;
  int unsigned read_count;
  int unsigned write_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [HoldingWidth-1:0] random_bits();
    logic [HoldingWidth-1:0] bits;
    bits = '0;
    for (int unsigned word = 0; word < (HoldingWidth + 31) / 32; word++) begin
      bits = (bits << 32) | HoldingWidth'($urandom);
    end
    return bits;
  endfunction

  task automatic check_read();
    if (expect_valid) begin
      read_count++;
      if (read_quote !== expect_quote || read_holding !== expect_holding) begin
        error_count++;
        if (error_count < 10) begin
          $error("read: quote %h holding %h, expected %h %h", read_quote, read_holding,
                 expect_quote, expect_holding);
        end
      end
    end
  endtask

  // One cycle: check last cycle's read, drive a read or a write, update the model
  task automatic step(logic do_read, logic [RowWidth-1:0] row, logic [Ways-1:0] quote_ways,
                      logic [Ways-1:0] holding_ways);
    @(negedge clk);
    check_read();
    read_valid = do_read;
    read_row = row;
    write_row = row;
    write_quote = do_read ? '0 : quote_ways;
    write_holding = do_read ? '0 : holding_ways;
    write_quote_data = QuoteWidth'(random_bits());
    write_holding_data = random_bits();
    expect_valid = do_read;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (write_quote[way]) quote_model[row][way] = write_quote_data;
      if (write_holding[way]) holding_model[row][way] = write_holding_data;
      expect_quote[way] = quote_model[row][way];
      expect_holding[way] = holding_model[row][way];
    end
    if (write_quote != '0 || write_holding != '0) write_count++;
  endtask

  initial begin
    error_count = 0;
    read_count = 0;
    write_count = 0;
    expect_valid = 1'b0;
    read_valid = 1'b0;
    read_row = '0;
    write_row = '0;
    write_quote = '0;
    write_holding = '0;
    write_quote_data = '0;
    write_holding_data = '0;

    // Clear every row as init does, both parts of every way at once
    for (int unsigned row = 0; row < Rows; row++) begin
      @(negedge clk);
      write_row = RowWidth'(row);
      write_quote = '1;
      write_holding = '1;
      write_quote_data = '0;
      write_holding_data = '0;
      for (int unsigned way = 0; way < Ways; way++) begin
        quote_model[row][way] = '0;
        holding_model[row][way] = '0;
      end
    end

    // Random reads and single-way, single-part writes on a few hot rows, so
    // parts of one way are written apart and read back together
    for (int unsigned cycle = 0; cycle < 20000; cycle++) begin
      logic do_read;
      logic [RowWidth-1:0] row;
      logic [Ways-1:0] quote_ways;
      logic [Ways-1:0] holding_ways;
      int unsigned way;
      do_read = ($urandom % 2) == 0;
      row = (($urandom % 4) == 0) ? RowWidth'($urandom) : RowWidth'($urandom % 6);
      way = $urandom % Ways;
      quote_ways = '0;
      holding_ways = '0;
      case ($urandom % 4)
        0: quote_ways[way] = 1'b1;
        1: holding_ways[way] = 1'b1;
        2: begin
          quote_ways[way] = 1'b1;
          holding_ways[way] = 1'b1;
        end
        default: ;
      endcase
      step(do_read, row, quote_ways, holding_ways);
    end
    // Every row once more
    for (int unsigned row = 0; row < Rows; row++) begin
      step(1'b1, RowWidth'(row), '0, '0);
    end
    step(1'b0, '0, '0, '0);

    $display("slot_bank: %0d reads checked, %0d writes, %0d errors", read_count, write_count,
             error_count);
    if (read_count == 0 || write_count == 0 || error_count != 0) begin
      $fatal(1, "slot_bank unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

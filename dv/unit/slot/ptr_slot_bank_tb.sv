// Slot bank unit testbench against an array model
module ptr_slot_bank_tb;

  localparam int unsigned Rows = 256;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayWidth = 64;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);

  logic                                   clk;
  logic                                   rst_n;
  logic                                   read_valid;
  logic [     RowWidth-1:0]               read_row;
  logic [         Ways-1:0][WayWidth-1:0] read_data;
  logic                                   write_valid;
  logic [     RowWidth-1:0]               write_row;
  logic [WayIndexWidth-1:0]               write_way;
  logic [     WayWidth-1:0]               write_data;
  logic [   LevelWidth-1:0]               queue_level;

  ptr_slot_bank #(
      .Rows      (Rows),
      .Ways      (Ways),
      .WayWidth  (WayWidth),
      .QueueDepth(QueueDepth)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .read_valid_i (read_valid),
      .read_row_i   (read_row),
      .read_data_o  (read_data),
      .write_valid_i(write_valid),
      .write_row_i  (write_row),
      .write_way_i  (write_way),
      .write_data_i (write_data),
      .queue_level_o(queue_level)
  );

  // Array model, written at the write's cycle and visible to a read in it
  logic [WayWidth-1:0] model[Rows][Ways];
  logic expected_valid;
  int unsigned error_count;
  int unsigned read_count;
  int unsigned burst_keys[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [Ways-1:0][WayWidth-1:0] expected_check;
  logic [RowWidth-1:0] checked_row;

  // Reads are checked in the cycle after they were made
  always @(negedge clk) begin
    if (rst_n && expected_valid) begin
      read_count++;
      if (read_data !== expected_check) begin
        $error("read of row %0d: data %h, expected %h", checked_row, read_data, expected_check);
        error_count++;
      end
    end
  end

  always @(posedge clk) begin
    expected_valid <= rst_n && read_valid;
    checked_row <= read_row;
    for (int unsigned way = 0; way < Ways; way++) begin
      expected_check[way] <= model[read_row][way];
    end
  end

  function automatic logic [RowWidth-1:0] hot_row();
    return RowWidth'($urandom % 6);
  endfunction

  initial begin
    error_count = 0;
    read_count = 0;
    expected_valid = 1'b0;
    read_valid = 1'b0;
    write_valid = 1'b0;
    read_row = '0;
    write_row = '0;
    write_way = '0;
    write_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill the hot rows through idle cycles, so the model matches the RAM
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        model[row][way] = '0;
      end
    end
    for (int unsigned row = 0; row < 8; row++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        @(negedge clk);
        write_valid = 1'b1;
        write_row = RowWidth'(row);
        write_way = WayIndexWidth'(way);
        write_data = {$urandom, $urandom};
        model[row][way] = write_data;
        read_valid = 1'b0;
      end
    end
    @(negedge clk);
    write_valid = 1'b0;
    repeat (QueueDepth + 2) @(negedge clk);

    for (int unsigned round = 0; round < 200; round++) begin
      // Mixed traffic, writes held back when the queue is nearly full
      for (int unsigned cycle = 0; cycle < 40; cycle++) begin
        @(negedge clk);
        read_valid = ($urandom % 10) < 6;
        read_row = hot_row();
        write_valid = (($urandom % 10) < 5) && (32'(queue_level) < QueueDepth - 1);
        write_row = hot_row();
        write_way = WayIndexWidth'($urandom % Ways);
        write_data = {$urandom, $urandom};
        if (write_valid) model[write_row][write_way] = write_data;
      end

      // Reads every cycle, so nothing drains. New keys stop at the queue depth.
      @(negedge clk);
      write_valid = 1'b0;
      read_valid  = 1'b0;
      repeat (QueueDepth + 2) @(negedge clk);
      if (queue_level != '0) begin
        $error("queue holds %0d entries after idle cycles", queue_level);
        error_count++;
      end
      burst_keys.delete();
      for (int unsigned cycle = 0; cycle < 60; cycle++) begin
        int unsigned key;
        logic known;
        @(negedge clk);
        read_valid = 1'b1;
        read_row = hot_row();
        key = ($urandom % 6) * Ways + ($urandom % Ways);
        if (round % 4 == 0) begin
          key = 0;
        end
        known = 1'b0;
        foreach (burst_keys[index]) begin
          if (burst_keys[index] == key) known = 1'b1;
        end
        write_valid = ($urandom % 10) < 8 && (known || burst_keys.size() < QueueDepth);
        if (write_valid && !known) burst_keys.push_back(key);
        write_row  = RowWidth'(key / Ways);
        write_way  = WayIndexWidth'(key % Ways);
        write_data = {$urandom, $urandom};
        if (write_valid) model[write_row][write_way] = write_data;
      end
      @(negedge clk);
      write_valid = 1'b0;
      read_valid  = 1'b0;
    end

    repeat (4) @(negedge clk);
    $display("slot_bank: %0d reads checked, %0d errors", read_count, error_count);
    if (read_count == 0) begin
      $error("no reads were checked");
    end
    if (error_count != 0) begin
      $fatal(1, "slot_bank unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

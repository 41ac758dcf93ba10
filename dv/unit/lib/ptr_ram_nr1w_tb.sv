// Unit testbench for ptr_ram_nr1w against a plain array model
module ptr_ram_nr1w_tb;

  localparam int unsigned Configs = 4;
  localparam int unsigned Depths[Configs] = '{4096, 64, 256, 1024};
  localparam int unsigned Widths[Configs] = '{164, 8, 20, 256};
  localparam int unsigned Ports[Configs] = '{2, 1, 3, 1};
  localparam int unsigned BankCounts[Configs] = '{4, 1, 2, 4};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk_i;
  logic rst_ni;
  int unsigned cycle;
  int unsigned errors[Configs];
  int unsigned checked_reads[Configs];
  int unsigned bypass_reads[Configs];
  int unsigned writes[Configs];
  int unsigned refusals[Configs];
  int unsigned fill_cycles[Configs];

  // Clock, reset and watchdog
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  initial begin
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int unsigned Depth = Depths[config_index];
    localparam int unsigned Width = Widths[config_index];
    localparam int unsigned ReadPorts = Ports[config_index];
    localparam int unsigned Banks = BankCounts[config_index];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic [ReadPorts-1:0] rd_req;
    logic [ReadPorts-1:0][AddrWidth-1:0] rd_addr;
    logic [ReadPorts-1:0][Width-1:0] rd_data;
    logic wr_valid;
    logic wr_ready;
    logic [AddrWidth-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic [Width-1:0] model_mem[Depth];
    logic [ReadPorts-1:0] expect_valid;
    logic [ReadPorts-1:0][Width-1:0] expect_data;
    logic filled;
    int unsigned read_percent;
    int unsigned write_percent;
    int unsigned window;
    int unsigned window_base;

    ptr_ram_nr1w #(
        .Depth    (Depth),
        .Width    (Width),
        .ReadPorts(ReadPorts),
        .Banks    (Banks)
    ) u_dut (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .rd_req_i  (rd_req),
        .rd_addr_i (rd_addr),
        .rd_data_o (rd_data),
        .wr_valid_i(wr_valid),
        .wr_ready_o(wr_ready),
        .wr_addr_i (wr_addr),
        .wr_data_i (wr_data)
    );

    function automatic logic [Width-1:0] random_data();
      logic [Width-1:0] data;
      for (int unsigned word = 0; word < (Width + 31) / 32; word++) begin
        data = (data << 32) | Width'($urandom());
      end
      return data;
    endfunction

    function automatic logic [AddrWidth-1:0] random_addr();
      return AddrWidth'(window_base + $urandom_range(window - 1));
    endfunction

    // Fill every address in order, then random traffic. The address window
    // shrinks now and then so that reads keep hitting pending writes.
    initial begin
      errors[config_index] = 0;
      checked_reads[config_index] = 0;
      bypass_reads[config_index] = 0;
      writes[config_index] = 0;
      refusals[config_index] = 0;
      filled = 1'b0;
      rd_req = '0;
      rd_addr = '0;
      wr_valid = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      window = Depth;
      window_base = 0;
      @(posedge rst_ni);
      @(negedge clk_i);
      fill_cycles[config_index] = 0;
      for (int unsigned addr = 0; addr < Depth; addr++) begin
        wr_valid = 1'b1;
        wr_addr  = AddrWidth'(addr);
        wr_data  = random_data();
        @(posedge clk_i);
        while (!wr_ready) begin
          @(posedge clk_i);
        end
        @(negedge clk_i);
      end
      wr_valid = 1'b0;
      fill_cycles[config_index] = cycle;
      filled = 1'b1;
      forever begin
        @(negedge clk_i);
        if (cycle % 400 == 0) begin
          read_percent  = $urandom_range(100);
          write_percent = $urandom_range(100);
          case ($urandom_range(
              3
          ))
            0: window = Depth;
            1: window = 2 * Banks;
            2: window = Banks;
            default: window = 4;
          endcase
          window_base = $urandom_range(Depth - window);
        end
        for (int unsigned port = 0; port < ReadPorts; port++) begin
          rd_req[port]  = ($urandom_range(99) < read_percent);
          rd_addr[port] = random_addr();
        end
        wr_valid = ($urandom_range(99) < write_percent);
        wr_addr  = random_addr();
        wr_data  = random_data();
      end
    end

    // Model and checks. Reads take the contents before this edge's write.
    always @(posedge clk_i) begin
      if (rst_ni) begin
        for (int unsigned port = 0; port < ReadPorts; port++) begin
          if (expect_valid[port]) begin
            checked_reads[config_index]++;
            if (rd_data[port] !== expect_data[port]) begin
              errors[config_index]++;
              $error("config %0d port %0d read %h, expected %h", config_index, port, rd_data[port],
                     expect_data[port]);
            end
          end
        end
        for (int unsigned port = 0; port < ReadPorts; port++) begin
          expect_valid[port] = rd_req[port] && filled;
          expect_data[port]  = model_mem[rd_addr[port]];
          if (rd_req[port] && u_dut.rd_bypass[port]) begin
            bypass_reads[config_index]++;
          end
        end
        if (wr_valid && wr_ready) begin
          model_mem[wr_addr] = wr_data;
          writes[config_index]++;
        end else if (wr_valid) begin
          refusals[config_index]++;
        end
      end else begin
        expect_valid = '0;
      end
    end
  end

  // Result
  initial begin
    int unsigned total_errors;
    @(posedge rst_ni);
    repeat (Cycles) @(posedge clk_i);
    total_errors = 0;
    for (int unsigned index = 0; index < Configs; index++) begin
      total_errors += errors[index];
      $display("config %0d: depth %0d width %0d ports %0d banks %0d, fill %0d cycles,", index,
               Depths[index], Widths[index], Ports[index], BankCounts[index], fill_cycles[index]);
      $display("  %0d reads checked, %0d bypassed, %0d writes, %0d refused", checked_reads[index],
               bypass_reads[index], writes[index], refusals[index]);
      // Sequential writes without reads go at one per cycle
      if (fill_cycles[index] > Depths[index] + 8) begin
        total_errors++;
        $error("config %0d fill took %0d cycles", index, fill_cycles[index]);
      end
      if (checked_reads[index] < Cycles / 4 || bypass_reads[index] == 0 ||
          refusals[index] == 0) begin
        total_errors++;
        $error("config %0d missed reads, bypasses or refused writes", index);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", total_errors);
    end
    $finish;
  end

endmodule

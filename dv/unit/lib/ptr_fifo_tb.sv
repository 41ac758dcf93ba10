// Unit testbench for ptr_fifo against a queue model
module ptr_fifo_tb;

  localparam int unsigned Configs = 8;
  localparam int unsigned Widths[Configs] = '{16, 8, 64, 512, 40, 72, 129, 8};
  localparam int unsigned Depths[Configs] = '{8, 5, 512, 32, 301, 2, 4, 5};
  localparam bit Registered[Configs] = '{0, 0, 0, 0, 0, 1, 1, 1};
  localparam int unsigned ClearPeriod = 1999;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk_i;
  logic rst_ni;
  int unsigned cycle;
  int unsigned errors[Configs];
  int unsigned pops[Configs];
  int unsigned full_hits[Configs];
  int unsigned clears[Configs];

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
    localparam int unsigned Width = Widths[config_index];
    localparam int unsigned Depth = Depths[config_index];
    localparam int unsigned LevelWidth = $clog2(Depth + 1);

    logic clear;
    logic push_valid;
    logic push_ready;
    logic [Width-1:0] push_data;
    logic pop_valid;
    logic pop_ready;
    logic [Width-1:0] pop_data;
    logic [LevelWidth-1:0] level;
    logic [Width-1:0] model_q[$];
    int unsigned push_percent;
    int unsigned pop_percent;

    ptr_fifo #(
        .Width(Width),
        .Depth(Depth),
        .RegisteredOutput(Registered[config_index])
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .level_o     (level)
    );

    function automatic logic [Width-1:0] random_data();
      logic [Width-1:0] data;
      for (int unsigned word = 0; word < (Width + 31) / 32; word++) begin
        data = (data << 32) | Width'($urandom());
      end
      return data;
    endfunction

    // Stimulus, with the push and pop rates changed every 500 cycles so
    // that the FIFO runs full, empty and at full rate in turn. The clear comes
    // on a fixed period, so that it draws no random numbers.
    initial begin
      errors[config_index] = 0;
      pops[config_index] = 0;
      full_hits[config_index] = 0;
      clears[config_index] = 0;
      clear = 1'b0;
      push_valid = 1'b0;
      pop_ready = 1'b0;
      push_data = '0;
      @(posedge rst_ni);
      forever begin
        @(negedge clk_i);
        if (cycle % 500 == 0) begin
          case ($urandom_range(
              4
          ))
            0: begin
              push_percent = 100;
              pop_percent  = 100;
            end
            1: begin
              push_percent = 90;
              pop_percent  = 20;
            end
            2: begin
              push_percent = 20;
              pop_percent  = 90;
            end
            3: begin
              push_percent = 100;
              pop_percent  = 0;
            end
            default: begin
              push_percent = $urandom_range(100);
              pop_percent  = $urandom_range(100);
            end
          endcase
        end
        push_valid = ($urandom_range(99) < push_percent);
        push_data  = random_data();
        pop_ready  = ($urandom_range(99) < pop_percent);
        clear      = (cycle % ClearPeriod == ClearPeriod / 2);
      end
    end

    // Checks
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (32'(level) != model_q.size()) begin
          errors[config_index]++;
          $error("config %0d level %0d, model %0d", config_index, level, model_q.size());
        end
        if (push_ready != (model_q.size() < Depth)) begin
          errors[config_index]++;
          $error("config %0d push_ready %0b at level %0d", config_index, push_ready,
                 model_q.size());
        end
        if (model_q.size() == Depth) begin
          full_hits[config_index]++;
        end
        if (pop_valid && pop_ready) begin
          if (model_q.size() == 0) begin
            errors[config_index]++;
            $error("config %0d pop from an empty FIFO", config_index);
          end else begin
            if (pop_data !== model_q[0]) begin
              errors[config_index]++;
              $error("config %0d pop data %h, expected %h", config_index, pop_data, model_q[0]);
            end
            void'(model_q.pop_front());
            pops[config_index]++;
          end
        end
        if (clear) begin
          model_q.delete();
          clears[config_index]++;
        end else if (push_valid && push_ready) begin
          model_q.push_back(push_data);
        end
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
      $display(
          "config %0d: width %0d depth %0d registered %0b, %0d pops, %0d cycles full, %0d clears",
          index, Widths[index], Depths[index], Registered[index], pops[index], full_hits[index],
          clears[index]);
      if (pops[index] < Cycles / 4 || full_hits[index] == 0 || clears[index] == 0) begin
        total_errors++;
        $error("config %0d did not reach full and steady traffic and a clear", index);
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

// Unit testbench for ptr_mul, ptr_pipe, ptr_sync, ptr_rst_sync and ptr_ram_1p

// Stimulus and models use blocking assignments, in order within an edge
/* verilator lint_off BLKSEQ */
module ptr_lib_tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned PipeWidth = 12;
  localparam int unsigned PipeStages = 3;
  localparam int unsigned SyncWidth = 3;
  localparam logic [SyncWidth-1:0] SyncReset = 3'b101;
  localparam int unsigned RamConfigs = 4;
  localparam int unsigned RamDepths[RamConfigs] = '{64, 1000, 256, 4096};
  localparam int unsigned RamWidths[RamConfigs] = '{64, 100, 512, 39};

  logic clk_i;
  logic rst_ni;
  logic run;
  int unsigned cycle;
  int unsigned errors;
  int unsigned ram_reads[RamConfigs];

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Multipliers, a taken unsigned and signed
  logic [1:0] mul_en;
  logic [31:0] mul_a;
  logic [15:0] mul_b;
  logic [15:0] mul_c;
  logic [63:0] mul_sum;
  logic [63:0] mul_carry;
  logic [63:0] mul_signed_sum;
  logic [63:0] mul_signed_carry;
  longint unsigned mul_partial;
  longint unsigned mul_expect;
  longint unsigned mul_signed_partial;
  longint unsigned mul_signed_expect;

  ptr_mul u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (mul_en),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .c_i      (mul_c),
      .p_sum_o  (mul_sum),
      .p_carry_o(mul_carry)
  );

  ptr_mul #(
      .ASigned(1'b1)
  ) u_mul_signed (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (mul_en),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .c_i      (mul_c),
      .p_sum_o  (mul_signed_sum),
      .p_carry_o(mul_signed_carry)
  );

  // The carry-save pair must add up without a carry out of 64 bits
  function automatic bit product_is(input logic [63:0] sum, input logic [63:0] carry,
                                    input longint unsigned expected);
    logic [64:0] total;
    total = {1'b0, sum} + {1'b0, carry};
    return !$isunknown(total) && total == {1'b0, expected};
  endfunction

  // Delay lines
  logic pipe_en;
  logic [PipeWidth-1:0] pipe_in;
  logic [PipeWidth-1:0] pipe_out;
  logic [PipeWidth-1:0] pipe_wire_out;
  logic [PipeWidth-1:0] pipe_model[PipeStages];

  ptr_pipe #(
      .Width (PipeWidth),
      .Stages(PipeStages)
  ) u_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pipe_en),
      .data_i(pipe_in),
      .data_o(pipe_out)
  );

  ptr_pipe #(
      .Width (PipeWidth),
      .Stages(0)
  ) u_pipe_wire (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pipe_en),
      .data_i(pipe_in),
      .data_o(pipe_wire_out)
  );

  // Synchronizers
  logic [SyncWidth-1:0] sync_in;
  logic [SyncWidth-1:0] sync_out;
  logic [SyncWidth-1:0] sync_model[2];
  logic rst_sync_n;

  ptr_sync #(
      .Width     (SyncWidth),
      .ResetValue(SyncReset)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(sync_in),
      .data_o(sync_out)
  );

  ptr_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Reset sequence, including a reset asserted between clock edges
  initial begin
    errors = 0;
    run = 1'b0;
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    #1;
    check(rst_sync_n === 1'b0, "reset synchronizer output not low in reset");
    check(sync_out === SyncReset, "synchronizer not at its reset value");
    check(pipe_out === '0, "delay line not zero in reset");
    check(mul_sum === '0 && mul_carry === '0, "product not zero in reset");
    check(mul_signed_sum === '0 && mul_signed_carry === '0, "signed product not zero in reset");
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1 check(rst_sync_n === 1'b0, "reset released at the first edge");
    @(posedge clk_i);
    #1 check(rst_sync_n === 1'b1, "reset not released at the second edge");
    repeat (5) @(posedge clk_i);
    #3 rst_ni = 1'b0;
    #1 check(rst_sync_n === 1'b0, "reset assertion is not asynchronous");
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    run = 1'b1;
  end

  // Stimulus
  always @(negedge clk_i) begin
    mul_en = 2'($urandom());
    case ($urandom_range(
        0, 7
    ))
      0: mul_a = 32'h8000_0000;
      1: mul_a = 32'h7fff_ffff;
      2: mul_a = 32'hffff_ffff - $urandom_range(0, 3);
      3: mul_a = 32'($urandom_range(0, 3));
      default: mul_a = $urandom();
    endcase
    mul_b   = ($urandom_range(0, 3) == 0) ? 16'hffff : 16'($urandom());
    mul_c   = ($urandom_range(0, 3) == 0) ? 16'hffff : 16'($urandom());
    pipe_en = ($urandom_range(3) != 0);
    pipe_in = PipeWidth'($urandom());
    sync_in = SyncWidth'($urandom());
  end

  // Models and checks, reset with the design's asynchronous reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_partial = 0;
      mul_expect = 0;
      mul_signed_partial = 0;
      mul_signed_expect = 0;
      for (int unsigned stage = 0; stage < PipeStages; stage++) begin
        pipe_model[stage] = '0;
      end
      sync_model[0] = SyncReset;
      sync_model[1] = SyncReset;
    end else if (run) begin
      check(product_is(mul_sum, mul_carry, mul_expect), $sformatf(
            "product %h + %h, expected %h", mul_sum, mul_carry, mul_expect));
      check(
          product_is(mul_signed_sum, mul_signed_carry, mul_signed_expect), $sformatf(
          "signed product %h + %h, expected %h", mul_signed_sum, mul_signed_carry, mul_signed_expect
          ));
      check(pipe_out === pipe_model[PipeStages-1], "delay line output");
      check(pipe_wire_out === pipe_in, "zero-stage delay line is not a wire");
      check(sync_out === sync_model[1], "synchronizer output");
      check(rst_sync_n === 1'b1, "reset synchronizer output low");
    end
    if (rst_ni) begin
      if (mul_en[1]) begin
        mul_expect = mul_partial * longint'(mul_c);
        mul_signed_expect = mul_signed_partial * longint'(mul_c);
      end
      if (mul_en[0]) begin
        longint price;
        mul_partial = longint'(mul_a) * longint'(mul_b);
        price = longint'(signed'(mul_a));
        mul_signed_partial = ((price < 0) ? -price : price) * longint'(mul_b);
      end
      if (pipe_en) begin
        for (int unsigned stage = PipeStages - 1; stage > 0; stage--) begin
          pipe_model[stage] = pipe_model[stage-1];
        end
        pipe_model[0] = pipe_in;
      end
      sync_model[1] = sync_model[0];
      sync_model[0] = sync_in;
    end
  end

  // Single-port RAMs, flops and macro tilings
  for (genvar config_index = 0; config_index < RamConfigs; config_index++) begin : g_ram
    localparam int unsigned Depth = RamDepths[config_index];
    localparam int unsigned Width = RamWidths[config_index];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic req;
    logic we;
    logic [AddrWidth-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model_mem[Depth];
    bit written[Depth];
    logic expect_valid;
    logic [Width-1:0] expect_data;

    ptr_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    function automatic logic [Width-1:0] random_data();
      logic [Width-1:0] data;
      for (int unsigned word = 0; word < (Width + 31) / 32; word++) begin
        data = (data << 32) | Width'($urandom());
      end
      return data;
    endfunction

    initial begin
      ram_reads[config_index] = 0;
      expect_valid = 1'b0;
    end

    always @(negedge clk_i) begin
      req   = ($urandom_range(3) != 0);
      we    = ($urandom_range(1) == 0);
      addr  = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_data();
    end

    always @(posedge clk_i) begin
      if (expect_valid) begin
        ram_reads[config_index]++;
        if (rdata !== expect_data) begin
          errors++;
          $error("RAM %0d read %h, expected %h", config_index, rdata, expect_data);
        end
      end
      expect_valid = req && !we && written[addr];
      expect_data  = model_mem[addr];
      if (req && we) begin
        model_mem[addr] = wdata;
        written[addr]   = 1'b1;
      end
    end
  end

  // Result
  initial begin
    wait (run);
    repeat (Cycles) @(posedge clk_i);
    for (int unsigned index = 0; index < RamConfigs; index++) begin
      $display("RAM %0d: depth %0d width %0d, %0d reads checked", index, RamDepths[index],
               RamWidths[index], ram_reads[index]);
      if (ram_reads[index] < Cycles / 8) begin
        errors++;
        $error("RAM %0d checked too few reads", index);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */

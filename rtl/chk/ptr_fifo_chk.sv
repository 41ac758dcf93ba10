// Assertions for ptr_fifo
module ptr_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit RegisteredOutput = 1'b0,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input logic [     Width-1:0] push_data_i,
    input logic                  pop_valid_o,
    input logic                  pop_ready_i,
    input logic [     Width-1:0] pop_data_o,
    input logic [LevelWidth-1:0] level_o
);

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // Level bounds and accounting
  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_o) <= Depth);

  level_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> level_o == $past(
      level_o
  ) + LevelWidth'($past(
      push
  )) - LevelWidth'($past(
      pop
  )));

  // The RAM store never refuses a push below Depth
  push_ready_full_rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (32'(level_o) < Depth));

  pop_valid_has_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> level_o != '0);

  // Pop side holds its offer until taken or cleared
  pop_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o && !pop_ready_i && !clear_i |=> pop_valid_o);

  pop_data_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o && !pop_ready_i && !clear_i |=> $stable(
      pop_data_o
  ));

  // The head register offers an entry as early as the flop array does
  if (RegisteredOutput) begin : g_head
    head_filled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (level_o != '0));
  end

  // Clear
  clear_empties_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> level_o == '0 && !pop_valid_o);

  no_unknown_controls_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {push_ready_o, pop_valid_o, level_o}
  ));

  logic unused_push_data;
  assign unused_push_data = ^push_data_i;

endmodule

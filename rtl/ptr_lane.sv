// Static checks and notional of one lane
module ptr_lane
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  logic                         ing_lane_valid_s1_i,
  input  logic                         ing_lane_is_order_s1_i,
  input  logic [LaneWidth-1:0]         ing_lane_entry_s1_i,
  input  instr_rec_t                   ref_lane_instr_s2_i,

  input  logic                         csr_lane_reject_locked_i,
  input  tick_class_t [TickClassCount-1:0] csr_lane_tick_i,

  output lane_result_t                 lane_acct_result_s4_o
);

endmodule

// Account records and the select stage
module ptr_acct
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  beat_t                        ing_acct_beat_s1_i,
  input  update_t                      ing_acct_update_s1_i,
  input  beat_t                        top_acct_beat_s4_i,
  input  lane_result_t [LaneCount-1:0] lane_acct_result_s4_i,

  output verdict_t                     acct_dec_verdict_s6_o,
  output logic                         acct_ing_update_ready_o,
  output logic                         acct_init_done_o
);

endmodule

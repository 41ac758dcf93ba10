// Instrument table, one read per lane per cycle
module ptr_ref
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  beat_t                        ing_ref_beat_s1_i,
  input  update_t                      ing_ref_update_s1_i,

  output instr_rec_t [LaneCount-1:0]   ref_lane_instr_s2_o,
  output logic                         ref_ing_update_ready_o,
  output logic                         ref_init_done_o
);

endmodule

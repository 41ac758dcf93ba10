// Decision, egress buffer and reject notices
module ptr_dec
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  beat_t                        top_dec_beat_s6_i,
  input  verdict_t                     acct_dec_verdict_s6_i,

  output logic                         egr_tvalid_o,
  input  logic                         egr_tready_i,
  output logic [DataWidth-1:0]         egr_tdata_o,
  output logic [KeepWidth-1:0]         egr_tkeep_o,
  output logic                         egr_tlast_o,
  output logic                         egr_tuser_o,

  output logic                         ntc_tvalid_o,
  input  logic                         ntc_tready_i,
  output logic [NoticeWidth-1:0]       ntc_tdata_o,
  output logic [NoticeWidth/8-1:0]     ntc_tkeep_o,
  output logic                         ntc_tlast_o,

  output logic                         dec_ing_hold_o,
  output logic [StatCount-1:0]         dec_csr_stat_o
);

endmodule

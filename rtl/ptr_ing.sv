// Framer: checks, time stamp, lane unpacking and update markers
module ptr_ing
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  logic                         ing_tvalid_i,
  output logic                         ing_tready_o,
  input  logic [DataWidth-1:0]         ing_tdata_i,
  input  logic [KeepWidth-1:0]         ing_tkeep_i,
  input  logic                         ing_tlast_i,

  input  logic [TimeWidth-1:0]         tod_ns_i,
  input  logic                         top_ing_init_done_i,
  input  logic                         top_ing_hold_i,

  input  logic [SessionCount-1:0]      csr_ing_session_enable_i,
  input  logic [SessionCount-1:0]      csr_ing_seq_resync_i,
  input  logic                         csr_ing_update_valid_i,
  input  update_t                      csr_ing_update_i,
  output logic                         ing_csr_update_pop_o,
  input  logic                         ref_ing_update_ready_i,
  input  logic                         acct_ing_update_ready_i,

  input  logic                         kill_ing_inject_valid_i,
  input  logic [7:0]                   kill_ing_inject_session_i,
  input  logic [15:0]                  kill_ing_inject_account_i,
  output logic                         ing_kill_inject_ready_o,
  input  logic                         kill_ing_abort_i,
  output logic                         ing_kill_open_o,

  output beat_t                        ing_beat_s1_o,
  output update_t                      ing_update_s1_o,
  output logic                         ing_stat_frame_error_o,
  output logic                         ing_stat_stall_o
);

endmodule

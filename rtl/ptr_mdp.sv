// Market-data reference prices
module ptr_mdp
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned           AgeUnitLog2 = MdAgeUnitLog2,
    parameter logic [MdAgeWidth-1:0] AgeLimit    = MdAgeLimit
) (
    input logic clk_i,
    input logic rst_ni,

    // Market-data records
    input  logic                   md_tvalid_i,
    output logic                   md_tready_o,
    input  logic [MdDataWidth-1:0] md_tdata_i,

    // Lane reads and queued updates, with the beat in its ingest cycle
    input beat_t   ing_mdp_beat_s1_i,
    input update_t ing_mdp_update_s1_i,

    // Words and age terms for the beat in its lookup cycle
    output md_word_t [ LaneCount-1:0] mdp_lane_word_s2_o,
    output logic     [MdAgeWidth-1:0] mdp_lane_now_s2_o,
    output logic                      mdp_lane_saturated_s2_o,
    output logic     [MdAgeWidth-1:0] mdp_lane_max_age_s2_o,

    // Peek
    input  logic            csr_mdp_peek_valid_i,
    input  logic [    31:0] csr_mdp_peek_instrument_i,
    output logic            mdp_csr_peek_done_o,
    output md_peek_result_t mdp_csr_peek_o,

    // Counter steps: records taken, records dropped, clears applied
    output logic mdp_aud_record_o,
    output logic mdp_aud_drop_o,
    output logic mdp_aud_clear_o,

    output logic mdp_init_done_o
);

endmodule

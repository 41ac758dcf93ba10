// Assertions for the market-data reference-price table
module ptr_mdp_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter logic [MdAgeWidth-1:0] AgeLimit = MdAgeLimit,
    localparam int unsigned AddrWidth = InstrumentWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  md_tready_o,
    input logic                  clear_s1,
    input logic                  rec_valid_q,
    input logic                  rec_take,
    input logic                  sweep_next,
    input logic                  wr_all_q,
    input logic                  wr_one_q,
    input logic [ AddrWidth-1:0] wr_addr_q,
    input logic                  init_done_q,
    input logic [MdAgeWidth-1:0] age_q,

    input logic                                     lane0_read,
    input logic     [ LaneCount-1:0]                port_read,
    input logic     [ LaneCount-1:0][AddrWidth-1:0] port_addr,
    input logic     [ LaneCount-1:0]                fwd_q,
    input md_word_t [ LaneCount-1:0]                mdp_lane_word_s2_o,
    input logic     [MdAgeWidth-1:0]                mdp_lane_now_s2_o,
    input logic                                     mdp_lane_saturated_s2_o,

    input logic            csr_mdp_peek_valid_i,
    input logic            peek_pend_q,
    input logic            peek_go,
    input logic            peek_read_q,
    input logic            mdp_csr_peek_done_o,
    input md_peek_result_t mdp_csr_peek_o,

    input logic mdp_aud_record_o,
    input logic mdp_aud_drop_o,
    input logic mdp_aud_clear_o
);

  localparam int unsigned RowWidth = MdRowWidth;

  // Control outputs known out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        md_tready_o,
        init_done_q,
        mdp_csr_peek_done_o,
        mdp_aud_record_o,
        mdp_aud_drop_o,
        mdp_aud_clear_o
      }
  ))
  else $error("market-data control output unknown");

  // Ready is low exactly while the table is swept, and only a clear starts a sweep
  assert property (@(posedge clk_i) disable iff (!rst_ni) md_tready_o == !wr_all_q)
  else $error("market-data ready not the inverse of the sweep");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_all_q && !clear_s1 |=> !wr_all_q)
  else $error("sweep started without a clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_s1 |=> wr_all_q && wr_addr_q == '0)
  else $error("clear did not restart the sweep at row 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_all_q && !clear_s1 && wr_addr_q[RowWidth-1:0] != '1 |=>
      wr_all_q && wr_addr_q == $past(
      wr_addr_q
  ) + AddrWidth'(1))
  else $error("sweep skipped a row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_all_q && wr_one_q))
  else $error("record write during a sweep");

  // Host clears come only after the reset sweep, and init done never falls
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_s1 |-> init_done_q)
  else $error("host clear before the reset sweep ended");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("init done fell");

  // Records: none is accepted during a sweep but the one at its first edge, and a taken record
  // outside a sweep is written at the next edge
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_q |-> !wr_all_q || $past(
      clear_s1
  ))
  else $error("record accepted during a sweep");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_take && !sweep_next |=> wr_one_q)
  else $error("taken record not written");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdp_aud_record_o |-> !mdp_aud_drop_o && rec_valid_q)
  else $error("record both taken and dropped");

  // Age counter: stays at most the limit, and moves by one step at most except at a clear
  // (a counter of the full width cannot pass its maximum)
  if (AgeLimit != '1) begin : g_limit
    assert property (@(posedge clk_i) disable iff (!rst_ni) age_q <= AgeLimit)
    else $error("age counter past its limit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_s1 |=> age_q == $past(
      age_q
  ) || age_q == $past(
      age_q
  ) + MdAgeWidth'(1))
  else $error("age counter jumped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdp_lane_saturated_s2_o == (mdp_lane_now_s2_o == AgeLimit))
  else $error("saturated flag disagrees with the counter");

  // Reads. A read that meets a write of its word at the same edge never takes the register
  // file's data, a read during a sweep sees the word invalid, and a word read is known and
  // never stamped later than the counter.
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    logic meets_write;

    assign meets_write = wr_one_q && wr_addr_q == port_addr[lane]
        || wr_all_q && wr_addr_q[RowWidth-1:0] == port_addr[lane][RowWidth-1:0];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_read[lane] && meets_write |=> fwd_q[lane])
    else $error("lane %0d read met a write without forwarding", lane);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_read[lane] && (clear_s1 || wr_all_q) |=> !mdp_lane_word_s2_o[lane].valid)
    else $error("lane %0d read valid data in a sweep", lane);

    assert property (@(posedge clk_i) disable iff (!rst_ni) port_read[lane] |=> !$isunknown(
        mdp_lane_word_s2_o[lane]
    ))
    else $error("lane %0d word unknown", lane);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_read[lane] |=> !mdp_lane_word_s2_o[lane].valid
        || mdp_lane_word_s2_o[lane].stamp <= mdp_lane_now_s2_o)
    else $error("lane %0d word stamped after the counter", lane);
  end

  // Peek: a start comes only when none is open, the read takes a cycle in which lane 0 reads
  // nothing, and the result of an invalid word reads zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_mdp_peek_valid_i |-> !peek_pend_q && !peek_read_q && !mdp_csr_peek_done_o)
  else $error("peek started while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni) peek_go |-> !lane0_read)
  else $error("peek read in a cycle of a lane 0 read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peek_go |=> peek_read_q ##1 mdp_csr_peek_done_o ##1 !mdp_csr_peek_done_o)
  else $error("peek done not two cycles after its read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdp_csr_peek_done_o && !mdp_csr_peek_o.valid |->
      mdp_csr_peek_o.price == '0 && mdp_csr_peek_o.age == '0)
  else $error("invalid peek result with a price or an age");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mdp_csr_peek_done_o |-> !$isunknown(
      mdp_csr_peek_o
  ))
  else $error("peek result unknown");

endmodule

bind ptr_mdp ptr_mdp_chk #(
    .AgeLimit(AgeLimit)
) u_mdp_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .md_tready_o            (md_tready_o),
    .clear_s1               (clear_s1),
    .rec_valid_q            (rec_valid_q),
    .rec_take               (rec_take),
    .sweep_next             (sweep_next),
    .wr_all_q               (wr_all_q),
    .wr_one_q               (wr_one_q),
    .wr_addr_q              (wr_addr_q),
    .init_done_q            (init_done_q),
    .age_q                  (age_q),
    .lane0_read             (lane_read[0]),
    .port_read              (port_read),
    .port_addr              (port_addr),
    .fwd_q                  (fwd_q),
    .mdp_lane_word_s2_o     (mdp_lane_word_s2_o),
    .mdp_lane_now_s2_o      (mdp_lane_now_s2_o),
    .mdp_lane_saturated_s2_o(mdp_lane_saturated_s2_o),
    .csr_mdp_peek_valid_i   (csr_mdp_peek_valid_i),
    .peek_pend_q            (peek_pend_q),
    .peek_go                (peek_go),
    .peek_read_q            (peek_read_q),
    .mdp_csr_peek_done_o    (mdp_csr_peek_done_o),
    .mdp_csr_peek_o         (mdp_csr_peek_o),
    .mdp_aud_record_o       (mdp_aud_record_o),
    .mdp_aud_drop_o         (mdp_aud_drop_o),
    .mdp_aud_clear_o        (mdp_aud_clear_o)
);

// Assertions for the register file and the update queue
module ptr_csr_chk
  import ptr_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            csr_awvalid_i,
    input logic                            csr_awready_o,
    input logic                            csr_wvalid_i,
    input logic                            csr_wready_o,
    input logic                            csr_bvalid_o,
    input logic                            csr_bready_i,
    input logic         [             1:0] csr_bresp_o,
    input logic                            csr_arvalid_i,
    input logic                            csr_arready_o,
    input logic                            csr_rvalid_o,
    input logic                            csr_rready_i,
    input logic         [CsrDataWidth-1:0] csr_rdata_o,
    input logic         [             1:0] csr_rresp_o,
    input logic                            top_csr_init_done_i,
    input logic                            csr_ing_update_valid_o,
    input update_kind_e                    csr_ing_update_kind,
    input logic                            ing_csr_update_pop_i,
    input logic         [             3:0] level_q,
    input logic                            commit_fire,
    input update_kind_e                    commit_kind,
    input logic                            peek_start,
    input logic                            peek_busy_q,
    input logic                            csr_slot_peek_valid_o,
    input logic                            kill_refused_fire,
    input logic                            csr_kill_command_valid_o,
    input logic         [CsrDataWidth-1:0] kills_refused_q,
    input logic                            limits_refused_fire,
    input logic         [CsrDataWidth-1:0] limits_refused_q,
    input logic                            md_peek_start,
    input logic                            md_peek_busy,
    input logic                            csr_mdp_peek_valid_o,
    input logic         [CsrDataWidth-1:0] csr_mdp_peek_instrument_o,
    input logic                            mdp_csr_peek_done_i
);

  // Readies in reset
  assert property (@(posedge clk_i) !rst_ni |-> !csr_awready_o && !csr_wready_o && !csr_arready_o)
  else $error("ready high in reset");

  // Write channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (csr_awready_o || csr_wready_o) |-> !csr_bvalid_o)
  else $error("write ready with a response pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_awvalid_i && csr_awready_o && csr_wvalid_i && csr_wready_o |=> csr_bvalid_o)
  else $error("write not answered");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_bvalid_o && !csr_bready_i |=> csr_bvalid_o && $stable(
      csr_bresp_o
  ))
  else $error("write response dropped before its handshake");

  // Read channel
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_arready_o |-> !csr_rvalid_o)
  else $error("read taken with a response pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_rvalid_o && !csr_rready_i |=>
      csr_rvalid_o && $stable(
      csr_rdata_o
  ) && $stable(
      csr_rresp_o
  ))
  else $error("read response changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_arvalid_i && csr_arready_o |=> csr_rvalid_o)
  else $error("read not answered");

  // Update queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_q) <= UpdateQueueDepth)
  else $error("update queue over its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire && !ing_csr_update_pop_i |=> level_q == $past(
      level_q
  ) + 1)
  else $error("commit not counted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_ing_update_valid_o |-> top_csr_init_done_i && csr_ing_update_kind != UpdNone)
  else $error("update presented before init or without a kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire |-> commit_kind inside {UpdInstrument, UpdAccount, UpdThrottle, UpdMdMaxAge,
                                          UpdMdClear})
  else $error("commit of kind 0, 6 or 7 queued");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_csr_update_pop_i |-> csr_ing_update_valid_o)
  else $error("update popped while none is presented");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_ing_update_valid_o && !ing_csr_update_pop_i |=> csr_ing_update_valid_o)
  else $error("presented update withdrawn");

  // Refused kills answer SLVERR, are counted and reach no kill state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_refused_fire |=> csr_bvalid_o && csr_bresp_o == AxiRespSlverr && !csr_kill_command_valid_o
      && kills_refused_q == $past(
      kills_refused_q
  ) + 1)
  else $error("refused kill write not answered or counted as specified");

  // Refused limits answer SLVERR, are counted and queue nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni) limits_refused_fire |-> !commit_fire)
  else $error("account commit with a limit of 2^31 or more queued");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      limits_refused_fire |=> csr_bvalid_o && csr_bresp_o == AxiRespSlverr
      && limits_refused_q == $past(
      limits_refused_q
  ) + 1)
  else $error("refused account commit not answered or counted as specified");

  // Peeks, one request per start and none while busy
  assert property (@(posedge clk_i) disable iff (!rst_ni) peek_start |-> !peek_busy_q)
  else $error("peek started while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peek_start |=> csr_slot_peek_valid_o && peek_busy_q)
  else $error("peek start without its request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_slot_peek_valid_o |-> $past(
      peek_start
  ))
  else $error("peek request without a start");

  // Market-data peek: one request pulse per start, none while busy, and the instrument held
  // until the answer, which comes at the fourth edge after the start at the earliest
  assert property (@(posedge clk_i) disable iff (!rst_ni) md_peek_start |-> !md_peek_busy)
  else $error("market-data peek started while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      md_peek_start |=> csr_mdp_peek_valid_o && md_peek_busy)
  else $error("market-data peek start without its request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_mdp_peek_valid_o |-> $past(
      md_peek_start
  ))
  else $error("market-data peek request without a start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_mdp_peek_valid_o |=> !csr_mdp_peek_valid_o)
  else $error("market-data peek request longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) md_peek_busy && $past(
      md_peek_busy
  ) |-> $stable(
      csr_mdp_peek_instrument_o
  ))
  else $error("market-data peek instrument changed while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mdp_csr_peek_done_i |-> md_peek_busy)
  else $error("market-data peek answered while not busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      md_peek_start |=> !mdp_csr_peek_done_i [* 3])
  else $error("market-data peek answered before the fourth edge after its start");

endmodule

bind ptr_csr ptr_csr_chk u_csr_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .csr_awvalid_i            (csr_awvalid_i),
    .csr_awready_o            (csr_awready_o),
    .csr_wvalid_i             (csr_wvalid_i),
    .csr_wready_o             (csr_wready_o),
    .csr_bvalid_o             (csr_bvalid_o),
    .csr_bready_i             (csr_bready_i),
    .csr_bresp_o              (csr_bresp_o),
    .csr_arvalid_i            (csr_arvalid_i),
    .csr_arready_o            (csr_arready_o),
    .csr_rvalid_o             (csr_rvalid_o),
    .csr_rready_i             (csr_rready_i),
    .csr_rdata_o              (csr_rdata_o),
    .csr_rresp_o              (csr_rresp_o),
    .top_csr_init_done_i      (top_csr_init_done_i),
    .csr_ing_update_valid_o   (csr_ing_update_valid_o),
    .csr_ing_update_kind      (csr_ing_update_o.kind),
    .ing_csr_update_pop_i     (ing_csr_update_pop_i),
    .level_q                  (queue_level),
    .commit_fire              (commit_fire),
    .commit_kind              (commit_kind),
    .peek_start               (peek_start),
    .peek_busy_q              (peek_busy),
    .csr_slot_peek_valid_o    (csr_slot_peek_valid_o),
    .kill_refused_fire        (kill_refused_fire),
    .csr_kill_command_valid_o (csr_kill_command_valid_o),
    .kills_refused_q          (kills_refused_q),
    .limits_refused_fire      (limits_refused_fire),
    .limits_refused_q         (limits_refused_q),
    .md_peek_start            (md_peek_start),
    .md_peek_busy             (md_peek_busy),
    .csr_mdp_peek_valid_o     (csr_mdp_peek_valid_o),
    .csr_mdp_peek_instrument_o(csr_mdp_peek_instrument_o),
    .mdp_csr_peek_done_i      (mdp_csr_peek_done_i)
);

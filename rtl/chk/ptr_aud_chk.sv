// Assertions for the audit writer
module ptr_aud_chk
  import ptr_pkg::*;
#(
    parameter int unsigned ResponseDepth = 16,
    parameter int unsigned RecordDepth   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               aud_awvalid_o,
    input logic                               aud_awready_i,
    input logic [         AuditAddrWidth-1:0] aud_awaddr_o,
    input logic [                        7:0] aud_awlen_o,
    input logic                               aud_wvalid_o,
    input logic                               aud_wready_i,
    input logic [         AuditDataWidth-1:0] aud_wdata_o,
    input logic                               aud_wlast_o,
    input logic [           CsrDataWidth-1:0] aud_csr_head_o,
    input logic [           CsrDataWidth-1:0] aud_csr_drops_o,
    input logic [           CsrDataWidth-1:0] csr_aud_size_i,
    input logic                               csr_aud_size_write_i,
    input logic                               ring_valid,
    input logic                               start,
    input logic                               start_send,
    input logic                               start_drop,
    input logic                               leave,
    input logic                               active_q,
    input logic                               halted_q,
    input logic                               restart,
    input logic                               response_pop,
    input logic                               response_valid,
    input logic                               response_ready,
    input logic                               address_push,
    input logic                               waiting_push,
    input logic                               waiting_ready,
    input logic [  $clog2(RecordDepth+1)-1:0] record_level,
    input logic [$clog2(ResponseDepth+1)-1:0] outstanding_q,
    input logic [$clog2(ResponseDepth+2)-1:0] response_level,

    input logic [StatStepWidth-1:0]                    dec_aud_rejected_i,
    input logic [  MdStatCount-1:0][StatStepWidth-1:0] mdp_aud_stat_i,
    input logic [  MdStatCount-1:0][ CsrDataWidth-1:0] aud_csr_md_stat_o
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = AuditDataWidth / 8;

  // Address and data hold until taken
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aud_awvalid_o && !aud_awready_i |=> aud_awvalid_o && $stable(
      aud_awaddr_o
  ) && $stable(
      aud_awlen_o
  ));

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aud_wvalid_o && !aud_wready_i |=> aud_wvalid_o && $stable(
      aud_wdata_o
  ) && $stable(
      aud_wlast_o
  ));

  // Bursts are 16-byte aligned and stay inside a 4 KiB page
  aw_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aud_awvalid_o |-> aud_awaddr_o[3:0] == '0
      && 32'(aud_awaddr_o[11:0]) + (32'(aud_awlen_o) + 1) * BeatBytes <= PageBytes);

  // Data beats match the burst lengths, counted on both channels
  int unsigned beats_promised;
  int unsigned beats_sent;
  int unsigned bursts_closed;
  int unsigned bursts_opened;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_promised <= 0;
      beats_sent <= 0;
      bursts_closed <= 0;
      bursts_opened <= 0;
    end else begin
      if (aud_awvalid_o && aud_awready_i) begin
        beats_promised <= beats_promised + 32'(aud_awlen_o) + 1;
        bursts_opened  <= bursts_opened + 1;
      end
      if (aud_wvalid_o && aud_wready_i) begin
        beats_sent <= beats_sent + 1;
        bursts_closed <= bursts_closed + 32'(aud_wlast_o);
      end
    end
  end

  // Each burst's address is queued with its first beat, and at most 16 bursts are queued or
  // wait for responses, so neither channel gets more than that ahead
  channels_close_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_sent <= beats_promised + 4 * ResponseDepth
      && beats_promised <= beats_sent + 4 * ResponseDepth
      && bursts_closed <= bursts_opened + ResponseDepth
      && bursts_opened <= bursts_closed + ResponseDepth);

  // The head stays inside a valid ring
  head_in_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_valid && !$past(
      csr_aud_size_write_i
  ) && $stable(
      csr_aud_size_i
  ) |-> aud_csr_head_o < csr_aud_size_i);

  // Drops only grow, and a record is either written or dropped at the head of the FIFO
  drops_grow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> aud_csr_drops_o - $past(
      aud_csr_drops_o
  ) <= 3);

  send_or_drop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start == (start_send || start_drop) && !(start_send && start_drop));

  // One record at a time, never started in the cycle after a size write
  start_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> (!active_q || leave) && !csr_aud_size_write_i);

  // The FIFO, the record being written included, holds at most its depth
  record_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(record_level) <= RecordDepth);

  // At most 16 bursts wait for responses, and every one of them is queued
  outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) <= ResponseDepth && 32'(response_level) <= ResponseDepth
      && 32'(outstanding_q) <= 32'(response_level));

  // The queues never refuse a push
  queues_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!waiting_push || waiting_ready) && (!address_push || response_ready));

  response_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_pop |-> response_valid);

  // A restart waits for every response
  restart_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart |-> halted_q && outstanding_q <= 1);

  // Market-data steps. One record a cycle, taken or dropped, at most one clear, and a REFERENCE
  // entry is always one of the rejected entries of its cycle. A one-bit step needs no bound.
  md_record_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(mdp_aud_stat_i[MdStatRecords]) + 32'(mdp_aud_stat_i[MdStatDrops]) <= 1);

  if (StatStepWidth > 1) begin : g_wide_step
    md_clear_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mdp_aud_stat_i[MdStatClears]) <= 1);
  end

  md_reference_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdp_aud_stat_i[MdStatReference] <= dec_aud_rejected_i);

  // Each market-data counter moves by its step at the edge that ends the step's cycle. The
  // antecedent samples the reset, because the edge that releases it still finds the flops held.
  for (genvar index = 0; index < MdStatCount; index++) begin : g_md_stat
    md_stat_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni |=> aud_csr_md_stat_o[index] == $past(
        aud_csr_md_stat_o[index] + CsrDataWidth'(mdp_aud_stat_i[index])
    ));
  end

endmodule

bind ptr_aud ptr_aud_chk #(
    .ResponseDepth(ResponseDepth),
    .RecordDepth  (AuditRecordDepth)
) u_ptr_aud_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .aud_awvalid_o       (aud_awvalid_o),
    .aud_awready_i       (aud_awready_i),
    .aud_awaddr_o        (aud_awaddr_o),
    .aud_awlen_o         (aud_awlen_o),
    .aud_wvalid_o        (aud_wvalid_o),
    .aud_wready_i        (aud_wready_i),
    .aud_wdata_o         (aud_wdata_o),
    .aud_wlast_o         (aud_wlast_o),
    .aud_csr_head_o      (aud_csr_head_o),
    .aud_csr_drops_o     (aud_csr_drops_o),
    .csr_aud_size_i      (csr_aud_size_i),
    .csr_aud_size_write_i(csr_aud_size_write_i),
    .ring_valid          (ring_valid),
    .start               (start),
    .start_send          (start_send),
    .start_drop          (start_drop),
    .leave               (leave),
    .active_q            (active_q),
    .halted_q            (halted_q),
    .restart             (restart),
    .response_pop        (response_pop),
    .response_valid      (response_valid),
    .response_ready      (response_ready),
    .address_push        (address_push),
    .waiting_push        (waiting_push),
    .waiting_ready       (waiting_ready),
    .record_level        (record_level),
    .outstanding_q       (outstanding_q),
    .response_level      (response_level),
    .dec_aud_rejected_i  (dec_aud_stat_i[ptr_pkg::StatEntryReject]),
    .mdp_aud_stat_i      (mdp_aud_stat_i),
    .aud_csr_md_stat_o   (aud_csr_md_stat_o)
);

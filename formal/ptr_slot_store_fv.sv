// Proof harness for the slot table copies and their write pool
module ptr_slot_store_fv
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    // The store takes one or two undo rows of restores per cycle; the unused
    // upper ports are left off by the connection
    parameter int unsigned RestoreCount = 2 * LaneCount
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [   LaneCount-1:0]                   read_valid_s1_i,
    input logic [   LaneCount-1:0][SlotSetWidth-1:0] read_set_s1_i,
    input logic                                      report_read_valid_i,
    input logic [SlotSetWidth-1:0]                   report_read_set_i,

    input slot_write_t [   LaneCount-1:0] write_i,
    input slot_write_t                    report_write_i,
    input slot_write_t [RestoreCount-1:0] restore_i
);

  logic store_hold;
  logic store_low;
  logic store_init_done;

  ptr_slot_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_s1_i    (read_valid_s1_i),
      .read_set_s1_i      (read_set_s1_i),
      .read_data_s2_o     (),
      .report_read_valid_i(report_read_valid_i),
      .report_read_set_i  (report_read_set_i),
      .report_read_data_o (),
      .write_i            (write_i),
      .report_write_i     (report_write_i),
      .restore_i          (restore_i),
      .store_hold_o       (store_hold),
      .store_low_o        (store_low),
      .store_init_done_o  (store_init_done)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // The ingress registers the hold, so a lane reads two cycles after a cycle
  // with the hold low
  logic [1:0] hold_q;
  logic       low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      low_q  <= 1'b0;
    end else begin
      hold_q <= {hold_q[0], store_hold};
      low_q  <= store_low;
    end
  end

  // The report path reads and writes at most once in two cycles
  logic report_read_q;
  logic report_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_read_q  <= 1'b0;
      report_write_q <= 1'b0;
    end else begin
      report_read_q  <= report_read_valid_i;
      report_write_q <= report_write_i.valid;
    end
  end

  // Promises of the slot pipeline, as the store's own checker asserts them.
  // We leave out the reservation of each lane write by a read five cycles
  // before: it only bounds the pool, which the writes within the depth cannot
  // fill, and keeping it would allow no lane write before the last step.
  always_comb begin
    if (!store_init_done) begin
      assume (!report_write_i.valid);
    end
    if (report_read_q) begin
      assume (!report_read_valid_i);
    end
    if (report_write_q) begin
      assume (!report_write_i.valid);
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (hold_q[1]) begin
        assume (!read_valid_s1_i[lane]);
      end
      if (!store_init_done) begin
        assume (!write_i[lane].valid);
      end
      for (int unsigned other = lane + 1; other < LaneCount; other++) begin
        if (write_i[lane].valid && write_i[other].valid) begin
          assume ({write_i[lane].set, write_i[lane].way}
              != {write_i[other].set, write_i[other].way});
        end
      end
    end
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      if (restore_i[restore].valid) begin
        assume (store_init_done && low_q);
        assume (restore_i[restore].parts.quote && !restore_i[restore].parts.holding);
      end
    end
  end

`ifdef NARROW
  // Records moved through the pool are compared whole, but their values do
  // not steer it. We let a few bits of each part vary and hold the rest at
  // zero, which keeps the solver to the data paths that matter.
  function automatic logic narrow_record(input slot_record_t record);
    slot_record_t free_bits;
    free_bits = '0;
    free_bits.valid = 1'b1;
    free_bits.account = '1;
    free_bits.instrument[0] = 1'b1;
    free_bits.quote.live_bid[1:0] = '1;
    free_bits.quote.version[0] = 1'b1;
    free_bits.holding.position[1:0] = '1;
    return (record & ~free_bits) == '0;
  endfunction

  always_comb begin
    assume (narrow_record(report_write_i.record));
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      assume (narrow_record(write_i[lane].record));
    end
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      assume (narrow_record(restore_i[restore].record));
    end
  end
`endif

endmodule

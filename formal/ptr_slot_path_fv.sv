// Proof harness for the slot path from the lane reads to the write stage
module ptr_slot_path_fv
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat at ingest and the lanes that read their copy
    input logic                      beat_valid_s1_i,
    input logic                      beat_order_s1_i,
    input logic      [LaneCount-1:0] read_s1_i,
    input slot_key_t [LaneCount-1:0] key_s1_i,

    // Way choice and entry data, which the lookup and the lanes would give
    input logic            [LaneCount-1:0][   SlotWayWidth-1:0] way_s2_i,
    input logic            [LaneCount-1:0]                      slot_ok_s2_i,
    input quantity_entry_t [LaneCount-1:0]                      quantity_s2_i,
    input entry_quote_t    [LaneCount-1:0]                      entry_quote_s2_i,
    input logic            [LaneCount-1:0][MultiplierWidth-1:0] multiplier_s2_i,
    input ord_replace_t    [LaneCount-1:0]                      replace_s3_i,
    input logic            [LaneCount-1:0][  NotionalWidth-1:0] notional_s4_i,

    // Loop decisions and take-back squash
    input logic [LaneCount-1:0] decision_s6_i,
    input logic                 squash_s6_i,

    // Report path and restores
    input logic                                report_read_valid_i,
    input logic             [SlotSetWidth-1:0] report_read_set_i,
    input slot_write_t                         report_pending_i,
    input slot_write_t                         report_write_i,
    input logic             [ 2*LaneCount-1:0] restore_valid_i,
    input slot_undo_entry_t [ 2*LaneCount-1:0] restore_entry_i
);

  localparam int unsigned RestoreCount = 2 * LaneCount;
  localparam int unsigned SetCount = SlotCount / SlotWayCount;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Table copies
  logic                                                 store_hold;
  logic                                                 store_low;
  logic                                                 store_init_done;
  logic            [   LaneCount-1:0]                   read_valid_s1;
  logic            [   LaneCount-1:0][SlotSetWidth-1:0] read_set_s1;
  slot_lane_view_t [   LaneCount-1:0][SlotWayCount-1:0] read_view_s2;
  slot_write_t     [   LaneCount-1:0]                   lane_write;
  slot_write_t     [RestoreCount-1:0]                   restore_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_valid_s1[lane] = read_s1_i[lane];
      read_set_s1[lane]   = slot_set(key_s1_i[lane]);
    end
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      restore_write[restore] = '0;
      restore_write[restore].valid = restore_valid_i[restore];
      restore_write[restore].parts = '{quote: 1'b1, holding: 1'b0};
      restore_write[restore].set = restore_entry_i[restore].id.set;
      restore_write[restore].way = restore_entry_i[restore].id.way;
      restore_write[restore].record.valid = restore_entry_i[restore].valid;
      restore_write[restore].record.account = restore_entry_i[restore].account;
      restore_write[restore].record.instrument = restore_entry_i[restore].instrument;
      restore_write[restore].record.quote = restore_entry_i[restore].quote;
    end
  end

  ptr_slot_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_s1_i    (read_valid_s1),
      .read_set_s1_i      (read_set_s1),
      .read_data_s2_o     (read_view_s2),
      .report_read_valid_i(report_read_valid_i),
      .report_read_set_i  (report_read_set_i),
      .report_read_data_o (),
      .write_i            (lane_write),
      .report_write_i     (report_write_i),
      .restore_i          (restore_write),
      .store_hold_o       (store_hold),
      .store_low_o        (store_low),
      .store_init_done_o  (store_init_done)
  );

  // Lookup, cycle 2, with the way given
  logic                         valid_s2;
  logic                         order_s2;
  logic         [LaneCount-1:0] read_s2;
  slot_key_t    [LaneCount-1:0] key_s2;
  slot_lookup_t [LaneCount-1:0] lookup_s2;
  slot_lookup_t [LaneCount-1:0] lookup_s3;
  slot_record_t [LaneCount-1:0][SlotWayCount-1:0] row_record_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      read_s2  <= '0;
    end else begin
      valid_s2 <= beat_valid_s1_i;
      read_s2  <= read_s1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    order_s2  <= beat_order_s1_i;
    key_s2    <= key_s1_i;
    lookup_s3 <= lookup_s2;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        slot_lane_view_t view;
        view = read_view_s2[lane][way];
        row_record_s2[lane][way].valid = view.valid;
        row_record_s2[lane][way].account = view.account;
        row_record_s2[lane][way].instrument = view.instrument;
        row_record_s2[lane][way].quote = view.quote;
        row_record_s2[lane][way].holding = view.holding;
      end
      lookup_s2[lane] = '{
          judge: slot_ok_s2_i[lane],
          need: 1'b0,
          claim: slot_ok_s2_i[lane],
          slot_ok: slot_ok_s2_i[lane],
          capacity: 1'b0,
          key: key_s2[lane],
          id: '{set: slot_set(key_s2[lane]), way: way_s2_i[lane]},
          quantity: quantity_s2_i[lane]
      };
    end
  end

  // Resolve, cycle 3
  logic                             valid_s4;
  lane_write_t [     LaneCount-1:0] write_info_s4;
  slot_write_t [SlotWriteCount-1:0] write_now;
  slot_write_t [SlotWriteCount-1:0] write_prev1;

  ptr_slot_resolve u_resolve (
      .clk_i                              (clk_i),
      .rst_ni                             (rst_ni),
      .slot_resolve_valid_s2_i            (valid_s2),
      .slot_resolve_context_s2_i          ('0),
      .slot_resolve_long_limit_s2_i       ('0),
      .slot_resolve_short_limit_s2_i      ('0),
      .slot_resolve_order_s2_i            ({LaneCount{order_s2}}),
      .slot_resolve_row_s2_i              (row_record_s2),
      .slot_resolve_quote_s2_i            (entry_quote_s2_i),
      .slot_resolve_multiplier_s2_i       (multiplier_s2_i),
      .lookup_resolve_result_s3_i         (lookup_s3),
      .ord_resolve_replace_s3_i           (replace_s3_i),
      .write_resolve_prev1_i              (write_prev1),
      .write_resolve_now_i                (write_now),
      .resolve_slot_valid_s4_o            (valid_s4),
      .resolve_slot_context_s4_o          (),
      .resolve_slot_judge_s4_o            (),
      .resolve_slot_capacity_s4_o         (),
      .resolve_slot_write_info_s4_o       (write_info_s4),
      .resolve_slot_relation_s4_o         (),
      .resolve_slot_quantity_reason_s4_o  (),
      .resolve_slot_replaced_notional_s4_o()
  );

  // Write stage, cycle 6
  slot_undo_entry_t [LaneCount-1:0] undo_entry_s6;
  loop_verdict_t                    loop_verdict_s6;

  always_comb begin
    loop_verdict_s6 = '0;
    loop_verdict_s6.entry_write = decision_s6_i;
  end

  ptr_slot_write u_write (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .slot_write_valid_s4_i      (valid_s4),
      .slot_write_info_s4_i       (write_info_s4),
      .slot_write_notional_s4_i   (notional_s4_i),
      .loop_write_decision_s6_i   (decision_s6_i),
      .return_write_squash_s6_i   (squash_s6_i),
      .report_write_pending_i     (report_pending_i),
      .report_write_write_i       (report_write_i),
      .write_slot_lane_write_o    (lane_write),
      .write_slot_lane_holding_o  (),
      .write_slot_change_s5_o     (),
      .write_slot_now_o           (write_now),
      .write_slot_prev1_o         (write_prev1),
      .write_slot_valid_s6_o      (),
      .write_slot_order_s6_o      (),
      .write_slot_undo_append_s6_o(),
      .write_slot_undo_entry_s6_o (undo_entry_s6),
      .write_slot_touch_o         (),
      .write_slot_touch_id_o      ()
  );

  ptr_slot_path_chk u_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .store_init_done(store_init_done),
      .valid_s4       (valid_s4),
      .write_info_s4  (write_info_s4),
      .notional_s4    (notional_s4_i),
      .loop_verdict_s6(loop_verdict_s6),
      .squash_s6      (squash_s6_i),
      .lane_write     (lane_write),
      .report_write   (report_write_i),
      .report_pending (report_pending_i),
      .restore_write  (restore_write),
      .undo_entry_s6  (undo_entry_s6)
  );

  // Keys of every slot as the writes leave them, for the report and restore
  // promises below
  typedef struct packed {
    logic valid;
    slot_key_t key;
  } slot_tag_key_t;

  slot_tag_key_t [SetCount-1:0][SlotWayCount-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned set = 0; set < SetCount; set++) begin
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        slot_record_t record;
        record = '0;
        record.valid = tag_q[set][way].valid;
        record.account = tag_q[set][way].key.account;
        record.instrument = tag_q[set][way].key.instrument;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          record = slot_write_over(record, '{set: SlotSetWidth'(set), way: SlotWayWidth'(way)},
                                   lane_write[lane]);
        end
        record = slot_write_over(record, '{set: SlotSetWidth'(set), way: SlotWayWidth'(way)},
                                 report_write_i);
        for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
          record = slot_write_over(record, '{set: SlotSetWidth'(set), way: SlotWayWidth'(way)},
                                   restore_write[restore]);
        end
        tag_q[set][way] <= store_init_done ?
        '{valid: record.valid, key: '{account: record.account, instrument: record.instrument}}
        : '0;
      end
    end
  end

  // Slots chosen by the beats from lookup to the write stage, and the beats
  // whose slot a restore rewrites meanwhile
  logic     [4:0][LaneCount-1:0] busy_q;
  slot_id_t [4:0][LaneCount-1:0] busy_id_q;
  logic     [4:0][LaneCount-1:0] busy;
  slot_id_t [4:0][LaneCount-1:0] busy_id;
  logic     [3:0]                fenced_q;
  logic     [4:0]                fenced;

  always_comb begin
    for (int unsigned stage = 0; stage < 5; stage++) begin
      fenced[stage] = (stage == 0) ? 1'b0 : fenced_q[stage-1];
      for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (restore_valid_i[restore] && busy[stage][lane]
              && busy_id[stage][lane] == restore_entry_i[restore].id) begin
            fenced[stage] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
    end else begin
      fenced_q <= fenced[3:0];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      busy[0][lane] = valid_s2 && slot_ok_s2_i[lane];
      busy_id[0][lane] = lookup_s2[lane].id;
    end
    for (int unsigned stage = 1; stage < 5; stage++) begin
      busy[stage] = busy_q[stage-1];
      busy_id[stage] = busy_id_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy[3:0];
    end
  end

  always_ff @(posedge clk_i) begin
    busy_id_q <= busy_id[3:0];
  end

  // Registered hold, room and report rate
  logic [1:0] hold_q;
  logic       low_q;
  logic       report_read_q;
  logic       report_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q         <= '0;
      low_q          <= 1'b0;
      report_read_q  <= 1'b0;
      report_write_q <= 1'b0;
    end else begin
      hold_q         <= {hold_q[0], store_hold};
      low_q          <= store_low;
      report_read_q  <= report_read_valid_i;
      report_write_q <= report_write_i.valid;
    end
  end

  // Promises of the ingress, the lookup, the report path and the restore walk
  always_comb begin
    // Lanes read after a cycle with the hold low, and a chosen way was read
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (read_s1_i[lane]) begin
        assume (beat_valid_s1_i && !hold_q[1]);
      end
      if (slot_ok_s2_i[lane]) begin
        assume (valid_s2 && read_s2[lane]);
      end
      assume (quantity_s2_i[lane].order == order_s2);
      assume (quantity_s2_i[lane].replaced == '0);
      if (!order_s2) begin
        assume (!quantity_s2_i[lane].sell);
      end else if (quantity_s2_i[lane].sell) begin
        assume (quantity_s2_i[lane].bid == '0);
      end else begin
        assume (quantity_s2_i[lane].ask == '0);
      end
      if (replace_s3_i[lane].valid) begin
        assume (lookup_s3[lane].quantity.order);
      end
      // A single order has one entry
      for (int unsigned other = lane + 1; other < LaneCount; other++) begin
        if (order_s2) begin
          assume (!(slot_ok_s2_i[lane] && slot_ok_s2_i[other]));
        end
      end
    end

    // The report path reads and writes at most once in two cycles, after init
    if (report_read_q) begin
      assume (!report_read_valid_i);
    end
    if (report_write_q || !store_init_done) begin
      assume (!report_write_i.valid);
    end
    if (!store_init_done) begin
      assume (!report_pending_i.valid);
    end
    assume (report_pending_i.parts == slot_parts_t'{quote: 1'b0, holding: 1'b1});

    // A report that writes the quote part alone keeps the slot's key, and one
    // that frees the slot writes both parts as zero. We also let a report
    // write both parts with any key, which no report does, so that slots exist
    // before the first lane write and the forwarding of every cycle is reached
    // within the depth.
    if (report_write_i.valid && report_write_i.parts.quote) begin
      if (!report_write_i.parts.holding) begin
        assume (report_write_i.record.valid
            && tag_q[report_write_i.set][report_write_i.way]
               == slot_tag_key_t
'{
            valid: 1'b1,
            key: '{
                account: report_write_i.record.account,
                instrument: report_write_i.record.instrument
            }
        }
        );
      end
      if (!report_write_i.record.valid) begin
        assume (report_write_i.record == '0);
      end
    end

    // A restore puts back the quote of its own slot, after a cycle with room.
    // The fence squashes every beat of the account that starts before the
    // restore is done, so a beat whose slot it rewrites in flight is squashed.
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      if (restore_valid_i[restore]) begin
        slot_undo_entry_t entry;
        entry = restore_entry_i[restore];
        assume (store_init_done && low_q && entry.valid);
        assume (tag_q[entry.id.set][entry.id.way] == slot_tag_key_t
'{valid: 1'b1, key: '{account: entry.account, instrument: entry.instrument}}
        );
      end
    end
    if (fenced[4]) begin
      assume (squash_s6_i);
    end
  end

`ifdef NARROW
  // Values move through the path whole, but none steers it. We let a few
  // bits of each vary and hold the rest at zero.
  function automatic logic narrow_quote(input slot_quote_t quote);
    slot_quote_t free_bits;
    free_bits = '0;
    free_bits.live_bid[1:0] = '1;
    free_bits.version[0] = 1'b1;
    free_bits.closed = 1'b1;
    return (quote & ~free_bits) == '0;
  endfunction

  function automatic logic narrow_holding(input slot_holding_t holding);
    slot_holding_t free_bits;
    free_bits = '0;
    free_bits.position[1:0] = '1;
    free_bits.open_buy[1:0] = '1;
    free_bits.open_notional[1:0] = '1;
    return (holding & ~free_bits) == '0;
  endfunction

  always_comb begin
    assume (narrow_quote(report_write_i.record.quote));
    assume (narrow_holding(report_write_i.record.holding));
    assume (narrow_holding(report_pending_i.record.holding));
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      assume (narrow_quote(restore_entry_i[restore].quote));
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      assume (quantity_s2_i[lane].bid[QtyWidth-1:2] == '0);
      assume (quantity_s2_i[lane].ask[QtyWidth-1:2] == '0);
      assume (entry_quote_s2_i[lane].bid_px == '0 && entry_quote_s2_i[lane].ask_px == '0);
      assume (entry_quote_s2_i[lane].version[VersionWidth-1:1] == '0);
      assume (multiplier_s2_i[lane] == '0);
      assume (replace_s3_i[lane].quantity[QtyWidth-1:2] == '0);
      assume (replace_s3_i[lane].notional[NotionalWidth-1:2] == '0);
      assume (notional_s4_i[lane][NotionalWidth-1:2] == '0);
    end
  end
`endif

endmodule

// Write pool of the quote-slot table
//
// One pool of entries holds the writes that some copy of the table has not
// taken yet. An entry holds one slot (set and way), the parts written, the
// whole record and a pending bit per copy, and it is live while any pending
// bit is set. Entries never move.
//
// Merge rule. The writes of a cycle are taken in port order. A write goes into
// the live entry of its slot, else into the entry an earlier write of the
// cycle opened for the slot, else it opens the lowest index that was not live
// after the previous edge, several openings of a cycle taking the free indices
// in port order. It copies the parts it names into the record, adds them to
// the entry's parts and makes the entry pending in every copy. A slot so never
// has two live entries.
//
// Drain rule. Each bank has a pointer. In each cycle with drains enabled the
// bank takes the first entry from its pointer on, wrapping, that is live, lies
// in the bank and is pending in a copy that is free for the bank. The free
// copies with that pending bit write the entry and clear the bit, unless a
// write goes to the entry in the same cycle, and the pointer moves past it.
//
// Each copy's read of a cycle gets, a cycle later, the entries that hold its
// set in each way for that copy after the read's edge. They are worked out
// before the edge from the entry registers and the writes of the cycle, so the
// overlay of the read data starts from registers.
module ptr_slot_queue
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
  import ptr_slot_store_pkg::*;
#(
    parameter  int unsigned Depth      = SlotPoolDepth,
    parameter  int unsigned Ports      = SlotWritePortCount,
    parameter  int unsigned Copies     = SlotCopyCount,
    parameter  int unsigned Banks      = SlotBankCount,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned BankWidth  = (Banks > 1) ? $clog2(Banks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_write_t [Ports-1:0] write_i,

    input logic                         drain_enable_i,
    input logic [Banks-1:0][Copies-1:0] free_i,

    input  logic [Copies-1:0][SlotSetWidth-1:0]            read_set_i,
    output logic [Copies-1:0][SlotWayCount-1:0][Depth-1:0] read_hit_o,

    output logic         [     Depth-1:0][SlotSetWidth-1:0] entry_set_o,
    output logic         [     Depth-1:0][SlotWayWidth-1:0] entry_way_o,
    output slot_parts_t  [     Depth-1:0]                   entry_parts_o,
    output slot_record_t [     Depth-1:0]                   entry_record_o,
    output logic         [     Depth-1:0][      Copies-1:0] entry_pending_o,
    output logic         [CountWidth-1:0]                   live_count_o,

    output logic         [Banks-1:0]                   drain_valid_o,
    output logic         [Banks-1:0][      Copies-1:0] drain_copy_o,
    output logic         [Banks-1:0][SlotSetWidth-1:0] drain_set_o,
    output logic         [Banks-1:0][SlotWayWidth-1:0] drain_way_o,
    output slot_parts_t  [Banks-1:0]                   drain_parts_o,
    output slot_record_t [Banks-1:0]                   drain_record_o
);

  if (Banks < 2 || (Banks & (Banks - 1)) != 0 || Banks > (1 << SlotSetWidth)) begin : g_bad_banks
    $error("ptr_slot_queue needs a power-of-two bank count of at least two");
  end

  // The entries and bank drains are built at the store's sizes
  if (Depth != SlotPoolDepth || Ports != SlotWritePortCount || Copies != SlotCopyCount
      || Banks != SlotBankCount) begin : g_bad_sizes
    $error("ptr_slot_queue takes the pool, port, copy and bank counts of the slot store");
  end

  // Entries
  logic         [Depth-1:0][Copies-1:0] pending;
  slot_id_t     [Depth-1:0]             id;
  slot_parts_t  [Depth-1:0]             parts;
  slot_record_t [Depth-1:0]             record;
  logic         [Depth-1:0]             live;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      live[index] = |pending[index];
    end
  end

  // A bank is named by the low bits of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankWidth-1:0] set_bank(input logic [SlotSetWidth-1:0] set);
    return BankWidth'(set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Free entries, and how many free entries lie below each, from the
  // registers alone by a parallel prefix sum. The k-th free entry is where
  // the k-th opening of the cycle goes.
  logic [Depth-1:0] free;
  logic [Depth-1:0][CountWidth-1:0] free_rank;
  logic [CountWidth-1:0] free_count;
  logic [Ports-1:0][Depth-1:0] free_at_rank;

  assign free = ~live;

  always_comb begin
    logic [Depth-1:0][CountWidth-1:0] sum;
    for (int unsigned index = 0; index < Depth; index++) begin
      sum[index] = CountWidth'(free[index]);
    end
    for (int unsigned step = 1; step < Depth; step = step * 2) begin
      logic [Depth-1:0][CountWidth-1:0] next;
      for (int unsigned index = 0; index < Depth; index++) begin
        next[index] = (index >= step) ? sum[index] + sum[index-step] : sum[index];
      end
      sum = next;
    end
    for (int unsigned index = 0; index < Depth; index++) begin
      free_rank[index] = (index == 0) ? '0 : sum[index-1];
    end
    free_count = sum[Depth-1];
    for (int unsigned rank = 0; rank < Ports; rank++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        free_at_rank[rank][index] = free[index] && free_rank[index] == CountWidth'(rank);
      end
    end
  end

  // Openings. A write opens an entry when no live entry and no earlier write
  // of the cycle has its slot, and its rank among the openings picks the free
  // index of the same rank.
  slot_id_t [Ports-1:0] write_id;
  logic [Ports-1:0][Depth-1:0] id_match;
  logic [Ports-1:0][Ports-1:0] same_slot;
  logic [Ports-1:0] write_live_hit;
  logic [Ports-1:0] open;
  logic [Ports-1:0][CountWidth-1:0] open_rank;
  logic [Ports-1:0][Depth-1:0] open_at;
  logic [Depth-1:0] opened;
  slot_id_t [Depth-1:0] opened_id;
  logic [CountWidth-1:0] open_count;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      write_id[port] = '{set: write_i[port].set, way: write_i[port].way};
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        id_match[port][index] = id[index] == write_id[port];
      end
      write_live_hit[port] = |(id_match[port] & live);
      for (int unsigned earlier = 0; earlier < Ports; earlier++) begin
        same_slot[port][earlier] = earlier < port && write_i[port].valid
            && write_i[earlier].valid && write_id[earlier] == write_id[port];
      end
      open[port] = write_i[port].valid && !write_live_hit[port] && same_slot[port] == '0;
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      open_rank[port] = '0;
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        open_rank[port] = open_rank[port] + CountWidth'(open[earlier]);
      end
    end
    open_count = open_rank[Ports-1] + CountWidth'(open[Ports-1]);
  end

  always_comb begin
    opened = '0;
    opened_id = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      open_at[port] = '0;
      for (int unsigned rank = 0; rank < Ports; rank++) begin
        if (open[port] && open_rank[port] == CountWidth'(rank)) begin
          open_at[port] = free_at_rank[rank];
        end
      end
      opened = opened | open_at[port];
      for (int unsigned index = 0; index < Depth; index++) begin
        if (open_at[port][index]) begin
          opened_id[index] = opened_id[index] | write_id[port];
        end
      end
    end
  end

  // Each write lands in the live entry of its slot, in the entry it opens, or
  // in the entry that an earlier write of the cycle opened for its slot
  logic [Ports-1:0][Depth-1:0] target;
  logic [Depth-1:0] written;

  always_comb begin
    written = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      target[port] = (write_i[port].valid ? (id_match[port] & live) : '0) | open_at[port];
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        if (same_slot[port][earlier]) begin
          target[port] = target[port] | open_at[earlier];
        end
      end
      written = written | target[port];
    end
  end

  // Entry state, with the writes of the cycle merged in
  logic         [Depth-1:0][ Ports-1:0] entry_target;
  slot_parts_t  [Ports-1:0]             write_parts;
  slot_record_t [Ports-1:0]             write_record;
  logic         [Depth-1:0][Copies-1:0] drained;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      write_parts[port]  = write_i[port].parts;
      write_record[port] = write_i[port].record;
      for (int unsigned index = 0; index < Depth; index++) begin
        entry_target[index][port] = target[port][index];
      end
    end
  end

  for (genvar index = 0; index < Depth; index++) begin : g_entry
    ptr_slot_queue_entry u_entry (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .opened_i      (opened[index]),
        .opened_id_i   (opened_id[index]),
        .target_i      (entry_target[index]),
        .write_parts_i (write_parts),
        .write_record_i(write_record),
        .drained_i     (drained[index]),
        .pending_o     (pending[index]),
        .id_o          (id[index]),
        .parts_o       (parts[index]),
        .record_o      (record[index])
    );
  end

  // Drains, one entry per bank and cycle, the first eligible one at or after
  // the bank's pointer, else the first eligible one
  logic     [Banks-1:0][     Depth-1:0] eligible;
  logic     [Banks-1:0][     Depth-1:0] drain_pick;
  logic     [Banks-1:0][IndexWidth-1:0] drain_index;
  slot_id_t [Banks-1:0]                 drain_id;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        eligible[bank][index] = drain_enable_i && live[index]
            && set_bank(id[index].set) == BankWidth'(bank)
            && |(pending[index] & free_i[bank]);
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_drain
    ptr_slot_queue_drain u_drain (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .eligible_i     (eligible[bank]),
        .free_i         (free_i[bank]),
        .entry_id_i     (id),
        .entry_parts_i  (parts),
        .entry_record_i (record),
        .entry_pending_i(pending),
        .drain_valid_o  (drain_valid_o[bank]),
        .drain_pick_o   (drain_pick[bank]),
        .drain_index_o  (drain_index[bank]),
        .drain_copy_o   (drain_copy_o[bank]),
        .drain_id_o     (drain_id[bank]),
        .drain_parts_o  (drain_parts_o[bank]),
        .drain_record_o (drain_record_o[bank])
    );

    assign drain_set_o[bank] = drain_id[bank].set;
    assign drain_way_o[bank] = drain_id[bank].way;
  end

  always_comb begin
    drained = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (drain_pick[bank][index]) begin
          drained[index] = drained[index] | (pending[index] & free_i[bank]);
        end
      end
    end
  end

  // Read hits, a cycle early. An entry holds the read's slot after the edge
  // when it holds it now and is pending in the reading copy, which cannot
  // drain that bank in the read cycle, or when a write of the cycle to the
  // slot lands in it. An entry the copy has drained already matches the
  // copy's RAM, so it is left out.
  logic [Copies-1:0][SlotWayCount-1:0][Depth-1:0] hit;
  logic [Copies-1:0][SlotWayCount-1:0][Depth-1:0] hit_q;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      logic [Depth-1:0] set_match;
      logic [Depth-1:0] copy_pending;
      for (int unsigned index = 0; index < Depth; index++) begin
        set_match[index] = id[index].set == read_set_i[copy];
        copy_pending[index] = pending[index][copy];
      end
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        logic [Depth-1:0] slot_match;
        logic slot_written;
        slot_written   = 1'b0;
        hit[copy][way] = '0;
        for (int unsigned port = 0; port < Ports; port++) begin
          if (write_i[port].valid && write_i[port].set == read_set_i[copy]
              && write_i[port].way == SlotWayWidth'(way)) begin
            slot_written   = 1'b1;
            hit[copy][way] = hit[copy][way] | open_at[port];
          end
        end
        for (int unsigned index = 0; index < Depth; index++) begin
          slot_match[index] = set_match[index] && id[index].way == SlotWayWidth'(way);
        end
        hit[copy][way] = hit[copy][way]
            | (slot_match & (copy_pending | (slot_written ? live : '0)));
      end
    end
  end

  // The hits load in every cycle, to keep the read valids off their enables
  always_ff @(posedge clk_i) begin
    hit_q <= hit;
  end

  assign read_hit_o = hit_q;

  // Outputs
  always_comb begin
    live_count_o = CountWidth'($countones(live));
    for (int unsigned index = 0; index < Depth; index++) begin
      entry_set_o[index] = id[index].set;
      entry_way_o[index] = id[index].way;
    end
  end

  assign entry_parts_o = parts;
  assign entry_record_o = record;
  assign entry_pending_o = pending;

endmodule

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
module ptr_slot_queue
  import ptr_slot_pkg::*;
#(
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned Ports      = 3,
    parameter  int unsigned Copies     = 2,
    parameter  int unsigned Banks      = 4,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned BankWidth  = (Banks > 1) ? $clog2(Banks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_write_t [Ports-1:0] write_i,

    input logic                          drain_enable_i,
    input logic [Banks-1:0][Copies-1:0]  free_i,

    output logic        [Depth-1:0]                    live_o,
    output logic        [Depth-1:0][SlotSetWidth-1:0]  entry_set_o,
    output logic        [Depth-1:0][SlotWayWidth-1:0]  entry_way_o,
    output slot_parts_t [Depth-1:0]                    entry_parts_o,
    output slot_record_t [Depth-1:0]                   entry_record_o,
    output logic        [CountWidth-1:0]               live_count_o,

    output logic         [Banks-1:0]                   drain_valid_o,
    output logic         [Banks-1:0][Copies-1:0]       drain_copy_o,
    output logic         [Banks-1:0][SlotSetWidth-1:0] drain_set_o,
    output logic         [Banks-1:0][SlotWayWidth-1:0] drain_way_o,
    output slot_parts_t  [Banks-1:0]                   drain_parts_o,
    output slot_record_t [Banks-1:0]                   drain_record_o
);

  if (Banks < 2 || (Banks & (Banks - 1)) != 0 || Banks > (1 << SlotSetWidth)) begin : g_bad_banks
    $error("ptr_slot_queue needs a power-of-two bank count of at least two");
  end

  typedef struct packed {
    logic [SlotSetWidth-1:0] set;
    logic [SlotWayWidth-1:0] way;
  } slot_id_t;

  // Entries
  logic         [Depth-1:0][Copies-1:0] pending_q;
  slot_id_t     [Depth-1:0]             id_q;
  slot_parts_t  [Depth-1:0]             parts_q;
  slot_record_t [Depth-1:0]             record_q;
  logic         [Depth-1:0]             live;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      live[index] = |pending_q[index];
    end
  end

  // A bank is named by the low bits of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankWidth-1:0] set_bank(input logic [SlotSetWidth-1:0] set);
    return BankWidth'(set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Openings. A write opens an entry when no live entry and no earlier write
  // of the cycle has its slot, and its rank among the openings picks the free
  // index of the same rank.
  slot_id_t [Ports-1:0] write_id;
  logic [Ports-1:0] write_live_hit;
  logic [Ports-1:0] open;
  logic [Ports-1:0][CountWidth-1:0] open_rank;
  logic [Depth-1:0][CountWidth-1:0] free_rank;
  logic [Ports-1:0][Depth-1:0] open_at;
  logic [Depth-1:0] opened;
  slot_id_t [Depth-1:0] opened_id;
  logic [CountWidth-1:0] open_count;
  logic [CountWidth-1:0] free_count;

  always_comb begin
    logic [CountWidth-1:0] rank;
    rank = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      write_id[port] = '{set: write_i[port].set, way: write_i[port].way};
      write_live_hit[port] = 1'b0;
      for (int unsigned index = 0; index < Depth; index++) begin
        if (live[index] && id_q[index] == write_id[port]) begin
          write_live_hit[port] = 1'b1;
        end
      end
      open[port] = write_i[port].valid && !write_live_hit[port];
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        if (write_i[earlier].valid && write_id[earlier] == write_id[port]) begin
          open[port] = 1'b0;
        end
      end
      open_rank[port] = rank;
      rank = rank + CountWidth'(open[port]);
    end
    open_count = rank;
  end

  always_comb begin
    logic [CountWidth-1:0] count;
    count = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      free_rank[index] = count;
      count = count + CountWidth'(!live[index]);
    end
    free_count = count;
  end

  always_comb begin
    opened = '0;
    opened_id = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        open_at[port][index] = open[port] && !live[index] && free_rank[index] == open_rank[port];
        if (open_at[port][index]) begin
          opened[index] = 1'b1;
          opened_id[index] = write_id[port];
        end
      end
    end
  end

  // Each write lands in the live entry of its slot or in the entry opened for
  // it this cycle
  logic [Ports-1:0][Depth-1:0] target;
  logic [Depth-1:0] written;

  always_comb begin
    written = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        target[port][index] = write_i[port].valid && (live[index] || opened[index])
            && ((live[index] ? id_q[index] : opened_id[index]) == write_id[port]);
        if (target[port][index]) begin
          written[index] = 1'b1;
        end
      end
    end
  end

  // Drains, one entry per bank and cycle
  logic [Banks-1:0][IndexWidth-1:0] pointer_q;
  logic [Banks-1:0][Depth-1:0] drain_pick;
  logic [Banks-1:0][IndexWidth-1:0] drain_index;
  logic [Depth-1:0][Copies-1:0] drained;

  always_comb begin
    drained = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [Depth-1:0] eligible;
      logic found_high;
      logic found_any;
      logic [IndexWidth-1:0] first_high;
      logic [IndexWidth-1:0] first_any;
      for (int unsigned index = 0; index < Depth; index++) begin
        eligible[index] = drain_enable_i && live[index]
            && set_bank(id_q[index].set) == BankWidth'(bank)
            && |(pending_q[index] & free_i[bank]);
      end
      found_high = 1'b0;
      found_any = 1'b0;
      first_high = '0;
      first_any = '0;
      for (int unsigned index = Depth; index > 0; index--) begin
        if (eligible[index-1]) begin
          found_any = 1'b1;
          first_any = IndexWidth'(index - 1);
          if (IndexWidth'(index - 1) >= pointer_q[bank]) begin
            found_high = 1'b1;
            first_high = IndexWidth'(index - 1);
          end
        end
      end
      drain_valid_o[bank] = found_any;
      drain_index[bank] = found_high ? first_high : first_any;
      for (int unsigned index = 0; index < Depth; index++) begin
        drain_pick[bank][index] = found_any && drain_index[bank] == IndexWidth'(index);
        if (drain_pick[bank][index]) begin
          drained[index] = pending_q[index] & free_i[bank];
        end
      end
      drain_copy_o[bank] = found_any ? (pending_q[drain_index[bank]] & free_i[bank]) : '0;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      drain_set_o[bank] = '0;
      drain_way_o[bank] = '0;
      drain_parts_o[bank] = '0;
      drain_record_o[bank] = '0;
      for (int unsigned index = 0; index < Depth; index++) begin
        if (drain_pick[bank][index]) begin
          drain_set_o[bank] |= id_q[index].set;
          drain_way_o[bank] |= id_q[index].way;
          drain_parts_o[bank] |= parts_q[index];
          drain_record_o[bank] |= record_q[index];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (drain_valid_o[bank]) begin
          pointer_q[bank] <= (32'(drain_index[bank]) + 1 == Depth) ? '0
              : drain_index[bank] + 1'b1;
        end
      end
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (written[index]) begin
          pending_q[index] <= '1;
        end else begin
          pending_q[index] <= pending_q[index] & ~drained[index];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Depth; index++) begin
      if (opened[index]) begin
        id_q[index] <= opened_id[index];
      end
      if (written[index]) begin
        slot_parts_t parts;
        slot_record_t record;
        parts = opened[index] ? '0 : parts_q[index];
        record = record_q[index];
        for (int unsigned port = 0; port < Ports; port++) begin
          if (target[port][index]) begin
            if (write_i[port].parts.quote) begin
              record.valid = write_i[port].record.valid;
              record.account = write_i[port].record.account;
              record.instrument = write_i[port].record.instrument;
              record.quote = write_i[port].record.quote;
            end
            if (write_i[port].parts.holding) begin
              record.holding = write_i[port].record.holding;
            end
            parts.quote = parts.quote || write_i[port].parts.quote;
            parts.holding = parts.holding || write_i[port].parts.holding;
          end
        end
        parts_q[index] <= parts;
        record_q[index] <= record;
      end
    end
  end

  // Outputs
  always_comb begin
    live_count_o = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      live_count_o = live_count_o + CountWidth'(live[index]);
      entry_set_o[index] = id_q[index].set;
      entry_way_o[index] = id_q[index].way;
    end
  end

  assign live_o = live;
  assign entry_parts_o = parts_q;
  assign entry_record_o = record_q;

endmodule

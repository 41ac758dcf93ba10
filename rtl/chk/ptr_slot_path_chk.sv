// Slot records of the resolve and write stages against serial evaluation
//
// We keep our own table of every write the store takes, in its port order. A
// lane must leave resolve with its slot's record after the writes of the
// cycles before its sum stage, and its write stage must build on the record
// after the two cycles that follow, with the report's pending holding part
// laid over. Both are judged at the write stage, because a squashed beat
// writes nothing and a restore may rewrite its slot in flight. The proof
// follows one slot, the simulator every slot.
module ptr_slot_path_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic store_init_done,

    input logic                                           valid_s4,
    input lane_write_t [LaneCount-1:0]                    write_info_s4,
    input logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s4,

    // Only the decision vector of the verdict is judged here
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_verdict_t loop_verdict_s6,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          squash_s6,

    input slot_write_t      [  LaneCount-1:0] lane_write,
    input slot_write_t                        report_write,
    input slot_write_t                        report_pending,
    input slot_write_t      [2*LaneCount-1:0] restore_write,
    input slot_undo_entry_t [  LaneCount-1:0] undo_entry_s6
);

  localparam int unsigned SetCount = SlotCount / SlotWayCount;
  localparam int unsigned RestoreCount = 2 * LaneCount;
  localparam int unsigned Ports = LaneCount + 1 + RestoreCount;

  // Writes in the store's port order: lanes, report, restores
  slot_write_t [Ports-1:0] port_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      port_write[lane] = lane_write[lane];
    end
    port_write[LaneCount] = report_write;
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      port_write[LaneCount+1+restore] = restore_write[restore];
    end
  end

  // Our copy of the lane state down to the write stage
  logic                                           valid_s5;
  logic                                           valid_s6;
  lane_write_t [LaneCount-1:0]                    info_s5;
  lane_write_t [LaneCount-1:0]                    info_s6;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s5;
  logic        [LaneCount-1:0][NotionalWidth-1:0] notional_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk_i) begin
    info_s5     <= write_info_s4;
    notional_s5 <= notional_s4;
    info_s6     <= info_s5;
    notional_s6 <= notional_s5;
  end

  // The record an entry resolves against
  function automatic slot_record_t keyed(input slot_record_t record, input slot_key_t key);
    return same_key(record, key) ? record : '0;
  endfunction

  // A slot of another key, which an entry on the way takes over
  function automatic logic other_key(input slot_record_t record, input slot_key_t key);
    return record.valid && !same_key(record, key);
  endfunction

  // A write that leaves its way holding no slot. Its place is not judged here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clears(input slot_write_t write);
    return write.valid && write.parts == slot_parts_t
'{quote: 1'b1, holding: 1'b1}
    && write.record == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Holding part after an accepted order, with the replaced order taken out.
  // The functions below read only the fields they judge.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_holding_t order_holding(input slot_holding_t holding,
                                                  input lane_write_t info,
                                                  input logic [NotionalWidth-1:0] notional);
    slot_holding_t result;
    result = holding;
    result.open_buy = result.open_buy + OpenWidth'(info.quantity.bid);
    result.open_sell = result.open_sell + OpenWidth'(info.quantity.ask);
    result.open_notional = result.open_notional + notional;
    if (info.replace.valid) begin
      if (info.replace.sell) begin
        result.open_sell = result.open_sell - OpenWidth'(info.replace.quantity);
      end else begin
        result.open_buy = result.open_buy - OpenWidth'(info.replace.quantity);
      end
      result.open_notional = result.open_notional - info.replace.notional;
    end
    return result;
  endfunction

  // Quote part of a slot that did not hold the key
  function automatic slot_quote_t no_quote();
    slot_quote_t quote;
    quote = '0;
    quote.closed = 1'b1;
    return quote;
  endfunction

  // What the write stage must give for one lane, from the serial record. A
  // quote entry whose slot a report freed after resolve comes ahead of that
  // report, so its undo row keeps the quote that resolve gave it, also when
  // an order of the beat before has created the slot again.
  function automatic logic write_matches(
      input slot_record_t current, input lane_write_t info, input logic refilled,
      input logic [NotionalWidth-1:0] notional, input logic decision, input logic squash,
      input slot_write_t write, input slot_undo_entry_t undo);
    slot_record_t  expected;
    logic          freed;
    logic          order_write;
    logic          good;
    slot_holding_t holding;
    slot_quote_t   undo_quote;
    expected = keyed(current, info.key);
    freed = info.touch && info.settled.valid && (!current.valid || refilled);
    undo_quote = freed ? info.settled.quote : (expected.valid ? expected.quote : no_quote());
    order_write = info.order && decision && !squash;
    holding = order_write ? order_holding(expected.holding, info, notional) : expected.holding;
    good = write.record.holding == holding && undo.quote == undo_quote;
    if (order_write) begin
      good = good && write.valid && write.parts.holding
          && write.parts.quote == !expected.valid
          && write.record.quote == (expected.valid ? expected.quote : no_quote());
    end else if (write.valid) begin
      good = good && write.parts.holding == !expected.valid;
    end
    if (freed && info.last && !squash) begin
      good = good && write.valid && write.parts.quote;
    end
    return good;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LaneCount-1:0] resolve_match;
  logic [LaneCount-1:0] write_match;
  logic [LaneCount-1:0] takeover_match;

  // The last entry of a beat on a way that holds a slot of another key takes that slot over
  // whatever becomes of it, squashed beats and entries that only touch included. It writes its
  // own key there, or leaves the way holding no slot. Every other lane on the way writes nothing
  // but a clear, and a clear comes from such a taker only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic takeover_ok(input slot_record_t current, input lane_write_t info,
                                       input logic valid, input slot_write_t write);
    logic taker;
    logic good;
    taker = valid && ((info.flight && info.last) || info.order) && other_key(current, info.key);
    good  = 1'b1;
    if (taker) begin
      good = write.valid && (clears(write) || same_key(write.record, info.key));
    end
    if (!taker && clears(write)) begin
      good = 1'b0;
    end
    return good;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LaneCount-1:0] resolve_match_s5;
  logic [LaneCount-1:0] resolve_match_s6;
  logic                 unjudged;

  always_ff @(posedge clk_i) begin
    resolve_match_s5 <= resolve_match;
    resolve_match_s6 <= resolve_match_s5;
  end

  assign unjudged = !valid_s6 || squash_s6;

  // Accepted orders that created their slot again after a report freed it
  // since resolve, and a later entry's view of them in the cycle after
  logic     [LaneCount-1:0] refill;
  logic     [LaneCount-1:0] refill_q;
  slot_id_t [LaneCount-1:0] refill_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= '0;
    end else begin
      refill_q <= refill;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      refill_id_q[lane] <= info_s6[lane].id;
    end
  end

  function automatic logic refilled_at(input slot_id_t id, input logic [LaneCount-1:0] flags,
                                       input slot_id_t [LaneCount-1:0] ids);
    logic hit;
    hit = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (flags[lane] && ids[lane] == id) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

`ifdef FORMAL

  // One slot, fixed by the solver through an unconstrained first value
  logic         [SlotSetWidth-1:0] watch_set_q;
  logic         [SlotWayWidth-1:0] watch_way_q;
  slot_id_t                        watch;
  slot_record_t                    serial_q;

  assign watch = '{set: watch_set_q, way: watch_way_q};

  always_ff @(posedge clk_i) begin
    watch_set_q <= watch_set_q;
    watch_way_q <= watch_way_q;
  end

  always_ff @(posedge clk_i) begin
    slot_record_t record;
    record = serial_q;
    for (int unsigned port = 0; port < Ports; port++) begin
      record = slot_write_over(record, watch, port_write[port]);
    end
    serial_q <= store_init_done ? record : '0;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      lane_write_t  info;
      slot_record_t current;
      logic         refilled;
      logic         write_ok;
      info = info_s6[lane];
      current = slot_write_over(serial_q, watch, report_pending);
      refilled = refilled_at(info.id, refill_q, refill_id_q);
      refill[lane] = valid_s6 && !squash_s6 && info.order && loop_verdict_s6.entry_write[lane]
          && info.id == watch && info.settled.valid && !current.valid;
      write_ok = write_matches(
        current,
        info,
        refilled,
        notional_s6[lane],
        loop_verdict_s6.entry_write[lane],
        squash_s6,
        lane_write[lane],
        undo_entry_s6[lane]
      );
      resolve_match[lane] = !valid_s4
          || !(write_info_s4[lane].flight || write_info_s4[lane].order)
          || write_info_s4[lane].id != watch
          || (write_info_s4[lane].other == other_key(serial_q, write_info_s4[lane].key) &&
          (!(write_info_s4[lane].touch || write_info_s4[lane].order) ||
           write_info_s4[lane].settled == keyed(serial_q, write_info_s4[lane].key)));
      write_match[lane] = !valid_s6 || !(info.touch || info.order) || info.id != watch || write_ok;
      takeover_match[lane] = takeover_ok(current, info, valid_s6, lane_write[lane]) ||
          info.id != watch;
    end
  end

`else

  slot_record_t serial_q[SetCount][SlotWayCount];

  always_ff @(posedge clk_i) begin
    if (!store_init_done) begin
      for (int unsigned set = 0; set < SetCount; set++) begin
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          serial_q[set][way] <= '0;
        end
      end
    end else begin
      // Every port on a slot lays all the writes of the cycle over it in
      // order, so they all store the same record
      for (int unsigned port = 0; port < Ports; port++) begin
        slot_id_t id;
        slot_record_t record;
        id = '{set: port_write[port].set, way: port_write[port].way};
        record = serial_q[id.set][id.way];
        for (int unsigned later = 0; later < Ports; later++) begin
          record = slot_write_over(record, id, port_write[later]);
        end
        if (port_write[port].valid) begin
          serial_q[id.set][id.way] <= record;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      lane_write_t  info;
      slot_id_t     resolve_id;
      slot_record_t current;
      logic         refilled;
      logic         write_ok;
      info = info_s6[lane];
      resolve_id = write_info_s4[lane].id;
      current = slot_write_over(serial_q[info.id.set][info.id.way], info.id, report_pending);
      refilled = refilled_at(info.id, refill_q, refill_id_q);
      refill[lane] = valid_s6 && !squash_s6 && info.order && loop_verdict_s6.entry_write[lane]
          && info.settled.valid && !current.valid;
      write_ok = write_matches(
        current,
        info,
        refilled,
        notional_s6[lane],
        loop_verdict_s6.entry_write[lane],
        squash_s6,
        lane_write[lane],
        undo_entry_s6[lane]
      );
      resolve_match[lane] = !valid_s4
          || !(write_info_s4[lane].flight || write_info_s4[lane].order)
          || (write_info_s4[lane].other
              == other_key(serial_q[resolve_id.set][resolve_id.way], write_info_s4[lane].key) &&
          (!(write_info_s4[lane].touch || write_info_s4[lane].order) || write_info_s4[lane].settled
           == keyed(serial_q[resolve_id.set][resolve_id.way], write_info_s4[lane].key)));
      write_match[lane] = !valid_s6 || !(info.touch || info.order) || write_ok;
      takeover_match[lane] = takeover_ok(current, info, valid_s6, lane_write[lane]);
    end
  end

  // A key never holds two ways of one set, checked on the sets written in the cycle before
  logic [Ports-1:0]                   written_q;
  logic [Ports-1:0][SlotSetWidth-1:0] written_set_q;
  logic                               key_twice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        written_q[port] <= port_write[port].valid && store_init_done;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      written_set_q[port] <= port_write[port].set;
    end
  end

  // Only valid and key of each way are compared
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    key_twice = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        for (int unsigned other = way + 1; other < SlotWayCount; other++) begin
          slot_record_t first;
          slot_record_t second;
          first  = serial_q[written_set_q[port]][way];
          second = serial_q[written_set_q[port]][other];
          if (written_q[port] && first.valid && same_key(
                  second, '{account: first.account, instrument: first.instrument}
              )) begin
            key_twice = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  key_once_in_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !key_twice);

  // A way that an entry of the four beats before, or of an earlier lane of the beat, claims for
  // its key is claimed by no other key, so no stale row match of a key whose empty slot that
  // entry took over survives the lookup
  logic      [          3:0][LaneCount-1:0] claim_q;
  slot_id_t  [          3:0][LaneCount-1:0] claim_id_q;
  slot_key_t [          3:0][LaneCount-1:0] claim_key_q;
  logic      [LaneCount-1:0]                claim_s4;
  logic                                     claim_clash;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      claim_s4[lane] = valid_s4 && (write_info_s4[lane].flight || write_info_s4[lane].order);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[2:0], claim_s4};
    end
  end

  always_ff @(posedge clk_i) begin
    claim_id_q  <= {claim_id_q[2:0], {LaneCount{slot_id_t'('0)}}};
    claim_key_q <= {claim_key_q[2:0], {LaneCount{slot_key_t'('0)}}};
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      claim_id_q[0][lane]  <= write_info_s4[lane].id;
      claim_key_q[0][lane] <= write_info_s4[lane].key;
    end
  end

  always_comb begin
    claim_clash = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned ahead = 0; ahead < 4; ahead++) begin
        for (int unsigned other = 0; other < LaneCount; other++) begin
          if (claim_s4[lane] && claim_q[ahead][other]
              && claim_id_q[ahead][other] == write_info_s4[lane].id
              && claim_key_q[ahead][other] != write_info_s4[lane].key) begin
            claim_clash = 1'b1;
          end
        end
      end
      for (int unsigned other = 0; other < lane; other++) begin
        if (claim_s4[lane] && claim_s4[other]
            && write_info_s4[other].id == write_info_s4[lane].id
            && write_info_s4[other].key != write_info_s4[lane].key) begin
          claim_clash = 1'b1;
        end
      end
    end
  end

  claim_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_clash);

`endif


  // The report stage picks the last lane when two lane writes replace one
  // slot's holding part. The write stage never gives it that case, because a
  // quote beat writes a slot only from its last lane on it and an order beat
  // holds one entry.
  logic holding_shared;

  always_comb begin
    holding_shared = 1'b0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned other = lane + 1; other < LaneCount; other++) begin
        if (lane_write[lane].valid && lane_write[lane].parts.holding
            && lane_write[other].valid && lane_write[other].parts.holding
            && lane_write[lane].set == lane_write[other].set
            && lane_write[lane].way == lane_write[other].way) begin
          holding_shared = 1'b1;
        end
      end
    end
  end

  lane_holding_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !holding_shared);

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    // A judged quote entry counts for the in-flight rule, and an entry that only touches its
    // slot writes nothing but the clear of a way it took over, as does a squashed beat
    touch_flight_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_s4 && write_info_s4[lane].touch) || write_info_s4[lane].flight);
    flight_only_quiet_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_s6 || info_s6[lane].touch || info_s6[lane].order || !lane_write[lane].valid
      || clears(
        lane_write[lane]
    ));
    squash_quiet_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_s6 && squash_s6) || !lane_write[lane].valid || clears(
        lane_write[lane]
    ));
    // A restore may rewrite the slot of a squashed beat in flight, which the write stage never
    // sees, so squashed takers are left to key_once_in_set_a
    takeover_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unjudged || takeover_match[lane]);

    serial_resolve_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unjudged || resolve_match_s6[lane]);
    serial_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unjudged || write_match[lane]);
  end

endmodule

// The proof harness instantiates the checker itself
`ifndef FORMAL
bind ptr_slot ptr_slot_path_chk u_ptr_slot_path_chk (.*);
`endif

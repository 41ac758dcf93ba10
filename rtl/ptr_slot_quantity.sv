// Long and short checks for every outcome of the two undecided beats
//
// The slot quantities at resolve are settled only up to the beat three stages
// ahead. The beats one and two stages ahead each hold at most one entry that
// changes the slot (the single order, or the last quote lane on it). We apply
// that entry as accepted, as rejected and as squashed, which leaves the slot
// alone, and check the lane under all nine outcomes. The sum and select
// stages pick the result with the actual decisions.
module ptr_slot_quantity
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
(
    input logic clk_i,

    input logic                              slot_quantity_valid_s3_i,
    input logic             [LimitWidth-1:0] slot_quantity_long_limit_s3_i,
    input logic             [LimitWidth-1:0] slot_quantity_short_limit_s3_i,
    input quantity_entry_t  [ LaneCount-1:0] slot_quantity_entry_s3_i,
    input slot_quantity_t   [ LaneCount-1:0] slot_quantity_settled_s3_i,
    input quantity_effect_t [ LaneCount-1:0] slot_quantity_far_s3_i,
    input quantity_effect_t [ LaneCount-1:0] slot_quantity_near_s3_i,

    output quantity_reasons_t [LaneCount-1:0] quantity_slot_reason_s4_o
);

  localparam int unsigned CheckWidth = OpenWidth + 4;

  typedef logic signed [CheckWidth-1:0] check_t;

  function automatic slot_quantity_t apply_effect(
      input slot_quantity_t state, input quantity_effect_t effect, input int unsigned outcome);
    slot_quantity_t next;
    next = state;
    if (effect.valid && outcome == OutcomeAccepted && effect.entry.order) begin
      if (effect.entry.sell) begin
        next.open_sell = state.open_sell + OpenWidth'(effect.entry.ask)
            - OpenWidth'(effect.entry.replaced);
      end else begin
        next.open_buy = state.open_buy + OpenWidth'(effect.entry.bid)
            - OpenWidth'(effect.entry.replaced);
      end
    end else if (effect.valid && outcome != OutcomeSquashed && !effect.entry.order) begin
      // A rejected quote leaves zero quantities behind
      next.live_bid = (outcome == OutcomeAccepted) ? effect.entry.bid : '0;
      next.live_ask = (outcome == OutcomeAccepted) ? effect.entry.ask : '0;
    end
    return next;
  endfunction

  // A replace takes the open quantity of the order it replaces off its own side
  function automatic logic [7:0] check_entry(
      input slot_quantity_t state, input quantity_entry_t entry,
      input logic [LimitWidth-1:0] long_limit, input logic [LimitWidth-1:0] short_limit);
    check_t long_worst;
    check_t short_worst;
    long_worst  = check_t'(state.position) + check_t'(state.open_buy) + check_t'(entry.bid);
    short_worst = check_t'(state.open_sell) + check_t'(entry.ask) - check_t'(state.position);
    if (entry.order) begin
      long_worst = long_worst + check_t'(state.live_bid)
          - (entry.sell ? '0 : check_t'(entry.replaced));
      short_worst = short_worst + check_t'(state.live_ask)
          - (entry.sell ? check_t'(entry.replaced) : '0);
    end
    if (entry.bid != '0 && long_worst > check_t'(long_limit)) begin
      return RsnLong;
    end
    if (entry.ask != '0 && short_worst > check_t'(short_limit)) begin
      return RsnShort;
    end
    return RsnNone;
  endfunction

  // Resolve registers. The checks run in cycle 4 from these, because the
  // settled quantities come out of the overlay of this cycle's writes late in
  // cycle 3 and would leave no time for the adders behind them.
  logic             [LimitWidth-1:0] long_limit_s4;
  logic             [LimitWidth-1:0] short_limit_s4;
  quantity_entry_t  [ LaneCount-1:0] entry_s4;
  slot_quantity_t   [ LaneCount-1:0] settled_s4;
  quantity_effect_t [ LaneCount-1:0] far_s4;
  quantity_effect_t [ LaneCount-1:0] near_s4;

  always_ff @(posedge clk_i) begin
    if (slot_quantity_valid_s3_i) begin
      long_limit_s4  <= slot_quantity_long_limit_s3_i;
      short_limit_s4 <= slot_quantity_short_limit_s3_i;
      entry_s4       <= slot_quantity_entry_s3_i;
      settled_s4     <= slot_quantity_settled_s3_i;
      far_s4         <= slot_quantity_far_s3_i;
      near_s4        <= slot_quantity_near_s3_i;
    end
  end

  // Checks for every outcome
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      for (int unsigned far = 0; far < OutcomeCount; far++) begin
        for (int unsigned near = 0; near < OutcomeCount; near++) begin
          slot_quantity_t state;
          state = apply_effect(settled_s4[lane], far_s4[lane], far);
          state = apply_effect(state, near_s4[lane], near);
          quantity_slot_reason_s4_o[lane][far][near] =
              check_entry(state, entry_s4[lane], long_limit_s4, short_limit_s4);
        end
      end
    end
  end

endmodule

// Headroom loop unit testbench against a serial model
module ptr_acct_loop_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned BeatMax = 20000;
  localparam int unsigned CycleMax = BeatMax + 64;
  localparam int unsigned RandomAccounts = 4;
  localparam int unsigned DirectedAccount = 7;
  localparam int unsigned SlotsPerAccount = 7;
  localparam int unsigned SlotTotal = 8 * SlotsPerAccount;
  localparam int unsigned HistoryMax = 64;
  // Whole messages are squashed only on this account
  localparam int unsigned SquashAccount = RandomAccounts - 1;

  logic                                                          clk;
  logic                                                          rst_n;

  slot_beat_t                                                    dut_beat;
  slot_lane_t       [    LaneCount-1:0]                          dut_lane;
  lane_result_t     [    LaneCount-1:0]                          dut_result;
  loop_credit_t                                                  dut_credit;
  logic             [ AccountWidth-1:0]                          peek_account;
  logic signed      [HeadroomWidth-1:0]                          peek_headroom;
  loop_verdict_t                                                 dut_verdict;
  logic             [    LaneCount-1:0]                          dut_squash;
  logic             [    LaneCount-1:0]                          dut_reject;
  loop_value_t                                                   dut_charge;

  logic                                                          quantity_valid;
  logic             [   LimitWidth-1:0]                          quantity_long_limit;
  logic             [   LimitWidth-1:0]                          quantity_short_limit;
  quantity_entry_t  [    LaneCount-1:0]                          quantity_entry;
  slot_quantity_t   [    LaneCount-1:0]                          quantity_settled;
  quantity_effect_t [    LaneCount-1:0]                          quantity_far;
  quantity_effect_t [    LaneCount-1:0]                          quantity_near;
  quantity_reasons_t [   LaneCount-1:0]                          quantity_reason;
  slot_lane_t       [    LaneCount-1:0]                          loop_lane;

  // Relations come from the resolve compares, not from the stimulus
  logic                                                          relate_valid;
  logic             [    LaneCount-1:0]                          relate_judge;
  logic             [    LaneCount-1:0]                          relate_order;
  logic             [    LaneCount-1:0]                          relate_touch;
  logic             [    LaneCount-1:0][SlotWidth-1:0]           relate_slot;
  slot_relation_t   [    LaneCount-1:0]                          relation;

  ptr_slot_relate relate (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .slot_relate_valid_s3_i   (relate_valid),
      .slot_relate_judge_s3_i   (relate_judge),
      .slot_relate_order_s3_i   (relate_order),
      .slot_relate_touch_s3_i   (relate_touch),
      .slot_relate_slot_s3_i    (relate_slot),
      .slot_relate_quantity_s3_i(quantity_entry),
      .relate_quantity_far_s3_o (quantity_far),
      .relate_quantity_near_s3_o(quantity_near),
      .relate_loop_relation_s4_o(relation)
  );

  ptr_slot_quantity quantity (
      .clk_i(clk),
      .slot_quantity_valid_s3_i(quantity_valid),
      .slot_quantity_long_limit_s3_i(quantity_long_limit),
      .slot_quantity_short_limit_s3_i(quantity_short_limit),
      .slot_quantity_entry_s3_i(quantity_entry),
      .slot_quantity_settled_s3_i(quantity_settled),
      .slot_quantity_far_s3_i(quantity_far),
      .slot_quantity_near_s3_i(quantity_near),
      .quantity_slot_reason_s4_o(quantity_reason)
  );

  always_comb begin
    loop_lane = dut_lane;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      loop_lane[lane].quantity_reason      = quantity_reason[lane];
      loop_lane[lane].same_slot            = relation[lane].same_slot;
      loop_lane[lane].prev1_valid          = relation[lane].prev1_valid;
      loop_lane[lane].prev1_lane           = relation[lane].prev1_lane;
      loop_lane[lane].prev2_valid          = relation[lane].prev2_valid;
      loop_lane[lane].prev2_lane           = relation[lane].prev2_lane;
      loop_lane[lane].quantity_prev1_valid = relation[lane].quantity_prev1_valid;
      loop_lane[lane].quantity_prev1_lane  = relation[lane].quantity_prev1_lane;
      loop_lane[lane].quantity_prev2_valid = relation[lane].quantity_prev2_valid;
      loop_lane[lane].quantity_prev2_lane  = relation[lane].quantity_prev2_lane;
    end
  end

  ptr_acct_loop #(
      .HeadroomDepth(8)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .slot_loop_beat_s4_i      (dut_beat),
      .slot_loop_lane_s4_i      (loop_lane),
      .lane_loop_result_s4_i    (dut_result),
      .acct_loop_credit_i       (dut_credit),
      .acct_loop_report_credit_i('0),
      .acct_loop_squash_s5_i    (dut_squash),
      .acct_loop_peek_account_i (peek_account),
      .loop_acct_peek_headroom_o(peek_headroom),
      .loop_acct_reject_s5_o    (dut_reject),
      .loop_acct_verdict_s6_o   (dut_verdict),
      .loop_acct_charge_s7_o    (dut_charge)
  );

  // Stimulus, indexed by the edge at which the beat was accepted
  slot_beat_t                        stim_beat        [  BeatMax];
  slot_lane_t                        stim_lane        [  BeatMax] [ LaneCount];
  lane_result_t                      stim_result      [  BeatMax] [ LaneCount];
  int unsigned                       stim_slot        [  BeatMax] [ LaneCount];
  loop_credit_t                      stim_credit      [ CycleMax];
  loop_verdict_t                     expect_verdict   [  BeatMax];
  logic             [ LaneCount-1:0] stim_squash      [  BeatMax];
  quantity_entry_t                   stim_quantity    [  BeatMax] [ LaneCount];
  quantity_effect_t                  stim_far         [  BeatMax] [ LaneCount];
  quantity_effect_t                  stim_near        [  BeatMax] [ LaneCount];
  slot_quantity_t                    stim_settled     [  BeatMax] [ LaneCount];
  logic             [LimitWidth-1:0] long_limit       [        8];
  logic             [LimitWidth-1:0] short_limit      [        8];
  int                                slot_position    [SlotTotal];
  longint                            expect_charge    [  BeatMax];
  int unsigned                       beat_total;

  // Literal expectations of the directed cases
  int unsigned                       literal_beat     [        $];
  int unsigned                       literal_lane     [        $];
  logic             [           7:0] literal_reason   [        $];
  longint                            literal_head     [        $];

  // Serial model state
  longint                            model_head       [        8];
  longint                            model_slot       [SlotTotal];
  int                                history_edge     [SlotTotal] [HistoryMax];
  longint                            history_value    [SlotTotal] [HistoryMax];
  slot_quantity_t                    history_quantity [SlotTotal] [HistoryMax];
  slot_quantity_t                    model_quantity   [SlotTotal];
  int unsigned                       history_count    [SlotTotal];
  acct_mode_e                        account_mode     [        8];

  int unsigned                       error_count;
  int unsigned                       checked_beats;
  int unsigned                       checked_entries;
  int unsigned                       gross_rejects;
  int unsigned                       chained_lanes;
  int unsigned                       prev1_lanes;
  int unsigned                       squashed_lanes;
  int unsigned                       quantity_rejects;
  int unsigned                       squash_followers;

  function automatic void clear_beat(int unsigned beat);
    stim_beat[beat]   = '0;
    stim_squash[beat] = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      stim_lane[beat][lane] = '0;
      stim_result[beat][lane] = '0;
      stim_slot[beat][lane] = 0;
      stim_quantity[beat][lane] = '0;
      stim_far[beat][lane] = '0;
      stim_near[beat][lane] = '0;
      stim_settled[beat][lane] = '0;
    end
  endfunction

  function automatic void set_quote(int unsigned beat, int unsigned lane, int unsigned slot,
                                    longint bid, longint ask, int unsigned bid_quantity = 1,
                                    int unsigned ask_quantity = 1);
    stim_quantity[beat][lane].bid = (bid != 0) ? QtyWidth'(bid_quantity) : '0;
    stim_quantity[beat][lane].ask = (ask != 0) ? QtyWidth'(ask_quantity) : '0;
    stim_lane[beat][lane].judge = 1'b1;
    stim_lane[beat][lane].touch = 1'b1;
    stim_slot[beat][lane] = slot;
    stim_result[beat][lane].bid_present = (bid != 0);
    stim_result[beat][lane].ask_present = (ask != 0);
    stim_result[beat][lane].bid_notional = NotionalWidth'(bid);
    stim_result[beat][lane].ask_notional = NotionalWidth'(ask);
  endfunction

  function automatic void set_order(int unsigned beat, int unsigned lane, int unsigned slot,
                                    logic sell, int unsigned quantity, int unsigned replaced,
                                    longint notional, longint old);
    stim_lane[beat][lane].judge = 1'b1;
    stim_lane[beat][lane].order = 1'b1;
    stim_lane[beat][lane].base = NotionalWidth'(old);
    stim_slot[beat][lane] = slot;
    stim_quantity[beat][lane].order = 1'b1;
    stim_quantity[beat][lane].sell = sell;
    stim_quantity[beat][lane].replaced = QtyWidth'(replaced);
    if (sell) begin
      stim_quantity[beat][lane].ask = QtyWidth'(quantity);
      stim_result[beat][lane].ask_present = 1'b1;
      stim_result[beat][lane].ask_notional = NotionalWidth'(notional);
    end else begin
      stim_quantity[beat][lane].bid = QtyWidth'(quantity);
      stim_result[beat][lane].bid_present = 1'b1;
      stim_result[beat][lane].bid_notional = NotionalWidth'(notional);
    end
  endfunction

  function automatic void expect_literal(int unsigned beat, int unsigned lane, logic [7:0] reason,
                                         longint head);
    literal_beat.push_back(beat);
    literal_lane.push_back(lane);
    literal_reason.push_back(reason);
    literal_head.push_back(head);
  endfunction

  // Directed beats, ahead of random traffic
  function automatic int unsigned build_directed();
    int unsigned edge_index;
    int unsigned slot_s;
    int unsigned slot_t;
    slot_s = DirectedAccount * SlotsPerAccount;
    long_limit[DirectedAccount] = 100;
    short_limit[DirectedAccount] = 100;
    for (int unsigned index = 0; index < SlotsPerAccount; index++) begin
      slot_position[slot_s+index] = 0;
    end
    slot_t = slot_s + 1;
    edge_index = 0;
    stim_credit[1] = '{valid: 1'b1, account: AccountWidth'(DirectedAccount), amount: 100};
    account_mode[DirectedAccount] = ModeNeutralize;
    if (LaneCount > 2) begin
      // S at 100 fills the limit, then T at 80 must fail before the requote of S
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b1,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 1, slot_s, 100, 0);
      expect_literal(edge_index, 1, RsnNone, 0);
      edge_index++;
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b1,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 1, slot_t, 80, 0);
      set_quote(edge_index, 2, slot_s, 60, 40);
      expect_literal(edge_index, 1, RsnGross, 0);
      expect_literal(edge_index, 2, RsnNone, 0);
      edge_index++;
      // A later lane on the same slot sees the earlier lane's result
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b1,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 1, slot_s, 120, 0);
      set_quote(edge_index, 2, slot_s, 90, 0);
      set_quote(edge_index, 3, slot_t, 10, 0);
      expect_literal(edge_index, 1, RsnGross, 0);
      expect_literal(edge_index, 2, RsnNone, 0);
      expect_literal(edge_index, 3, RsnNone, 0);
      edge_index++;
    end else begin
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b1,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      edge_index++;
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b0,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 0, slot_s, 100, 0);
      expect_literal(edge_index, 0, RsnNone, 0);
      edge_index++;
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b0,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 0, slot_t, 80, 0);
      expect_literal(edge_index, 0, RsnGross, 0);
      edge_index++;
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b0,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 0, slot_s, 60, 40);
      expect_literal(edge_index, 0, RsnNone, 0);
      edge_index++;
      clear_beat(edge_index);
      stim_beat[edge_index] = '{
          valid: 1'b1,
          first: 1'b0,
          mode: ModeNeutralize,
          account: AccountWidth'(DirectedAccount)
      };
      set_quote(edge_index, 0, slot_s, 120, 0);
      expect_literal(edge_index, 0, RsnGross, 100);
      edge_index++;
    end
    edge_index = build_quantity_cases(edge_index);
    return edge_index;
  endfunction

  function automatic void open_beat(int unsigned beat, logic first);
    clear_beat(beat);
    stim_beat[beat] = '{
        valid: 1'b1,
        first: first,
        mode: ModeNeutralize,
        account: AccountWidth'(DirectedAccount)
    };
  endfunction

  // Orders and a quote meeting on a slot in consecutive messages, long limit 100
  function automatic int unsigned build_quantity_cases(int unsigned start);
    int unsigned edge_index;
    int unsigned slot_u;
    int unsigned slot_v;
    int unsigned slot_w;
    int unsigned lane;
    slot_u = DirectedAccount * SlotsPerAccount + 2;
    slot_v = slot_u + 1;
    slot_w = slot_u + 2;
    // One idle edge, so the credit lands after it and the reported headroom of
    // the earlier cases stays as worked out
    clear_beat(start);
    edge_index = start + 1;
    lane = (LaneCount > 1) ? 1 : 0;
    stim_credit[start+5] = '{valid: 1'b1, account: AccountWidth'(DirectedAccount), amount: 70};
    // A second buy of 60 right behind an accepted one
    for (int unsigned order = 0; order < 2; order++) begin
      open_beat(edge_index, 1'b1);
      if (LaneCount == 1) begin
        edge_index++;
        open_beat(edge_index, 1'b0);
      end
      set_order(edge_index, lane, slot_u, 1'b0, 60, 0, 30, 0);
      expect_literal(edge_index, lane, (order == 0) ? RsnNone : RsnLong, -1);
      edge_index++;
    end
    // The first buy fails on headroom, so the second sees no open buys
    for (int unsigned order = 0; order < 2; order++) begin
      open_beat(edge_index, 1'b1);
      if (LaneCount == 1) begin
        edge_index++;
        open_beat(edge_index, 1'b0);
      end
      set_order(edge_index, lane, slot_v, 1'b0, (order == 0) ? 10 : 95, 0, (order == 0) ? 500 : 10,
                0);
      expect_literal(edge_index, lane, (order == 0) ? RsnGross : RsnNone, -1);
      edge_index++;
    end
    // A buy right after a quote counts the live bid
    open_beat(edge_index, 1'b1);
    if (LaneCount == 1) begin
      edge_index++;
      open_beat(edge_index, 1'b0);
    end
    set_quote(edge_index, lane, slot_w, 20, 0, 70, 0);
    expect_literal(edge_index, lane, RsnNone, -1);
    edge_index++;
    open_beat(edge_index, 1'b1);
    if (LaneCount == 1) begin
      edge_index++;
      open_beat(edge_index, 1'b0);
    end
    set_order(edge_index, lane, slot_w, 1'b0, 40, 0, 5, 0);
    expect_literal(edge_index, lane, RsnLong, -1);
    edge_index++;
    edge_index = build_squash_cases(edge_index);
    return edge_index;
  endfunction

  // A quote with a live bid of 70, a squashed requote with 50, then a buy of 40, long limit 100.
  // The squashed beat writes nothing, so the bid of 70 still counts and the buy fails LONG. The
  // buy follows the squashed beat directly, then one beat later. A small-build order has its
  // header beat in between, so there both cases reach back two beats.
  function automatic int unsigned build_squash_cases(int unsigned start);
    int unsigned edge_index;
    int unsigned lane;
    clear_beat(start);
    edge_index = start + 1;
    lane = (LaneCount > 1) ? 1 : 0;
    stim_credit[start+5] = '{valid: 1'b1, account: AccountWidth'(DirectedAccount), amount: 1000};
    for (int unsigned gap = 0; gap < 2; gap++) begin
      int unsigned slot;
      slot = DirectedAccount * SlotsPerAccount + 5 + gap;
      open_beat(edge_index, 1'b1);
      if (LaneCount == 1) begin
        edge_index++;
        open_beat(edge_index, 1'b0);
      end
      set_quote(edge_index, lane, slot, 2, 0, 70, 0);
      expect_literal(edge_index, lane, RsnNone, -1);
      edge_index++;
      open_beat(edge_index, 1'b1);
      stim_squash[edge_index] = '1;
      if (LaneCount == 1) begin
        edge_index++;
        open_beat(edge_index, 1'b0);
        stim_squash[edge_index] = '1;
      end
      set_quote(edge_index, lane, slot, 2, 0, 50, 0);
      edge_index++;
      if (gap != 0) begin
        clear_beat(edge_index);
        edge_index++;
      end
      open_beat(edge_index, 1'b1);
      if (LaneCount == 1) begin
        edge_index++;
        open_beat(edge_index, 1'b0);
      end
      set_order(edge_index, lane, slot, 1'b0, 40, 0, 1, 0);
      expect_literal(edge_index, lane, RsnLong, -1);
      edge_index++;
    end
    return edge_index;
  endfunction

  function automatic longint random_notional();
    if (($urandom % 4) == 0) begin
      return 0;
    end
    return longint'(($urandom % 13) * 10);
  endfunction

  // Random messages of a few accounts, so slots meet across beats
  function automatic void build_random(int unsigned start, int unsigned total);
    int unsigned edge_index;
    edge_index = start;
    for (int unsigned account = 0; account < RandomAccounts; account++) begin
      account_mode[account] = acct_mode_e'($urandom % 2);
      long_limit[account]   = LimitWidth'(30 + ($urandom % 60));
      short_limit[account]  = LimitWidth'(30 + ($urandom % 60));
      for (int unsigned index = 0; index < SlotsPerAccount; index++) begin
        slot_position[account*SlotsPerAccount+index] = int'($urandom % 21) - 10;
      end
      stim_credit[2+account] = '{
          valid: 1'b1,
          account: AccountWidth'(account),
          amount: loop_value_t'(150 + ($urandom % 200))
      };
    end
    while (edge_index < total) begin
      int unsigned account;
      logic        order;
      logic        squash;
      int unsigned count;
      int unsigned beats;
      account = $urandom % RandomAccounts;
      order   = ($urandom % 4) == 0;
      squash  = (account == SquashAccount) && (($urandom % 4) == 0);
      count   = order ? 1 : 1 + ($urandom % (3 * LaneCount + 2));
      beats   = (count + LaneCount) / LaneCount;
      for (int unsigned beat = 0; beat < beats && edge_index < total; beat++) begin
        while ((($urandom % 6) == 0) && edge_index < total) begin
          clear_beat(edge_index);
          edge_index++;
        end
        if (edge_index >= total) begin
          break;
        end
        clear_beat(edge_index);
        stim_beat[edge_index] = '{
            valid: 1'b1,
            first: (beat == 0),
            mode: account_mode[account],
            account: AccountWidth'(account)
        };
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          int unsigned position;
          position = beat * LaneCount + lane;
          if (position >= 1 && position <= count) begin
            int unsigned slot;
            slot = account * SlotsPerAccount + ($urandom % SlotsPerAccount);
            if (order) begin
              int unsigned quantity;
              quantity = 1 + ($urandom % 30);
              set_order(edge_index, lane, slot, logic'($urandom % 2), quantity,
                        (($urandom % 2) == 0) ? 0 : ($urandom % (2 * quantity)),
                        longint'(quantity * (1 + ($urandom % 4))),
                        (($urandom % 3) == 0) ? random_notional() : 0);
            end else begin
              int unsigned bid_quantity;
              int unsigned ask_quantity;
              bid_quantity = (($urandom % 4) == 0) ? 0 : 1 + ($urandom % 30);
              ask_quantity = (($urandom % 4) == 0) ? 0 : 1 + ($urandom % 30);
              set_quote(edge_index, lane, slot, longint'(bid_quantity * (1 + ($urandom % 4))),
                        longint'(ask_quantity * (1 + ($urandom % 4))), bid_quantity, ask_quantity);
            end
            if (($urandom % 12) == 0) begin
              stim_result[edge_index][lane].reason = reason_e'(8'h10 + ($urandom % 8));
            end else if (!order && (($urandom % 25) == 0)) begin
              stim_lane[edge_index][lane].capacity = 1'b1;
            end
            if (order || stim_lane[edge_index][lane].capacity
                || stim_result[edge_index][lane].reason == RsnInstrument) begin
              stim_lane[edge_index][lane].touch = 1'b0;
            end
            if (squash || (order && (($urandom % 8) == 0))) begin
              stim_squash[edge_index][lane] = 1'b1;
              squashed_lanes++;
            end

          end
        end
        edge_index++;
      end
    end
  endfunction

  function automatic int last_touch(int signed beat, int unsigned slot);
    int found;
    found = -1;
    if (beat < 0) begin
      return -1;
    end
    if (!stim_beat[beat].valid) begin
      return -1;
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (stim_lane[beat][lane].touch && stim_slot[beat][lane] == slot) begin
        found = lane;
      end
    end
    return found;
  endfunction

  // The single order, or the last quote lane writing the slot
  function automatic int changing_lane(int signed beat, int unsigned slot);
    int found;
    found = -1;
    if (beat < 0) begin
      return -1;
    end
    if (!stim_beat[beat].valid) begin
      return -1;
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (stim_slot[beat][lane] == slot
          && (stim_lane[beat][lane].touch
              || (stim_lane[beat][lane].judge && stim_lane[beat][lane].order))) begin
        found = lane;
      end
    end
    return found;
  endfunction

  // Lane relations that the slot stage would supply
  function automatic void build_relations(int unsigned total);
    for (int unsigned beat = 0; beat < total; beat++) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        logic first_touch;
        int   near;
        int   far;
        if (stim_lane[beat][lane].touch) begin
          first_touch = 1'b1;
          for (int unsigned earlier = 0; earlier < lane; earlier++) begin
            if (stim_lane[beat][earlier].touch
                && stim_slot[beat][earlier] == stim_slot[beat][lane]) begin
              stim_lane[beat][lane].same_slot[earlier] = 1'b1;
              first_touch = 1'b0;
            end
          end
          if (first_touch) begin
            near = last_touch(int'(beat) - 1, stim_slot[beat][lane]);
            far  = last_touch(int'(beat) - 2, stim_slot[beat][lane]);
            if (near >= 0) begin
              stim_lane[beat][lane].prev1_valid = 1'b1;
              stim_lane[beat][lane].prev1_lane  = LaneIndexWidth'(near);
            end else if (far >= 0) begin
              stim_lane[beat][lane].prev2_valid = 1'b1;
              stim_lane[beat][lane].prev2_lane  = LaneIndexWidth'(far);
            end
          end
        end
        if (stim_lane[beat][lane].judge) begin
          near = changing_lane(int'(beat) - 1, stim_slot[beat][lane]);
          far  = changing_lane(int'(beat) - 2, stim_slot[beat][lane]);
          if (near >= 0) begin
            stim_lane[beat][lane].quantity_prev1_valid = 1'b1;
            stim_lane[beat][lane].quantity_prev1_lane = LaneIndexWidth'(near);
            stim_near[beat][lane] = '{valid: 1'b1, entry: stim_quantity[beat-1][near]};
            if (stim_squash[beat-1][near] && stim_lane[beat][lane].order
                && !stim_quantity[beat-1][near].order) begin
              squash_followers++;
            end
          end
          if (far >= 0) begin
            stim_lane[beat][lane].quantity_prev2_valid = 1'b1;
            stim_lane[beat][lane].quantity_prev2_lane = LaneIndexWidth'(far);
            stim_far[beat][lane] = '{valid: 1'b1, entry: stim_quantity[beat-2][far]};
            if (stim_squash[beat-2][far] && stim_lane[beat][lane].order
                && !stim_quantity[beat-2][far].order) begin
              squash_followers++;
            end
          end
        end
      end
    end
  endfunction

  function automatic longint settled_value(int unsigned slot, int signed limit);
    longint value;
    value = 0;
    for (int unsigned entry = 0; entry < history_count[slot]; entry++) begin
      if (history_edge[slot][entry] <= limit) begin
        value = history_value[slot][entry];
      end
    end
    return value;
  endfunction

  function automatic slot_quantity_t settled_quantity(int unsigned slot, int signed limit);
    slot_quantity_t value;
    value = '0;
    value.position = PositionWidth'(slot_position[slot]);
    for (int unsigned entry = 0; entry < history_count[slot]; entry++) begin
      if (history_edge[slot][entry] <= limit) begin
        value = history_quantity[slot][entry];
      end
    end
    return value;
  endfunction

  // Worst-case long and short, written from the specification's sentences
  function automatic logic [7:0] model_quantity_check(slot_quantity_t state, quantity_entry_t entry,
                                                      int unsigned account);
    longint long_worst;
    longint short_worst;
    long_worst  = longint'(state.position) + longint'(state.open_buy) + longint'(entry.bid);
    short_worst = -longint'(state.position) + longint'(state.open_sell) + longint'(entry.ask);
    if (entry.order && !entry.sell) begin
      long_worst = long_worst + longint'(state.live_bid) - longint'(entry.replaced);
    end
    if (entry.order && entry.sell) begin
      short_worst = short_worst + longint'(state.live_ask) - longint'(entry.replaced);
    end
    if (entry.bid != 0 && long_worst > longint'(long_limit[account])) begin
      return RsnLong;
    end
    if (entry.ask != 0 && short_worst > longint'(short_limit[account])) begin
      return RsnShort;
    end
    return RsnNone;
  endfunction

  function automatic void record_slot(int unsigned slot, int unsigned beat, longint value);
    if (history_count[slot] == HistoryMax) begin
      for (int unsigned entry = 1; entry < HistoryMax; entry++) begin
        history_edge[slot][entry-1] = history_edge[slot][entry];
        history_value[slot][entry-1] = history_value[slot][entry];
        history_quantity[slot][entry-1] = history_quantity[slot][entry];
      end
      history_count[slot]--;
    end
    history_edge[slot][history_count[slot]] = beat;
    history_value[slot][history_count[slot]] = value;
    history_quantity[slot][history_count[slot]] = model_quantity[slot];
    history_count[slot]++;
    model_slot[slot] = value;
  endfunction

  function automatic void apply_credits(int unsigned cycle);
    if (stim_credit[cycle].valid) begin
      model_head[stim_credit[cycle].account] += longint'(stim_credit[cycle].amount);
    end
  endfunction

  // Entries one by one in message order
  function automatic void run_model(int unsigned total);
    logic   doom;
    longint charge;
    doom   = 1'b0;
    charge = 0;
    for (int unsigned account = 0; account < 8; account++) begin
      model_head[account] = 0;
    end
    for (int unsigned slot = 0; slot < SlotTotal; slot++) begin
      model_slot[slot] = 0;
      history_count[slot] = 0;
      model_quantity[slot] = '0;
      model_quantity[slot].position = PositionWidth'(slot_position[slot]);
    end
    for (int unsigned cycle = 0; cycle < 5; cycle++) begin
      apply_credits(cycle);
    end
    for (int unsigned beat = 0; beat < total; beat++) begin
      expect_verdict[beat] = '0;
      if (stim_beat[beat].valid) begin
        int unsigned account;
        account = stim_beat[beat].account;
        if (stim_beat[beat].first) begin
          doom   = 1'b0;
          charge = 0;
        end
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          slot_lane_t         entry;
          lane_result_t       result;
          logic         [7:0] reason;
          longint             notional;
          longint             old;
          logic               fit;
          logic               write;
          entry = stim_lane[beat][lane];
          result = stim_result[beat][lane];
          notional = longint'(result.bid_present ? result.bid_notional : 0)
              + longint'(result.ask_present ? result.ask_notional : 0);
          if (entry.touch) begin
            if (entry.same_slot == '0 && !entry.prev1_valid && !entry.prev2_valid) begin
              stim_lane[beat][lane].base =
                  NotionalWidth'(settled_value(stim_slot[beat][lane], int'(beat) - 3));
            end else begin
              stim_lane[beat][lane].base = NotionalWidth'($urandom);
            end
          end else if (!entry.order) begin
            stim_lane[beat][lane].base = NotionalWidth'($urandom);
          end
          if (!entry.judge || stim_squash[beat][lane]) begin
            continue;
          end
          stim_settled[beat][lane] = settled_quantity(stim_slot[beat][lane], int'(beat) - 3);
          reason = result.reason;
          if (reason == RsnNone && entry.capacity) begin
            reason = RsnCapacity;
          end
          if (reason == RsnNone) begin
            reason = model_quantity_check(model_quantity[stim_slot[beat][lane]],
                                          stim_quantity[beat][lane], account);
          end
          write = 1'b0;
          if (entry.touch) begin
            old = model_slot[stim_slot[beat][lane]];
            fit = (model_head[account] - (notional - old)) >= 0;
            if (reason == RsnNone && !fit) begin
              reason = RsnGross;
            end
            write = (stim_beat[beat].mode == ModeRejectMessage) || (reason == RsnNone);
            model_quantity[stim_slot[beat][lane]].live_bid = write ? stim_quantity[beat][lane].bid : '0;
            model_quantity[stim_slot[beat][lane]].live_ask = write ? stim_quantity[beat][lane].ask : '0;
            if (write) begin
              model_head[account] -= notional - old;
              charge += notional - old;
              record_slot(stim_slot[beat][lane], beat, notional);
            end else begin
              model_head[account] += old;
              charge -= old;
              record_slot(stim_slot[beat][lane], beat, 0);
            end
            if (entry.same_slot != '0) begin
              chained_lanes++;
            end
            if (entry.prev1_valid) begin
              prev1_lanes++;
            end
          end else if (entry.order) begin
            old = longint'(entry.base);
            fit = (model_head[account] - (notional - old)) >= 0;
            if (reason == RsnNone && !fit) begin
              reason = RsnGross;
            end
            write = (reason == RsnNone);
            if (write) begin
              model_head[account] -= notional - old;
              charge += notional - old;
              if (!stim_quantity[beat][lane].sell) begin
                model_quantity[stim_slot[beat][lane]].open_buy += OpenWidth'(stim_quantity[beat][lane].bid)
                    - OpenWidth'(stim_quantity[beat][lane].replaced);
              end else begin
                model_quantity[stim_slot[beat][lane]].open_sell += OpenWidth'(stim_quantity[beat][lane].ask)
                    - OpenWidth'(stim_quantity[beat][lane].replaced);
              end
              record_slot(stim_slot[beat][lane], beat, model_slot[stim_slot[beat][lane]]);
            end
          end
          if (reason == RsnGross) begin
            gross_rejects++;
          end
          if (reason == RsnLong || reason == RsnShort) begin
            quantity_rejects++;
          end
          expect_verdict[beat].entry_reason[lane] = reason;
          expect_verdict[beat].entry_reject[lane] = (reason != RsnNone);
          expect_verdict[beat].entry_write[lane] = write;
          doom = doom || (reason != RsnNone);
        end
        expect_verdict[beat].valid = 1'b1;
        expect_verdict[beat].first = stim_beat[beat].first;
        expect_verdict[beat].mode = stim_beat[beat].mode;
        expect_verdict[beat].account = stim_beat[beat].account;
        expect_verdict[beat].message_doom = doom;
        expect_charge[beat] = charge;
      end
      apply_credits(beat + 5);
      if (stim_beat[beat].valid) begin
        expect_verdict[beat].headroom = model_head[stim_beat[beat].account];
      end
    end
  endfunction

  function automatic void random_credits(int unsigned first, int unsigned last);
    for (int unsigned cycle = first; cycle < last; cycle++) begin
      if (($urandom % 8) == 0) begin
        stim_credit[cycle] = '{
            valid: 1'b1,
            account: AccountWidth'($urandom % RandomAccounts),
            amount: loop_value_t'(longint'($urandom % 90) - 40)
        };
      end
    end
  endfunction

  // Clock and schedule
  int unsigned cycle;
  logic        running;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (running) begin
      cycle <= cycle + 1;
    end
  end

  always @(negedge clk) begin
    int signed beat;
    dut_beat <= '0;
    dut_lane <= '0;
    dut_result <= '0;
    dut_credit <= '0;
    dut_squash <= '0;
    quantity_valid <= 1'b0;
    relate_valid <= 1'b0;
    relate_judge <= '0;
    relate_order <= '0;
    relate_touch <= '0;
    relate_slot <= '0;
    quantity_long_limit <= '0;
    quantity_short_limit <= '0;
    quantity_entry <= '0;
    quantity_settled <= '0;
    if (running) begin
      beat = int'(cycle) - 3;
      if (beat >= 0 && beat < int'(beat_total)) begin
        quantity_valid <= stim_beat[beat].valid;
        relate_valid   <= stim_beat[beat].valid;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          relate_judge[lane] <= stim_lane[beat][lane].judge;
          relate_order[lane] <= stim_lane[beat][lane].order;
          relate_touch[lane] <= stim_lane[beat][lane].touch;
          relate_slot[lane]  <= SlotWidth'(stim_slot[beat][lane]);
        end
        quantity_long_limit  <= long_limit[stim_beat[beat].account];
        quantity_short_limit <= short_limit[stim_beat[beat].account];
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          quantity_entry[lane]   <= stim_quantity[beat][lane];
          quantity_settled[lane] <= stim_settled[beat][lane];
        end
      end
      beat = int'(cycle) - 4;
      if (beat >= 0 && beat < int'(beat_total)) begin
        dut_beat <= stim_beat[beat];
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          dut_lane[lane]   <= stim_lane[beat][lane];
          dut_result[lane] <= stim_result[beat][lane];
        end
      end
      if (cycle < CycleMax) begin
        dut_credit <= stim_credit[cycle];
      end
      beat = int'(cycle) - 5;
      if (beat >= 0 && beat < int'(beat_total)) begin
        dut_squash <= stim_squash[beat];
      end
      beat = int'(cycle) - 6;
      if (beat >= 0 && beat < int'(beat_total)) begin
        check_beat(beat);
      end
      beat = int'(cycle) - 7;
      if (beat >= 0 && beat < int'(beat_total)) begin
        if (expect_verdict[beat].valid && dut_charge !== loop_value_t'(expect_charge[beat])) begin
          $error("beat %0d: message charge %0d, expected %0d", beat, dut_charge,
                 expect_charge[beat]);
          error_count++;
        end
      end
    end
  end

  // The select stage reject, just ahead of the edge that registers it
  always @(posedge clk) begin
    int signed beat;
    beat = int'(cycle) - 5;
    if (running && beat >= 0 && beat < int'(beat_total) && expect_verdict[beat].valid
        && dut_reject !== expect_verdict[beat].entry_reject) begin
      $error("beat %0d: select reject %b, expected %b", beat, dut_reject,
             expect_verdict[beat].entry_reject);
      error_count++;
    end
  end

  task automatic check_beat(int unsigned beat);
    loop_verdict_t expected;
    expected = expect_verdict[beat];
    if (dut_verdict.valid !== expected.valid) begin
      $error("beat %0d: verdict valid %b, expected %b", beat, dut_verdict.valid, expected.valid);
      error_count++;
      return;
    end
    if (!expected.valid) begin
      return;
    end
    checked_beats++;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (stim_lane[beat][lane].judge) begin
        checked_entries++;
      end
    end
    if (dut_verdict !== expected) begin
      $error(
          "beat %0d account %0d: reject %b reason %h write %b doom %b headroom %0d, expected reject %b reason %h write %b doom %b headroom %0d",
          beat, expected.account, dut_verdict.entry_reject, dut_verdict.entry_reason,
          dut_verdict.entry_write, dut_verdict.message_doom, dut_verdict.headroom,
          expected.entry_reject, expected.entry_reason, expected.entry_write,
          expected.message_doom, expected.headroom);
      error_count++;
    end
    for (int unsigned index = 0; index < literal_beat.size(); index++) begin
      if (literal_beat[index] == beat) begin
        if (dut_verdict.entry_reason[literal_lane[index]] !== literal_reason[index]) begin
          $error("directed beat %0d lane %0d: reason %h, expected %h", beat, literal_lane[index],
                 dut_verdict.entry_reason[literal_lane[index]], literal_reason[index]);
          error_count++;
        end
        if (literal_head[index] >= 0 && dut_verdict.headroom !== literal_head[index]) begin
          $error("directed beat %0d: headroom %0d, expected %0d", beat, dut_verdict.headroom,
                 literal_head[index]);
          error_count++;
        end
      end
    end
  endtask

  initial begin
    int unsigned beats;
    int unsigned directed;
    if (!$value$plusargs("beats=%d", beats)) begin
      beats = 4000;
    end
    if (beats > BeatMax) begin
      beats = BeatMax;
    end
    error_count = 0;
    checked_beats = 0;
    checked_entries = 0;
    gross_rejects = 0;
    chained_lanes = 0;
    prev1_lanes = 0;
    squashed_lanes = 0;
    quantity_rejects = 0;
    squash_followers = 0;
    for (int unsigned index = 0; index < CycleMax; index++) begin
      stim_credit[index] = '0;
    end
    directed = build_directed();
    for (int unsigned index = directed; index < directed + 8; index++) begin
      clear_beat(index);
    end
    build_random(directed + 8, beats);
    beat_total = beats;
    random_credits(16, beats + 5);
    build_relations(beat_total);
    run_model(beat_total);

    // The model must agree with the worked cases before the design is judged
    for (int unsigned index = 0; index < literal_beat.size(); index++) begin
      if (expect_verdict[literal_beat[index]].entry_reason[literal_lane[index]]
          != literal_reason[index]) begin
        $error("model disagrees with directed beat %0d lane %0d", literal_beat[index],
               literal_lane[index]);
        error_count++;
      end
    end

    running = 1'b0;
    cycle = 0;
    peek_account = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    wait (cycle == beat_total + 16);
    @(negedge clk);

    // Drained headroom of every account
    for (int unsigned account = 0; account < 8; account++) begin
      peek_account = AccountWidth'(account);
      #1;
      if (peek_headroom !== model_head[account]) begin
        $error("account %0d: final headroom %0d, expected %0d", account, peek_headroom,
               model_head[account]);
        error_count++;
      end
    end

    $display("acct_loop %s: %0d long or short rejects", BuildName, quantity_rejects);
    $display(
        "acct_loop %s: %0d beats, %0d entries, %0d gross rejects, %0d chained, %0d after previous beat, %0d errors",
        BuildName, checked_beats, checked_entries, gross_rejects, chained_lanes, prev1_lanes,
        error_count);
    $display("acct_loop %s: %0d squashed lanes, %0d orders behind a squashed quote", BuildName,
             squashed_lanes, squash_followers);
    if (checked_beats == 0 || gross_rejects == 0 || prev1_lanes == 0 || quantity_rejects == 0
        || squashed_lanes == 0 || squash_followers == 0) begin
      $error("stimulus did not reach the cases it targets");
    end
    if (error_count != 0) begin
      $fatal(1, "acct_loop unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

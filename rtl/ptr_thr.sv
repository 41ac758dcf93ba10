// Throttle: message and entry token buckets per session and per account
//
// A message reads its session buckets from flops and its account buckets from two RAMs, one for
// the rates and one for the levels and refill time, in cycle 1. Cycle 2 finds the refill time
// from the RAM or flop value and the times of the two messages ahead, which may not have written
// it yet, and cycle 3 turns the capped elapsed time into micro-tokens. Cycle 4 is the loop: it
// takes the level, forwarded from the message just ahead when it has the same account, refills,
// compares and takes, and writes the result back. An update marks its buckets fresh in cycle 4,
// in order with the messages, so the next message on them starts from a full bucket.
module ptr_thr
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t   ing_thr_beat_s1_i,
    input update_t ing_thr_update_s1_i,
    input logic    acct_thr_configured_s3_i,
    input logic    kill_thr_hit_s3_i,

    output logic thr_acct_reject_s4_o,
    output logic thr_init_done_o
);

  localparam int unsigned RateWidth = 32;
  localparam int unsigned LevelWidth = 52;
  localparam int unsigned MarginWidth = LevelWidth + 2;
  localparam int unsigned ElapsedWidth = 20;
  localparam int unsigned DiffWidth = TimeWidth + 1;
  localparam logic [LevelWidth-1:0] MicroPerToken = LevelWidth'(1_000_000);
  localparam logic [ElapsedWidth-1:0] ElapsedCap = ElapsedWidth'(1_000_000);
  localparam int unsigned OwnerCount = 2;
  localparam int unsigned OwnerSession = 0;
  localparam int unsigned OwnerAccount = 1;
  localparam int unsigned IdWidth = AccountWidth;
  localparam int unsigned OwnerIndexBit = 15;
  localparam int unsigned EnableBit = 0;

  typedef struct packed {
    logic [RateWidth-1:0] message_rate;
    logic [RateWidth-1:0] entry_rate;
    logic enabled;
  } rate_t;

  typedef struct packed {
    logic [LevelWidth-1:0] message_level;
    logic [LevelWidth-1:0] entry_level;
    logic [TimeWidth-1:0]  last;
  } state_t;

  typedef struct packed {
    logic valid;
    logic header_ok;
    logic [OwnerCount-1:0] owner_ok;
    logic [OwnerCount-1:0][IdWidth-1:0] owner_id;
    logic [TimeWidth-1:0] time_ns;
    logic [CountWidth-1:0] count;
  } msg_t;

  typedef struct packed {
    logic [OwnerCount-1:0] valid;
    logic [IdWidth-1:0] id;
    rate_t rate;
  } upd_t;

  // Elapsed time in ns, zero for a backward step and capped at one millisecond
  function automatic logic [ElapsedWidth-1:0] cap_elapsed(input logic [DiffWidth-1:0] diff);
    if (diff[DiffWidth-1] || diff == '0) begin
      return '0;
    end else if (diff >= DiffWidth'(ElapsedCap)) begin
      return ElapsedCap;
    end else begin
      return diff[ElapsedWidth-1:0];
    end
  endfunction

  // Time step to a message ahead, split at bit SplitLow. Only the low part is subtracted in
  // cycle 1, and the high parts are compared, since a 65-bit carry does not fit there after the
  // framer's register. A step of two or more high units is far above the cap.
  localparam int unsigned SplitLow = ElapsedWidth + 1;
  localparam int unsigned SplitHigh = TimeWidth - SplitLow;

  typedef struct packed {
    logic high_same;
    logic high_next;
    logic high_behind;
    logic [SplitLow:0] low;
  } step_t;

  function automatic step_t time_step(input logic [TimeWidth-1:0] later,
                                      input logic [TimeWidth-1:0] earlier);
    step_t step;
    logic [SplitHigh-1:0] later_high;
    logic [SplitHigh-1:0] earlier_high;
    logic [SplitHigh-1:0] sum;
    logic [SplitHigh-1:0] carry;
    later_high = later[TimeWidth-1:SplitLow];
    earlier_high = earlier[TimeWidth-1:SplitLow];
    step.low = {1'b0, later[SplitLow-1:0]} - {1'b0, earlier[SplitLow-1:0]};
    step.high_same = later_high == earlier_high;

    // later - earlier - 1 is zero exactly when the carries of later + ~earlier match its sum
    // bits, which needs no carry chain
    sum = later_high ^ ~earlier_high;
    carry = (later_high | ~earlier_high) << 1;
    step.high_next = (sum == carry) && !(&earlier_high);
    step.high_behind = later_high < earlier_high;
    return step;
  endfunction

  // The low bits are the step itself when the high parts match, and the step less 2^SplitLow
  // when the later high part is one more, where a positive low part puts the step above the cap
  function automatic logic [ElapsedWidth-1:0] cap_step(input step_t step);
    logic [SplitLow-1:0] value;
    value = step.low[SplitLow-1:0];
    if (!step.high_same && !step.high_next) begin
      return step.high_behind ? '0 : ElapsedCap;
    end else if (step.high_same && (step.low[SplitLow] || value == '0)) begin
      return '0;
    end else if ((step.high_next && !step.low[SplitLow]) || value >= SplitLow'(ElapsedCap)) begin
      return ElapsedCap;
    end else begin
      return value[ElapsedWidth-1:0];
    end
  endfunction

  // Init engine, clears the account rates and levels
  localparam int unsigned AccountAddrWidth = AccountWidth;
  localparam logic [AccountAddrWidth-1:0] LastAccount = AccountAddrWidth'(AccountCount - 1);

  logic                        init_busy_q;
  logic [AccountAddrWidth-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_addr_q != LastAccount;
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign thr_init_done_o = !init_busy_q;

  // Cycle 1, message and update
  beat_t   beat_s1;
  update_t update_s1;
  msg_t    msg_s1;
  upd_t    upd_s1;

  assign beat_s1   = ing_thr_beat_s1_i;
  assign update_s1 = ing_thr_update_s1_i;

  always_comb begin
    msg_s1.valid = beat_s1.valid && beat_s1.first && !beat_s1.inject;
    msg_s1.header_ok = beat_s1.msg_reason == RsnNone;
    msg_s1.owner_ok[OwnerSession] = msg_s1.header_ok;
    msg_s1.owner_ok[OwnerAccount] = msg_s1.header_ok
        && (32'(beat_s1.msg.header.account) < AccountCount);
    msg_s1.owner_id[OwnerSession] = IdWidth'(beat_s1.msg.header.session[SessionWidth-1:0]);
    msg_s1.owner_id[OwnerAccount] = beat_s1.msg.header.account[IdWidth-1:0];
    msg_s1.time_ns = beat_s1.msg.sof_time;
    msg_s1.count = beat_s1.msg.header.count;
  end

  always_comb begin
    logic [14:0] id;
    id = update_s1.index[14:0];
    upd_s1.valid = '0;
    if (update_s1.kind == UpdThrottle) begin
      if (update_s1.index[OwnerIndexBit]) begin
        upd_s1.valid[OwnerAccount] = 32'(id) < AccountCount;
      end else begin
        upd_s1.valid[OwnerSession] = 32'(id) < SessionCount;
      end
    end
    upd_s1.id = id[IdWidth-1:0];
    upd_s1.rate.message_rate = update_s1.data[0];
    upd_s1.rate.entry_rate = update_s1.data[1];
    upd_s1.rate.enabled = update_s1.data[2][EnableBit];
  end

  // Message and update pipeline
  msg_t msg_s2;
  msg_t msg_s3;
  msg_t msg_s4;
  upd_t upd_s2;
  upd_t upd_s3;
  upd_t upd_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_s2 <= '0;
      msg_s3 <= '0;
      msg_s4 <= '0;
      upd_s2 <= '0;
      upd_s3 <= '0;
      upd_s4 <= '0;
    end else begin
      msg_s2 <= msg_s1;
      msg_s3 <= msg_s2;
      msg_s4 <= msg_s3;
      upd_s2 <= upd_s1;
      upd_s3 <= upd_s2;
      upd_s4 <= upd_s3;
    end
  end

  // Session rates and states in flops
  rate_t  [SessionCount-1:0] session_rate_q;
  state_t [SessionCount-1:0] session_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_rate_q <= '0;
    end else if (upd_s1.valid[OwnerSession]) begin
      session_rate_q[upd_s1.id[SessionWidth-1:0]] <= upd_s1.rate;
    end
  end

  // Loop results, declared here for the forwarding paths
  logic                          result_valid_q;
  logic   [AccountAddrWidth-1:0] result_account_q;
  state_t                        result_state_q;

  // Account rates, written in cycle 1 of the update and read in cycle 1 of the message
  rate_t                         account_rate_rdata;
  logic                          rate_write;
  logic   [AccountAddrWidth-1:0] rate_write_addr;
  rate_t                         rate_write_data;

  assign rate_write = init_busy_q || upd_s1.valid[OwnerAccount];
  assign rate_write_addr = init_busy_q ? init_addr_q : upd_s1.id[AccountAddrWidth-1:0];
  assign rate_write_data = init_busy_q ? '0 : upd_s1.rate;

  ptr_ram_1r1w #(
      .Depth(AccountCount),
      .Width($bits(rate_t))
  ) u_account_rates (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (msg_s1.valid),
      .rd_addr_i(msg_s1.owner_id[OwnerAccount][AccountAddrWidth-1:0]),
      .rd_data_o(account_rate_rdata),
      .wr_req_i (rate_write),
      .wr_addr_i(rate_write_addr),
      .wr_data_i(rate_write_data)
  );

  // Account levels and refill times, written back the cycle after the loop
  state_t account_state_rdata;
  logic state_write;
  logic [AccountAddrWidth-1:0] state_write_addr;
  state_t state_write_data;

  assign state_write = init_busy_q || result_valid_q;
  assign state_write_addr = init_busy_q ? init_addr_q : result_account_q;
  assign state_write_data = init_busy_q ? '0 : result_state_q;

  ptr_ram_1r1w #(
      .Depth(AccountCount),
      .Width($bits(state_t))
  ) u_account_states (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (msg_s1.valid),
      .rd_addr_i(msg_s1.owner_id[OwnerAccount][AccountAddrWidth-1:0]),
      .rd_data_o(account_state_rdata),
      .wr_req_i (state_write),
      .wr_addr_i(state_write_addr),
      .wr_data_i(state_write_data)
  );

  // Fresh buckets, set by an update and cleared by the next message on them
  logic [SessionCount-1:0] session_fresh_q;
  logic [AccountCount-1:0] account_fresh_q;

  function automatic logic fresh_bit(input logic [SessionCount-1:0] session_fresh,
                                     input logic [AccountCount-1:0] account_fresh,
                                     input int unsigned owner, input logic [IdWidth-1:0] id);
    if (owner == OwnerSession) begin
      return session_fresh[id[SessionWidth-1:0]];
    end
    return account_fresh[id[AccountAddrWidth-1:0]];
  endfunction

  // Cycle 1, relations with the messages and updates ahead
  logic  [OwnerCount-1:0] same_ahead1_s1;
  logic  [OwnerCount-1:0] same_ahead2_s1;
  logic  [OwnerCount-1:0] update_now_s1;
  logic  [OwnerCount-1:0] update_ahead1_s1;
  logic  [OwnerCount-1:0] update_ahead2_s1;
  step_t                  step_ahead1_s1;
  step_t                  step_ahead2_s1;
  logic                   snoop_s1;

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      same_ahead1_s1[owner] = msg_s2.valid && msg_s2.owner_ok[owner]
          && (msg_s2.owner_id[owner] == msg_s1.owner_id[owner]);
      same_ahead2_s1[owner] = msg_s3.valid && msg_s3.owner_ok[owner]
          && (msg_s3.owner_id[owner] == msg_s1.owner_id[owner]);
      update_now_s1[owner] = upd_s1.valid[owner] && (upd_s1.id == msg_s1.owner_id[owner]);
      update_ahead1_s1[owner] = upd_s2.valid[owner] && (upd_s2.id == msg_s1.owner_id[owner]);
      update_ahead2_s1[owner] = upd_s3.valid[owner] && (upd_s3.id == msg_s1.owner_id[owner]);
    end
  end

  assign step_ahead1_s1 = time_step(msg_s1.time_ns, msg_s2.time_ns);
  assign step_ahead2_s1 = time_step(msg_s1.time_ns, msg_s3.time_ns);
  assign snoop_s1 = result_valid_q
      && (result_account_q == msg_s1.owner_id[OwnerAccount][AccountAddrWidth-1:0]);

  rate_t session_rate_s1;

  assign session_rate_s1 = update_now_s1[OwnerSession] ? upd_s1.rate
      : session_rate_q[msg_s1.owner_id[OwnerSession][SessionWidth-1:0]];

  logic   [OwnerCount-1:0] same_ahead1_s2;
  logic   [OwnerCount-1:0] same_ahead2_s2;
  logic   [OwnerCount-1:0] update_now_s2;
  logic   [OwnerCount-1:0] update_ahead1_s2;
  logic   [OwnerCount-1:0] update_ahead2_s2;
  step_t                   step_ahead1_s2;
  step_t                   step_ahead2_s2;
  logic                    snoop_valid_s2;
  state_t                  snoop_state_s2;
  rate_t                   session_rate_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_ahead1_s2   <= '0;
      same_ahead2_s2   <= '0;
      update_now_s2    <= '0;
      update_ahead1_s2 <= '0;
      update_ahead2_s2 <= '0;
      snoop_valid_s2   <= 1'b0;
    end else begin
      same_ahead1_s2   <= same_ahead1_s1;
      same_ahead2_s2   <= same_ahead2_s1;
      update_now_s2    <= update_now_s1;
      update_ahead1_s2 <= update_ahead1_s1;
      update_ahead2_s2 <= update_ahead2_s1;
      snoop_valid_s2   <= snoop_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    step_ahead1_s2  <= step_ahead1_s1;
    step_ahead2_s2  <= step_ahead2_s1;
    snoop_state_s2  <= result_state_q;
    session_rate_s2 <= session_rate_s1;
  end

  // Cycle 2, eligibility of the two messages ahead. The one in cycle 3 learns its account
  // and kill verdicts now, the one in cycle 4 has them registered.
  logic eligible_s3;
  logic eligible_s4;

  assign eligible_s3 = msg_s3.valid && msg_s3.header_ok && acct_thr_configured_s3_i
      && !kill_thr_hit_s3_i;

  // Cycle 2, records and refill time
  rate_t  [OwnerCount-1:0]                   rate_s2;
  state_t [OwnerCount-1:0]                   state_s2;
  logic   [OwnerCount-1:0]                   fresh_s2;
  logic   [OwnerCount-1:0][ElapsedWidth-1:0] elapsed_s2;
  logic   [OwnerCount-1:0][   TimeWidth-1:0] last_s2;

  always_comb begin
    rate_s2[OwnerSession]  = session_rate_s2;
    rate_s2[OwnerAccount]  = update_now_s2[OwnerAccount] ? upd_s2.rate : account_rate_rdata;

    state_s2[OwnerSession] = session_state_q[msg_s2.owner_id[OwnerSession][SessionWidth-1:0]];
    if (result_valid_q
        && (result_account_q == msg_s2.owner_id[OwnerAccount][AccountAddrWidth-1:0])) begin
      state_s2[OwnerAccount] = result_state_q;
    end else if (snoop_valid_s2) begin
      state_s2[OwnerAccount] = snoop_state_s2;
    end else begin
      state_s2[OwnerAccount] = account_state_rdata;
    end
  end

  // The refill time is the latest of the stored time and the times of eligible messages ahead
  // on the same bucket, with no update between them and this message. An update in flight makes
  // the stored time zero.
  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      logic                    ahead1_counts;
      logic                    ahead2_counts;
      logic [   TimeWidth-1:0] stored_last;
      logic [ElapsedWidth-1:0] elapsed;
      logic [ElapsedWidth-1:0] elapsed_ahead;
      logic [   TimeWidth-1:0] last;

      fresh_s2[owner] = fresh_bit(session_fresh_q, account_fresh_q, owner, msg_s2.owner_id[owner])
          || update_now_s2[owner] || update_ahead1_s2[owner] || update_ahead2_s2[owner];
      stored_last = fresh_s2[owner] ? '0 : state_s2[owner].last;
      ahead1_counts = same_ahead1_s2[owner] && eligible_s3 && !update_now_s2[owner];
      ahead2_counts = same_ahead2_s2[owner] && eligible_s4 && !update_now_s2[owner]
          && !update_ahead1_s2[owner];

      elapsed = cap_elapsed({1'b0, msg_s2.time_ns} - {1'b0, stored_last});
      elapsed_ahead = '0;
      last = stored_last;
      if (ahead2_counts) begin
        elapsed_ahead = cap_step(step_ahead2_s2);
        if (elapsed_ahead < elapsed) begin
          elapsed = elapsed_ahead;
        end
        if (msg_s4.time_ns > last) begin
          last = msg_s4.time_ns;
        end
      end
      if (ahead1_counts) begin
        elapsed_ahead = cap_step(step_ahead1_s2);
        if (elapsed_ahead < elapsed) begin
          elapsed = elapsed_ahead;
        end
        if (msg_s3.time_ns > last) begin
          last = msg_s3.time_ns;
        end
      end
      elapsed_s2[owner] = elapsed;
      last_s2[owner] = last;
    end
  end

  // Need, in micro-tokens
  logic [LevelWidth-1:0] entry_need_s2;

  assign entry_need_s2 = LevelWidth'(msg_s2.count) * MicroPerToken;

  // First stage of the refill product. The rates arrive early in this cycle and the elapsed time
  // late, so the rate's triple and the cap are made now, and cycle 3 only selects radix-4 rows.
  localparam int unsigned BucketCount = 2;
  localparam int unsigned BucketMessage = 0;
  localparam int unsigned BucketEntry = 1;
  localparam int unsigned TripleWidth = RateWidth + 2;

  logic [OwnerCount-1:0][BucketCount-1:0][TripleWidth-1:0] rate_triple_s2;
  logic [OwnerCount-1:0][BucketCount-1:0][ LevelWidth-1:0] rate_cap_s2;

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
        logic [RateWidth-1:0] rate;
        rate = (bucket == BucketMessage) ? rate_s2[owner].message_rate : rate_s2[owner].entry_rate;
        rate_triple_s2[owner][bucket] = TripleWidth'(rate) + {1'b0, rate, 1'b0};
        rate_cap_s2[owner][bucket] = LevelWidth'(rate) * MicroPerToken;
      end
    end
  end

  rate_t [OwnerCount-1:0]                                    rate_s3;
  logic  [LevelWidth-1:0]                                    account_message_read_s3;
  logic  [LevelWidth-1:0]                                    account_entry_read_s3;
  logic  [OwnerCount-1:0][ElapsedWidth-1:0]                  elapsed_s3;
  logic  [OwnerCount-1:0][   TimeWidth-1:0]                  last_s3;
  logic  [OwnerCount-1:0]                                    update_now_s3;
  logic  [OwnerCount-1:0]                                    update_ahead1_s3;
  logic  [LevelWidth-1:0]                                    entry_need_s3;
  logic  [OwnerCount-1:0][ BucketCount-1:0][TripleWidth-1:0] rate_triple_s3;
  logic  [OwnerCount-1:0][ BucketCount-1:0][ LevelWidth-1:0] rate_cap_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_now_s3    <= '0;
      update_ahead1_s3 <= '0;
    end else begin
      update_now_s3    <= update_now_s2;
      update_ahead1_s3 <= update_ahead1_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    rate_s3                 <= rate_s2;
    account_message_read_s3 <= state_s2[OwnerAccount].message_level;
    account_entry_read_s3   <= state_s2[OwnerAccount].entry_level;
    elapsed_s3              <= elapsed_s2;
    last_s3                 <= last_s2;
    entry_need_s3           <= entry_need_s2;
    rate_triple_s3          <= rate_triple_s2;
    rate_cap_s3             <= rate_cap_s2;
  end

  // Cycle 3, refill amounts, caps and the refill time written back. Each bucket also gets the
  // cap and the need less the refill amount, so the loop compares the level with them directly
  // instead of adding first.
  typedef struct packed {
    logic [LevelWidth-1:0] increment;
    logic [LevelWidth-1:0] cap;
    logic [LevelWidth-1:0] cap_less_need;
    logic [MarginWidth-1:0] cap_less_increment;
    logic [MarginWidth-1:0] need_less_increment;
    logic cap_ok;
  } bucket_step_t;

  typedef struct packed {
    bucket_step_t message;
    bucket_step_t entry;
    logic enabled;
    logic [TimeWidth-1:0] last;
  } refill_t;

  // Second stage of the refill product, rate times elapsed in carry-save form. Each radix-4
  // digit of the elapsed time picks 0, 1, 2 or 3 times the rate.
  localparam int unsigned DigitCount = ElapsedWidth / 2;

  logic [OwnerCount-1:0][BucketCount-1:0][DigitCount-1:0][MarginWidth-1:0] product_rows_s3;
  logic [OwnerCount-1:0][BucketCount-1:0][MarginWidth-1:0] product_sum_s3;
  logic [OwnerCount-1:0][BucketCount-1:0][MarginWidth-1:0] product_carry_s3;

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
        logic [RateWidth-1:0] rate;
        rate = (bucket == BucketMessage) ? rate_s3[owner].message_rate : rate_s3[owner].entry_rate;
        for (int unsigned digit = 0; digit < DigitCount; digit++) begin
          logic [TripleWidth-1:0] multiple;
          case (elapsed_s3[owner][2*digit+:2])
            2'd1: multiple = TripleWidth'(rate);
            2'd2: multiple = TripleWidth'({rate, 1'b0});
            2'd3: multiple = rate_triple_s3[owner][bucket];
            default: multiple = '0;
          endcase
          product_rows_s3[owner][bucket][digit] = MarginWidth'(multiple) << (2 * digit);
        end
      end
    end
  end

  for (genvar owner = 0; owner < OwnerCount; owner++) begin : g_owner_product
    for (genvar bucket = 0; bucket < BucketCount; bucket++) begin : g_bucket_product
      ptr_csa #(
          .Width(MarginWidth),
          .Rows (DigitCount)
      ) u_product_csa (
          .rows_i (product_rows_s3[owner][bucket]),
          .sum_o  (product_sum_s3[owner][bucket]),
          .carry_o(product_carry_s3[owner][bucket])
      );
    end
  end

  // A value less a carry-save pair: one row of 3:2 counters, then a single add. The two ones of
  // the two's complements go into the empty low bit of the carry row and the carry in.
  function automatic logic [MarginWidth-1:0] less_pair(input logic [MarginWidth-1:0] value,
                                                       input logic [MarginWidth-1:0] sum,
                                                       input logic [MarginWidth-1:0] carry);
    logic [MarginWidth-1:0] first;
    logic [MarginWidth-1:0] second;
    logic [MarginWidth-1:0] third;
    logic [MarginWidth-1:0] counter_sum;
    logic [MarginWidth-1:0] counter_carry;
    first = value;
    second = ~sum;
    third = ~carry;
    counter_sum = first ^ second ^ third;
    counter_carry = {
      (first[MarginWidth-2:0] & second[MarginWidth-2:0])
        | (first[MarginWidth-2:0] & third[MarginWidth-2:0])
        | (second[MarginWidth-2:0] & third[MarginWidth-2:0]),
      1'b1
    };
    return counter_sum + counter_carry + MarginWidth'(1);
  endfunction

  function automatic bucket_step_t bucket_step(
      input logic [LevelWidth-1:0] cap, input logic [MarginWidth-1:0] product_sum,
      input logic [MarginWidth-1:0] product_carry, input logic [LevelWidth-1:0] need,
      input logic cap_ok);
    bucket_step_t step;
    step.increment = product_sum[LevelWidth-1:0] + product_carry[LevelWidth-1:0];
    step.cap = cap;
    step.cap_less_need = cap - need;
    step.cap_less_increment = less_pair(MarginWidth'(cap), product_sum, product_carry);
    step.need_less_increment = less_pair(MarginWidth'(need), product_sum, product_carry);
    step.cap_ok = cap_ok;
    return step;
  endfunction

  refill_t [OwnerCount-1:0] refill_s3;
  logic    [OwnerCount-1:0] fresh_s3;
  logic    [OwnerCount-1:0] same_ahead1_s3;
  logic    [LevelWidth-1:0] account_message_level_s3;
  logic    [LevelWidth-1:0] account_entry_level_s3;

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      rate_t rate;
      rate = rate_s3[owner];
      refill_s3[owner].message = bucket_step(
        rate_cap_s3[owner][BucketMessage],
        product_sum_s3[owner][BucketMessage],
        product_carry_s3[owner][BucketMessage],
        MicroPerToken,
        rate.message_rate != '0
      );
      refill_s3[owner].entry = bucket_step(
        rate_cap_s3[owner][BucketEntry],
        product_sum_s3[owner][BucketEntry],
        product_carry_s3[owner][BucketEntry],
        entry_need_s3,
        32'(rate.entry_rate) >= 32'(msg_s3.count)
      );
      refill_s3[owner].enabled = rate.enabled;
      refill_s3[owner].last = last_s3[owner];
      if (eligible_s3 && rate.enabled && msg_s3.time_ns > last_s3[owner]) begin
        refill_s3[owner].last = msg_s3.time_ns;
      end

      // Fresh state as of the edge that ends this cycle, less the message just ahead
      fresh_s3[owner] = fresh_bit(session_fresh_q, account_fresh_q, owner,
                                  msg_s3.owner_id[owner]) || update_ahead1_s3[owner];
      same_ahead1_s3[owner] = msg_s4.valid && msg_s4.owner_ok[owner]
          && (msg_s4.owner_id[owner] == msg_s3.owner_id[owner]);
    end
  end

  // The account record takes the result written at the edge that ends cycle 2
  always_comb begin
    account_message_level_s3 = account_message_read_s3;
    account_entry_level_s3   = account_entry_read_s3;
    if (result_valid_q
        && (result_account_q == msg_s3.owner_id[OwnerAccount][AccountAddrWidth-1:0])) begin
      account_message_level_s3 = result_state_q.message_level;
      account_entry_level_s3   = result_state_q.entry_level;
    end
  end

  refill_t [OwnerCount-1:0] refill_s4;
  logic    [OwnerCount-1:0] fresh_ahead_s4;
  logic    [OwnerCount-1:0] same_ahead1_s4;
  logic    [OwnerCount-1:0] update_now_s4;
  logic [LevelWidth-1:0] account_message_level_s4;
  logic [LevelWidth-1:0] account_entry_level_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_s4    <= 1'b0;
      fresh_ahead_s4 <= '0;
      same_ahead1_s4 <= '0;
      update_now_s4  <= '0;
    end else begin
      eligible_s4    <= eligible_s3;
      fresh_ahead_s4 <= fresh_s3;
      same_ahead1_s4 <= same_ahead1_s3;
      update_now_s4  <= update_now_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    refill_s4                <= refill_s3;
    account_message_level_s4 <= account_message_level_s3;
    account_entry_level_s4   <= account_entry_level_s3;
  end

  // Cycle 4, the loop
  logic   [OwnerCount-1:0]                 fresh_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] message_level_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] entry_level_s4;
  logic   [OwnerCount-1:0]                 pass_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] message_keep_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] message_take_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] entry_keep_s4;
  logic   [OwnerCount-1:0][LevelWidth-1:0] entry_take_s4;
  logic                                    take_s4;
  state_t [OwnerCount-1:0]                 result_s4;

  // A fresh bucket starts full. The message just ahead on the same bucket cleared the fresh mark
  // and its result is the level to use.
  always_comb begin
    logic [SessionWidth-1:0] session;
    session = msg_s4.owner_id[OwnerSession][SessionWidth-1:0];
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      fresh_s4[owner] = update_now_s4[owner] || (fresh_ahead_s4[owner] && !same_ahead1_s4[owner]);
    end

    message_level_s4[OwnerSession] = session_state_q[session].message_level;
    entry_level_s4[OwnerSession]   = session_state_q[session].entry_level;
    if (same_ahead1_s4[OwnerAccount]) begin
      message_level_s4[OwnerAccount] = result_state_q.message_level;
      entry_level_s4[OwnerAccount]   = result_state_q.entry_level;
    end else begin
      message_level_s4[OwnerAccount] = account_message_level_s4;
      entry_level_s4[OwnerAccount]   = account_entry_level_s4;
    end

    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      if (fresh_s4[owner]) begin
        message_level_s4[owner] = refill_s4[owner].message.cap;
        entry_level_s4[owner]   = refill_s4[owner].entry.cap;
      end
    end
  end

  // One bucket: refill capped at one millisecond's worth, then the take when it holds the need
  function automatic logic bucket_holds(
      input logic [LevelWidth-1:0] level, input bucket_step_t step,
      output logic [LevelWidth-1:0] keep, output logic [LevelWidth-1:0] take);
    logic signed [MarginWidth-1:0] margin;
    logic                          full;
    margin = MarginWidth'(level);
    full   = margin >= $signed(step.cap_less_increment);
    keep   = full ? step.cap : level + step.increment;
    take   = full ? step.cap_less_need : LevelWidth'(margin - $signed(step.need_less_increment));
    return step.cap_ok && (margin >= $signed(step.need_less_increment));
  endfunction

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      logic message_ok;
      logic entry_ok;
      message_ok = bucket_holds(
        message_level_s4[owner],
        refill_s4[owner].message,
        message_keep_s4[owner],
        message_take_s4[owner]
      );
      entry_ok = bucket_holds(entry_level_s4[owner], refill_s4[owner].entry, entry_keep_s4[owner],
                              entry_take_s4[owner]);
      pass_s4[owner] = !refill_s4[owner].enabled || (message_ok && entry_ok);
    end
  end

  assign take_s4 = eligible_s4 && (&pass_s4);
  assign thr_acct_reject_s4_o = eligible_s4 && !(&pass_s4);

  always_comb begin
    for (int unsigned owner = 0; owner < OwnerCount; owner++) begin
      result_s4[owner].message_level = message_level_s4[owner];
      result_s4[owner].entry_level = entry_level_s4[owner];
      result_s4[owner].last = refill_s4[owner].last;
      if (eligible_s4 && refill_s4[owner].enabled) begin
        result_s4[owner].message_level = take_s4 ? message_take_s4[owner] : message_keep_s4[owner];
        result_s4[owner].entry_level   = take_s4 ? entry_take_s4[owner] : entry_keep_s4[owner];
      end
    end
  end

  // Write-back. A message and an update of one bucket in the same cycle leave it not fresh,
  // because the update comes first.
  logic [SessionWidth-1:0] session_index_s4;
  logic [AccountAddrWidth-1:0] account_index_s4;
  logic session_step_s4;
  logic account_step_s4;

  assign session_index_s4 = msg_s4.owner_id[OwnerSession][SessionWidth-1:0];
  assign account_index_s4 = msg_s4.owner_id[OwnerAccount][AccountAddrWidth-1:0];
  assign session_step_s4  = msg_s4.valid && msg_s4.owner_ok[OwnerSession];
  assign account_step_s4  = msg_s4.valid && msg_s4.owner_ok[OwnerAccount];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_state_q <= '0;
    end else if (session_step_s4) begin
      session_state_q[session_index_s4] <= result_s4[OwnerSession];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_fresh_q <= '0;
    end else begin
      if (upd_s4.valid[OwnerSession]) begin
        session_fresh_q[upd_s4.id[SessionWidth-1:0]] <= 1'b1;
      end
      if (session_step_s4) begin
        session_fresh_q[session_index_s4] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      account_fresh_q <= '0;
    end else begin
      if (upd_s4.valid[OwnerAccount]) begin
        account_fresh_q[upd_s4.id[AccountAddrWidth-1:0]] <= 1'b1;
      end
      if (account_step_s4) begin
        account_fresh_q[account_index_s4] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= account_step_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (account_step_s4) begin
      result_account_q <= account_index_s4;
      result_state_q   <= result_s4[OwnerAccount];
    end
  end

  // Only the header, time and reason of first beats are read here
  logic unused_inputs;

  assign unused_inputs = ^{beat_s1.last, beat_s1.discard, beat_s1.frame_error, beat_s1.index,
                           beat_s1.msg.tag, beat_s1.msg.header.msg_type,
                           beat_s1.msg.header.seq_num, beat_s1.msg.header.flags,
                           beat_s1.msg.header.client_id, beat_s1.msg.header.session,
                           beat_s1.msg.header.account, beat_s1.entry_valid,
                           beat_s1.entry_index, beat_s1.keep, beat_s1.data,
                           update_s1.data[7:3], update_s1.data[2][31:1],
                           msg_s4.count, msg_s4.header_ok, upd_s4.rate};

endmodule

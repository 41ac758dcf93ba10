// Account fence behind messages whose writes are taken back
//
// We watch every beat at the select stage and recognize the three kinds of message that have
// to be restored: a reject-mode mass quote with a rejected entry, a mass quote ended by a
// framing error after its first beat, and an aborted single order. When such a message ends, its
// account is fenced for a fixed number of cycles, and any header of that account that reaches
// the select stage while the fence runs is rejected with FENCE. The fences live in a small table
// of countdown timers, because a message sets at most one and only short messages set short ones.
// A header is checked against the table in the sum stage, so its hit comes from flops at select.
// Only a fence set by the beat just ahead is decided in that same cycle, and it joins through one
// gate.
module ptr_fence
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        acct_fence_valid_s5_i,
    input logic                        acct_fence_first_s5_i,
    input logic                        acct_fence_end_s5_i,
    input logic                        acct_fence_frame_error_s5_i,
    input logic       [          15:0] acct_fence_account_s5_i,
    input logic       [CountWidth-1:0] acct_fence_count_s5_i,
    input logic       [           7:0] acct_fence_type_s5_i,
    input acct_mode_e                  acct_fence_mode_s5_i,
    input logic                        acct_fence_header_reject_s5_i,
    input logic                        acct_fence_entry_reject_s5_i,
    input logic                        acct_fence_check_s4_i,
    input logic       [          15:0] acct_fence_check_account_s4_i,

    output logic fence_acct_hit_s5_o
);

  // A fence from a one-beat message lasts 22 cycles, so one trigger per cycle keeps at most 22
  // such fences alive. A longer message adds one long fence but holds the ingress while it
  // arrives, so 24 slots always suffice.
  localparam int unsigned FenceSlots = 24;
  localparam int unsigned SlotIndexWidth = $clog2(FenceSlots);
  // The table is indexed through a full power of two, so a read past the last
  // slot finds an empty one in the netlist as in simulation
  localparam int unsigned TableEntries = 2 ** SlotIndexWidth;
  localparam int unsigned RemainWidth = 9;
  localparam int unsigned FenceBase = 16 + StageSelect;
  localparam int unsigned ElapsedWidth = 5;
  localparam int unsigned AbortAfter = LatencyNeutralize - 6;
  localparam int unsigned LaneShift = $clog2(LaneCount);

  typedef struct packed {
    logic valid;
    logic [15:0] account;
    logic [RemainWidth-1:0] remain;
  } fence_slot_t;

  // Message tracking
  logic                          open_q;
  logic                          mass_quote_q;
  logic                          single_order_q;
  logic                          header_reject_q;
  logic                          doom_q;
  acct_mode_e                    mode_q;
  logic       [            15:0] account_q;
  logic       [  CountWidth-1:0] count_q;
  logic       [ElapsedWidth-1:0] elapsed_q;

  logic                          beat_mass_quote;
  logic                          beat_single_order;
  logic                          beat_header_reject;
  logic                          beat_doom;
  acct_mode_e                    beat_mode;
  logic       [            15:0] beat_account;
  logic       [  CountWidth-1:0] beat_count;
  logic       [ElapsedWidth-1:0] beat_elapsed;

  always_comb begin
    if (acct_fence_first_s5_i) begin
      beat_mass_quote = acct_fence_type_s5_i == MsgMassQuote;
      beat_single_order = acct_fence_type_s5_i == MsgNewOrder || acct_fence_type_s5_i == MsgReplace;
      beat_header_reject = acct_fence_header_reject_s5_i;
      beat_doom = 1'b0;
      beat_mode = acct_fence_mode_s5_i;
      beat_account = acct_fence_account_s5_i;
      beat_count = acct_fence_count_s5_i;
      beat_elapsed = '0;
    end else begin
      beat_mass_quote    = mass_quote_q;
      beat_single_order  = single_order_q;
      beat_header_reject = header_reject_q;
      beat_doom          = doom_q;
      beat_mode          = mode_q;
      beat_account       = account_q;
      beat_count         = count_q;
      beat_elapsed       = elapsed_q;
    end
    beat_doom = beat_doom || acct_fence_entry_reject_s5_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      mass_quote_q    <= 1'b0;
      single_order_q  <= 1'b0;
      header_reject_q <= 1'b0;
      doom_q          <= 1'b0;
      mode_q          <= ModeNeutralize;
      account_q       <= '0;
      count_q         <= '0;
      elapsed_q       <= '0;
    end else begin
      if (acct_fence_valid_s5_i) begin
        open_q          <= !acct_fence_end_s5_i;
        mass_quote_q    <= beat_mass_quote;
        single_order_q  <= beat_single_order;
        header_reject_q <= beat_header_reject;
        doom_q          <= beat_doom;
        mode_q          <= beat_mode;
        account_q       <= beat_account;
        count_q         <= beat_count;
      end
      if (acct_fence_valid_s5_i && acct_fence_first_s5_i) begin
        elapsed_q <= ElapsedWidth'(1);
      end else if (open_q && elapsed_q != '1) begin
        elapsed_q <= elapsed_q + ElapsedWidth'(1);
      end
    end
  end

  // Triggers, at the beat that ends the message
  logic                   trigger_entry;
  logic                   trigger_length;
  logic                   trigger_abort;
  logic                   trigger;
  logic [RemainWidth-1:0] trigger_remain;

  assign trigger_entry = beat_mass_quote && beat_mode == ModeRejectMessage && beat_doom;
  assign trigger_length = beat_mass_quote && acct_fence_frame_error_s5_i && !acct_fence_first_s5_i;
  assign trigger_abort = beat_single_order && beat_mode == ModeNeutralize
      && !acct_fence_first_s5_i && (acct_fence_frame_error_s5_i || acct_fence_entry_reject_s5_i
      || acct_fence_header_reject_s5_i)
      && beat_elapsed > ElapsedWidth'(AbortAfter);
  assign trigger = acct_fence_valid_s5_i && acct_fence_end_s5_i && !beat_header_reject
      && (trigger_entry || trigger_length || trigger_abort);

  // F = 16 + ceil(count / LaneCount), counted from the select edge of the last beat to the
  // select edge of a header five cycles behind its ingress edge
  assign trigger_remain = RemainWidth'(FenceBase)
      + RemainWidth'((32'(beat_count) + LaneCount - 1) >> LaneShift);

  // Fence table
  fence_slot_t [  TableEntries-1:0] slot_q;
  logic        [    FenceSlots-1:0] slot_match;
  logic        [    FenceSlots-1:0] slot_free;
  logic        [    FenceSlots-1:0] slot_hit_s4;
  logic                             match_any;
  logic        [SlotIndexWidth-1:0] match_index;
  logic        [SlotIndexWidth-1:0] free_index;

  always_comb begin
    match_any   = 1'b0;
    match_index = '0;
    free_index  = '0;
    for (int index = FenceSlots - 1; index >= 0; index--) begin
      slot_match[index] = slot_q[index].valid && slot_q[index].account == beat_account;
      slot_free[index] = !slot_q[index].valid;
      if (slot_match[index]) begin
        match_any   = 1'b1;
        match_index = SlotIndexWidth'(index);
      end
      if (slot_free[index]) begin
        free_index = SlotIndexWidth'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      for (int index = 0; index < FenceSlots; index++) begin
        if (slot_q[index].valid) begin
          slot_q[index].remain <= slot_q[index].remain - RemainWidth'(1);
          slot_q[index].valid  <= slot_q[index].remain != RemainWidth'(1);
        end
      end
      if (trigger) begin
        if (match_any) begin
          if (slot_q[match_index].remain <= trigger_remain) begin
            slot_q[match_index].valid  <= 1'b1;
            slot_q[match_index].remain <= trigger_remain;
          end
        end else begin
          slot_q[free_index].valid   <= 1'b1;
          slot_q[free_index].account <= beat_account;
          slot_q[free_index].remain  <= trigger_remain;
        end
      end
    end
  end

  // Check of a header, a cycle early. A fence that runs out at this edge is left out, and one
  // that the beat in select sets at this edge is kept apart as the trigger and its account match.
  logic table_hit_q;
  logic ahead_match_q;
  logic trigger_q;

  always_comb begin
    for (int index = 0; index < FenceSlots; index++) begin
      slot_hit_s4[index] = slot_q[index].valid && slot_q[index].remain != RemainWidth'(1)
          && slot_q[index].account == acct_fence_check_account_s4_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_hit_q   <= 1'b0;
      ahead_match_q <= 1'b0;
      trigger_q     <= 1'b0;
    end else begin
      table_hit_q   <= acct_fence_check_s4_i && (|slot_hit_s4);
      ahead_match_q <= acct_fence_check_s4_i && (beat_account == acct_fence_check_account_s4_i);
      trigger_q     <= trigger;
    end
  end

  assign fence_acct_hit_s5_o = table_hit_q || (ahead_match_q && trigger_q);

endmodule

// Headroom and slot take-back of the quote-slot table
//
// A beat that the account unit rejects at select (a fence, an open-order
// reason or a full open-order set) is squashed and writes no slot. The loop
// sees the same squash and charges nothing for it. A mass quote taken back
// (reject-message mode with a rejected entry, or a framing error after its
// first beat) has its slots restored from the undo log. At the end of either
// kind the message's charge goes back to the loop through whichever of its
// two credit ports the update and report credits leave free.
module ptr_slot_return
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter int unsigned EntryWidth  = 64,
    parameter int unsigned ReplayDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           slot_return_valid_s6_i,
    input logic                           slot_return_first_s6_i,
    input logic                           slot_return_ends_s6_i,
    input logic                           slot_return_frame_error_s6_i,
    input logic                           slot_return_mass_quote_s6_i,
    input logic        [  CountWidth-1:0] slot_return_count_s6_i,
    input logic        [   LaneCount-1:0] slot_return_order_s6_i,
    input reason_e                        acct_return_reason_s6_i,
    input logic        [   LaneCount-1:0] acct_return_reject_s6_i,
    input logic        [   LaneCount-1:0] slot_return_reject_s6_i,
    input logic        [   LaneCount-1:0] loop_return_write_s6_i,
    input acct_mode_e                     loop_return_mode_s6_i,
    input logic        [AccountWidth-1:0] loop_return_account_s6_i,
    input loop_value_t                    loop_return_charge_s7_i,

    input logic                                          slot_return_track_s6_i,
    input slot_message_t                                 slot_return_message_s6_i,
    input logic          [LaneCount-1:0]                 slot_return_append_s6_i,
    input logic          [LaneCount-1:0][EntryWidth-1:0] slot_return_entry_s6_i,
    input logic                                          store_return_low_i,
    input logic          [          2:0]                 slot_return_ends_in_flight_i,

    input loop_credit_t account_return_credit_i,
    input loop_credit_t report_return_credit_i,

    output logic                                            return_slot_squash_s6_o,
    output loop_credit_t                                    return_loop_credit_o,
    output loop_credit_t                                    return_loop_report_credit_o,
    output logic          [2*LaneCount-1:0]                 return_store_restore_o,
    output logic          [2*LaneCount-1:0][EntryWidth-1:0] return_store_entry_o,
    output slot_message_t [  ReplayDepth:0]                 return_report_undecided_o,
    output logic                                            return_ing_hold_o
);

  // Returns come at most one per cycle. Update credits hold the first port
  // for at most 8 + ceil((n - 2) / 2) of any n cycles (a full update queue,
  // then one commit every second edge), and report credits the second for at
  // most ceil(n / 2), so over n cycles the ports leave at least n - 8 cycles
  // for returns. No more than 8 returns ever wait, and none waits more than
  // 8 cycles, well inside the shortest fence.
  localparam int unsigned ReturnDepth = 8;

  // Squash
  logic squash_s6;

  always_comb begin
    squash_s6 = slot_return_valid_s6_i && (acct_return_reason_s6_i != RsnNone);
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (slot_return_valid_s6_i && slot_return_order_s6_i[lane] && acct_return_reject_s6_i[lane]
          && loop_return_write_s6_i[lane]) begin
        squash_s6 = 1'b1;
      end
    end
  end

  assign return_slot_squash_s6_o = squash_s6;

  // Take-back at the end of the message
  logic entry_reject_seen_q;
  logic entry_reject_seen;
  logic doom_s6;

  assign entry_reject_seen = (!slot_return_first_s6_i && entry_reject_seen_q)
      || (|slot_return_reject_s6_i);
  assign doom_s6 = slot_return_valid_s6_i && slot_return_ends_s6_i && slot_return_mass_quote_s6_i
      && ((loop_return_mode_s6_i == ModeRejectMessage && entry_reject_seen)
          || (slot_return_frame_error_s6_i && !slot_return_first_s6_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_reject_seen_q <= 1'b0;
    end else if (slot_return_valid_s6_i) begin
      entry_reject_seen_q <= entry_reject_seen;
    end
  end

  ptr_slot_undo #(
      .EntryWidth (EntryWidth),
      .ReplayDepth(ReplayDepth)
  ) u_undo (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .slot_undo_valid_s6_i      (slot_return_valid_s6_i),
      .slot_undo_first_s6_i      (slot_return_first_s6_i),
      .slot_undo_ends_s6_i       (slot_return_ends_s6_i),
      .slot_undo_track_s6_i      (slot_return_track_s6_i),
      .slot_undo_doom_s6_i       (doom_s6),
      .slot_undo_count_s6_i      (slot_return_count_s6_i),
      .slot_undo_message_s6_i    (slot_return_message_s6_i),
      .slot_undo_append_s6_i     (slot_return_append_s6_i),
      .slot_undo_entry_s6_i      (slot_return_entry_s6_i),
      .slot_undo_go_i            (store_return_low_i),
      .slot_undo_ends_in_flight_i(slot_return_ends_in_flight_i),
      .undo_slot_restore_o       (return_store_restore_o),
      .undo_slot_entry_o         (return_store_entry_o),
      .undo_slot_undecided_o     (return_report_undecided_o),
      .undo_slot_hold_o          (return_ing_hold_o)
  );

  // The loop sums the charge of the message a cycle after select, and the
  // whole sum goes back at the end of a squashed or taken-back message
  logic                    squash_seen_q;
  logic                    squash_seen;
  logic                    return_s7;
  logic [AccountWidth-1:0] account_s7;

  assign squash_seen = (!slot_return_first_s6_i && squash_seen_q) || squash_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_seen_q <= 1'b0;
      return_s7     <= 1'b0;
    end else begin
      if (slot_return_valid_s6_i) begin
        squash_seen_q <= squash_seen;
      end
      return_s7 <= slot_return_valid_s6_i && slot_return_ends_s6_i && (squash_seen || doom_s6);
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_return_valid_s6_i) begin
      account_s7 <= loop_return_account_s6_i;
    end
  end

  // Credits. Update and report credits keep their ports, and waiting
  // returns take the free ones in order. The ports are driven without a
  // register, so a return that finds a port free reaches the loop in its
  // first cycle.
  loop_credit_t [ReturnDepth-1:0] return_q;
  loop_credit_t                   return_new;
  loop_credit_t [  ReturnDepth:0] return_queued;
  loop_credit_t [ReturnDepth+1:0] return_list;
  logic                           return_update_free;
  logic                           return_report_free;
  logic                           return_issue;
  logic                           return_report_issue;
  logic         [            1:0] return_taken;

  assign return_new = '{valid: return_s7, account: account_s7, amount: loop_return_charge_s7_i};
  assign return_queued = {loop_credit_t'(0), return_q};

  // Waiting returns, oldest first, the new one behind the queue
  always_comb begin
    return_list = '0;
    return_list[0] = return_queued[0].valid ? return_queued[0] : return_new;
    for (int unsigned index = 1; index <= ReturnDepth; index++) begin
      if (return_queued[index].valid) begin
        return_list[index] = return_queued[index];
      end else if (return_queued[index-1].valid) begin
        return_list[index] = return_new;
      end
    end
  end

  // Port choice
  assign return_update_free = !account_return_credit_i.valid;
  assign return_report_free = !report_return_credit_i.valid;
  assign return_issue = return_update_free && return_list[0].valid;
  assign return_report_issue = return_report_free
      && (return_update_free ? return_list[1].valid : return_list[0].valid);
  assign return_taken = 2'(return_issue) + 2'(return_report_issue);

  assign return_loop_credit_o = return_update_free ? return_list[0] : account_return_credit_i;
  assign return_loop_report_credit_o = !return_report_free ? report_return_credit_i
      : return_update_free ? return_list[1] : return_list[0];

  // Queue shift
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= '0;
    end else if (return_list[0].valid) begin
      for (int unsigned index = 0; index < ReturnDepth; index++) begin
        case (return_taken)
          2'd0: return_q[index] <= return_list[index];
          2'd1: return_q[index] <= return_list[index+1];
          default: return_q[index] <= return_list[index+2];
        endcase
      end
    end
  end

endmodule

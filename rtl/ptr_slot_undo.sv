// Undo log of the quote-slot writes
//
// Every beat that writes the quote of some slot appends one row holding, per
// lane, the slot and its quote part as it was before the write. A message that
// has to be taken back joins a short list, and the walk replays the rows of
// the entry whose fence ends first, two rows per cycle and newest first, so
// each slot ends with the quote it had before the message. When that entry
// has one row left, the second row comes from the entry whose fence ends
// next. The rows sit in two RAMs, even and odd rows, and the two rows of a
// cycle always lie in different RAMs.
module ptr_slot_undo
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter int unsigned EntryWidth  = 64,
    parameter int unsigned ReplayDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                           slot_undo_valid_s6_i,
    input logic                                           slot_undo_first_s6_i,
    input logic                                           slot_undo_ends_s6_i,
    input logic                                           slot_undo_track_s6_i,
    input logic                                           slot_undo_doom_s6_i,
    input logic          [CountWidth-1:0]                 slot_undo_count_s6_i,
    input slot_message_t                                  slot_undo_message_s6_i,
    input logic          [ LaneCount-1:0]                 slot_undo_append_s6_i,
    input logic          [ LaneCount-1:0][EntryWidth-1:0] slot_undo_entry_s6_i,
    input logic                                           slot_undo_go_i,
    input logic          [           2:0]                 slot_undo_ends_in_flight_i,

    output logic          [2*LaneCount-1:0]                 undo_slot_restore_o,
    output logic          [2*LaneCount-1:0][EntryWidth-1:0] undo_slot_entry_o,
    output slot_message_t [  ReplayDepth:0]                 undo_slot_undecided_o,
    output logic                                            undo_slot_hold_o
);

  // Rows of the longest message, four times over
  localparam int unsigned MessageRows = (MaxEntries + 1 + LaneCount - 1) / LaneCount;
  localparam int unsigned RingRows = 2 ** $clog2(4 * MessageRows);
  localparam int unsigned RowPtrWidth = $clog2(RingRows);
  localparam int unsigned HalfRows = RingRows / 2;
  localparam int unsigned RowWidth = LaneCount * (1 + EntryWidth);
  localparam int unsigned ReplayIndexWidth = $clog2(ReplayDepth);
  localparam int unsigned ReplayCountWidth = $clog2(ReplayDepth + 8);
  localparam int unsigned FenceBase = 16;
  localparam int unsigned CountdownWidth = 12;

  // The ingress is held from four cycles before the fence end while rows are
  // left, so the countdown starts at F - 5 and the hold needs it at zero or below
  localparam int unsigned CountdownLead = 5;

  typedef logic signed [CountdownWidth-1:0] countdown_t;

  typedef struct packed {
    logic [LaneCount-1:0]                 valid;
    logic [LaneCount-1:0][EntryWidth-1:0] entry;
  } undo_row_t;

  typedef struct packed {
    logic [RowPtrWidth-1:0] first;
    logic [RowPtrWidth-1:0] next;
    countdown_t             countdown;
    slot_message_t          message;
  } replay_t;

  // Append
  logic                        append;
  logic      [RowPtrWidth-1:0] head_q;
  logic      [RowPtrWidth-1:0] message_first_q;
  logic      [RowPtrWidth-1:0] message_first;
  logic                        message_rows_q;
  logic                        message_rows;
  undo_row_t                   append_row;

  assign append = slot_undo_valid_s6_i && (|slot_undo_append_s6_i);
  assign append_row = '{valid: slot_undo_append_s6_i, entry: slot_undo_entry_s6_i};
  assign message_first = slot_undo_first_s6_i ? head_q : message_first_q;
  assign message_rows = (!slot_undo_first_s6_i && message_rows_q) || append;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q          <= '0;
      message_first_q <= '0;
      message_rows_q  <= 1'b0;
    end else if (slot_undo_valid_s6_i) begin
      head_q          <= head_q + RowPtrWidth'(append);
      message_first_q <= message_first;
      message_rows_q  <= message_rows;
    end
  end

  // Open mass quote at the write stage
  slot_message_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (slot_undo_valid_s6_i) begin
      if (slot_undo_first_s6_i) begin
        open_q       <= slot_undo_message_s6_i;
        open_q.valid <= slot_undo_track_s6_i && !slot_undo_ends_s6_i;
      end else if (slot_undo_ends_s6_i) begin
        open_q.valid <= 1'b0;
      end
    end
  end

  // Replay list
  replay_t    [     ReplayDepth-1:0]                  replay_q;
  logic       [     ReplayDepth-1:0]                  live_q;
  logic       [     ReplayDepth-1:0][ReplayDepth-1:0] older_q;
  logic                                               replay_push;
  logic                                               replay_full;
  logic       [ReplayIndexWidth-1:0]                  push_index;
  replay_t                                            replay_new;
  countdown_t                                         fence_countdown;

  assign fence_countdown = countdown_t'(FenceBase)
      + countdown_t'((32'(slot_undo_count_s6_i) + LaneCount - 1) / LaneCount)
      - countdown_t'(CountdownLead);
  assign replay_push = slot_undo_valid_s6_i && slot_undo_doom_s6_i && message_rows;
  assign replay_new = '{
          first: message_first,
          next: head_q + RowPtrWidth'(append) - 1'b1,
          countdown: fence_countdown,
          message: slot_undo_message_s6_i
      };

  always_comb begin
    replay_full = 1'b1;
    push_index  = '0;
    for (int index = ReplayDepth - 1; index >= 0; index--) begin
      if (!live_q[index]) begin
        replay_full = 1'b0;
        push_index  = ReplayIndexWidth'(index);
      end
    end
  end

  // Walk: the entry whose fence ends first, the older one on a tie, and for a
  // second row the entry after it in that order
  logic [     ReplayDepth-1:0][ReplayDepth-1:0] ahead;
  logic [     ReplayDepth-1:0]                  pick;
  logic [     ReplayDepth-1:0]                  pick_next;
  logic                                         walk_any;
  logic [ReplayIndexWidth-1:0]                  walk_index;
  logic                                         next_any;
  logic [ReplayIndexWidth-1:0]                  next_index;
  logic                                         walk_read;
  logic [     RowPtrWidth-1:0]                  walk_next;
  logic [     RowPtrWidth-1:0]                  walk_first;
  logic                                         walk_two;
  logic [     RowPtrWidth-1:0]                  walk_older_row;
  logic [     RowPtrWidth-1:0]                  other_next;
  logic                                         other_read;
  logic [     RowPtrWidth-1:0]                  second_row;
  logic                                         second_valid;

  always_comb begin
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      for (int unsigned other = 0; other < ReplayDepth; other++) begin
        ahead[other][index] = other != index && live_q[other]
            && (replay_q[other].countdown < replay_q[index].countdown
                || (replay_q[other].countdown == replay_q[index].countdown
                    && older_q[other][index]));
      end
    end
    walk_any   = 1'b0;
    walk_index = '0;
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      pick[index] = live_q[index];
      for (int unsigned other = 0; other < ReplayDepth; other++) begin
        if (ahead[other][index]) pick[index] = 1'b0;
      end
      if (pick[index]) begin
        walk_any   = 1'b1;
        walk_index = ReplayIndexWidth'(index);
      end
    end
    next_any   = 1'b0;
    next_index = '0;
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      pick_next[index] = live_q[index] && !pick[index];
      for (int unsigned other = 0; other < ReplayDepth; other++) begin
        if (ahead[other][index] && !pick[other]) pick_next[index] = 1'b0;
      end
      if (pick_next[index]) begin
        next_any   = 1'b1;
        next_index = ReplayIndexWidth'(index);
      end
    end
    walk_next = replay_q[walk_index].next;
    walk_first = replay_q[walk_index].first;
    walk_two = walk_next != walk_first;
    walk_older_row = walk_next - 1'b1;
    other_next = replay_q[next_index].next;
    other_read = !walk_two && next_any && other_next[0] != walk_next[0];
    second_valid = walk_two || other_read;
    second_row = walk_two ? walk_older_row : other_next;
  end

  assign walk_read = walk_any && slot_undo_go_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      older_q  <= '0;
      replay_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        if (live_q[index]) begin
          replay_q[index].countdown <= replay_q[index].countdown - 1'b1;
        end
      end
      if (walk_read) begin
        replay_q[walk_index].next <= walk_next - RowPtrWidth'(2);
        if (!walk_two || walk_older_row == walk_first) begin
          live_q[walk_index] <= 1'b0;
        end
        if (other_read) begin
          replay_q[next_index].next <= other_next - 1'b1;
          if (other_next == replay_q[next_index].first) begin
            live_q[next_index] <= 1'b0;
          end
        end
      end
      if (replay_push) begin
        live_q[push_index]   <= 1'b1;
        replay_q[push_index] <= replay_new;
        for (int unsigned other = 0; other < ReplayDepth; other++) begin
          older_q[other][push_index] <= live_q[other];
          older_q[push_index][other] <= 1'b0;
        end
      end
    end
  end

  // Rows, even and odd
  logic [1:0]                       write_ready;
  logic [1:0]                       read_request;
  logic [1:0][$clog2(HalfRows)-1:0] read_address;
  logic [1:0][        RowWidth-1:0] read_data;
  logic                             newer_odd_q;
  logic                             older_valid_q;

  always_comb begin
    read_request = '0;
    read_address = '0;
    if (walk_read) begin
      read_request[walk_next[0]] = 1'b1;
      read_address[walk_next[0]] = walk_next[RowPtrWidth-1:1];
      if (second_valid) begin
        read_request[second_row[0]] = 1'b1;
        read_address[second_row[0]] = second_row[RowPtrWidth-1:1];
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    ptr_ram_nr1w #(
        .Depth    (HalfRows),
        .Width    (RowWidth),
        .ReadPorts(1),
        .Banks    (4)
    ) u_rows (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .rd_req_i  (read_request[half]),
        .rd_addr_i (read_address[half]),
        .rd_data_o (read_data[half]),
        .wr_valid_i(append && head_q[0] == 1'(half)),
        .wr_ready_o(write_ready[half]),
        .wr_addr_i (head_q[RowPtrWidth-1:1]),
        .wr_data_i (append_row)
    );
  end

  // Restore writes, a cycle after each read, the first row on the lower ports
  logic      restore_valid_q;
  undo_row_t newer_row;
  undo_row_t older_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
      newer_odd_q     <= 1'b0;
      older_valid_q   <= 1'b0;
    end else begin
      restore_valid_q <= walk_read;
      if (walk_read) begin
        newer_odd_q   <= walk_next[0];
        older_valid_q <= second_valid;
      end
    end
  end

  assign newer_row = undo_row_t'(read_data[newer_odd_q]);
  assign older_row = undo_row_t'(read_data[!newer_odd_q]);

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      undo_slot_restore_o[lane] = restore_valid_q && newer_row.valid[lane];
      undo_slot_entry_o[lane] = newer_row.entry[lane];
      undo_slot_restore_o[LaneCount+lane] = restore_valid_q && older_valid_q
          && older_row.valid[lane];
      undo_slot_entry_o[LaneCount+lane] = older_row.entry[lane];
    end
  end

  // Messages whose quotes may still be taken back, for the report path
  always_comb begin
    undo_slot_undecided_o[ReplayDepth] = open_q;
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      undo_slot_undecided_o[index] = replay_q[index].message;
      undo_slot_undecided_o[index].valid = live_q[index];
    end
  end

  // Ingress hold near the end of a fence, and while the list could not take
  // every mass quote that may still end. The ingress registers the hold, so
  // one beat that is already let in and one more can follow the beats in
  // flight, and a kill abort can end the open message without a beat.
  localparam int unsigned ListMargin = 2;

  logic [ReplayCountWidth-1:0] live_count;

  assign live_count = ReplayCountWidth'($countones(live_q));

  always_comb begin
    undo_slot_hold_o = 32'(live_count) + 32'(slot_undo_ends_in_flight_i)
        >= ReplayDepth - ListMargin;
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      if (live_q[index] && replay_q[index].countdown <= 0) begin
        undo_slot_hold_o = 1'b1;
      end
    end
  end

  // Checker view of the ring. An append must never reach the oldest row that
  // a take-back still has to read.
  logic ring_overrun;
  logic append_blocked;

  assign append_blocked = append && !write_ready[head_q[0]];

  always_comb begin
    ring_overrun = 1'b0;
    for (int unsigned index = 0; index < ReplayDepth; index++) begin
      if (append && live_q[index]
          && RowPtrWidth'(head_q - replay_q[index].first)
             <= RowPtrWidth'(replay_q[index].next - replay_q[index].first)) begin
        ring_overrun = 1'b1;
      end
    end
  end

endmodule

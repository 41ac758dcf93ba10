// Undo log of the quote-slot writes
//
// Every beat that writes quote slots appends one row holding, per lane, the
// slot and its record as it was before the write. When a message has to be
// taken back, its rows are replayed newest first, so each slot ends with the
// record it had before the message. Replays wait in a short list and run one
// row per cycle while the write queues have room. The rows sit in a RAM with
// one bank per row modulo four, so appends and the replay walk never hold a
// bank for long.
module ptr_slot_undo
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned EntryWidth = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  slot_undo_valid_s6_i,
    input logic                                  slot_undo_first_s6_i,
    input logic                                  slot_undo_doom_s6_i,
    input logic [CountWidth-1:0]                 slot_undo_count_s6_i,
    input logic [ LaneCount-1:0]                 slot_undo_append_s6_i,
    input logic [ LaneCount-1:0][EntryWidth-1:0] slot_undo_entry_s6_i,
    input logic                                  slot_undo_go_i,

    output logic [LaneCount-1:0]                 undo_slot_restore_o,
    output logic [LaneCount-1:0][EntryWidth-1:0] undo_slot_entry_o,
    output logic                                 undo_slot_hold_o
);

  // Rows of the longest message, twice over, and room for the messages
  // that run while a replay walks back
  localparam int unsigned MessageRows = (MaxEntries + 1 + LaneCount - 1) / LaneCount;
  localparam int unsigned RingRows = 2 ** $clog2(4 * MessageRows);
  localparam int unsigned RowPtrWidth = $clog2(RingRows);
  localparam int unsigned RowWidth = LaneCount * (1 + EntryWidth);
  localparam int unsigned ReplayDepth = 4;
  localparam int unsigned ReplayIndexWidth = $clog2(ReplayDepth);
  localparam int unsigned ReplayPtrWidth = ReplayIndexWidth + 1;
  localparam int unsigned FenceBase = 16;
  localparam int unsigned DeadlineWidth = 10;

  // A replay that is not done this many cycles before its fence ends holds
  // the ingress, which covers the registered hold, the read latency and the
  // write into the queues
  localparam int unsigned DeadlineGuard = 4;

  typedef struct packed {
    logic [LaneCount-1:0]                 valid;
    logic [LaneCount-1:0][EntryWidth-1:0] entry;
  } undo_row_t;

  typedef struct packed {
    logic [RowPtrWidth-1:0]   first;
    logic [RowPtrWidth-1:0]   last;
    logic [DeadlineWidth-1:0] deadline;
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

  // Replay list
  replay_t [ReplayDepth-1:0] replay_q;
  logic [ReplayPtrWidth-1:0] replay_write_q;
  logic [ReplayPtrWidth-1:0] replay_read_q;
  logic [ReplayDepth-1:0] replay_live_q;
  logic replay_push;
  logic replay_pop;
  replay_t replay_new;
  logic [DeadlineWidth-1:0] fence_cycles;

  assign fence_cycles = DeadlineWidth'(FenceBase)
      + DeadlineWidth'((32'(slot_undo_count_s6_i) + LaneCount - 1) / LaneCount);
  assign replay_push = slot_undo_valid_s6_i && slot_undo_doom_s6_i && message_rows;
  assign replay_new = '{
          first: message_first,
          last: head_q + RowPtrWidth'(append) - 1'b1,
          deadline: fence_cycles
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_write_q <= '0;
      replay_read_q  <= '0;
      replay_live_q  <= '0;
      replay_q       <= '0;
    end else begin
      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        if (replay_live_q[index] && replay_q[index].deadline != '0) begin
          replay_q[index].deadline <= replay_q[index].deadline - 1'b1;
        end
      end
      if (replay_pop) begin
        replay_read_q <= replay_read_q + 1'b1;
        replay_live_q[replay_read_q[ReplayIndexWidth-1:0]] <= 1'b0;
      end
      if (replay_push) begin
        replay_write_q <= replay_write_q + 1'b1;
        replay_live_q[replay_write_q[ReplayIndexWidth-1:0]] <= 1'b1;
        replay_q[replay_write_q[ReplayIndexWidth-1:0]] <= replay_new;
      end
    end
  end

  // Walk, newest row first
  logic                      walk_active_q;
  logic    [RowPtrWidth-1:0] walk_row_q;
  logic    [RowPtrWidth-1:0] walk_first_q;
  logic                      walk_read;
  logic                      walk_start;
  replay_t                   replay_head;

  assign replay_head = replay_q[replay_read_q[ReplayIndexWidth-1:0]];
  assign walk_start  = !walk_active_q && replay_live_q[replay_read_q[ReplayIndexWidth-1:0]];
  assign replay_pop  = walk_start;
  assign walk_read   = walk_active_q && slot_undo_go_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_row_q    <= '0;
      walk_first_q  <= '0;
    end else if (walk_start) begin
      walk_active_q <= 1'b1;
      walk_row_q    <= replay_head.last;
      walk_first_q  <= replay_head.first;
    end else if (walk_read) begin
      walk_active_q <= walk_row_q != walk_first_q;
      walk_row_q    <= walk_row_q - 1'b1;
    end
  end

  // Deadline of the replay being walked
  logic [DeadlineWidth-1:0] walk_deadline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_deadline_q <= '0;
    end else if (walk_start) begin
      walk_deadline_q <= replay_head.deadline;
    end else if (walk_deadline_q != '0) begin
      walk_deadline_q <= walk_deadline_q - 1'b1;
    end
  end

  // Rows
  logic                write_ready;
  logic [RowWidth-1:0] read_data;

  ptr_ram_nr1w #(
      .Depth    (RingRows),
      .Width    (RowWidth),
      .ReadPorts(1),
      .Banks    (4)
  ) u_rows (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_req_i  (walk_read),
      .rd_addr_i (walk_row_q),
      .rd_data_o (read_data),
      .wr_valid_i(append),
      .wr_ready_o(write_ready),
      .wr_addr_i (head_q),
      .wr_data_i (append_row)
  );

  // Restore writes, a cycle after each read
  logic      restore_valid_q;
  undo_row_t restore_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= walk_read;
    end
  end

  assign restore_row = undo_row_t'(read_data);
  assign undo_slot_restore_o = restore_valid_q ? restore_row.valid : '0;
  assign undo_slot_entry_o = restore_row.entry;

  // Ingress hold near the end of a fence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undo_slot_hold_o <= 1'b0;
    end else begin
      undo_slot_hold_o <= 1'b0;
      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        if (replay_live_q[index] && 32'(replay_q[index].deadline) <= DeadlineGuard) begin
          undo_slot_hold_o <= 1'b1;
        end
      end
      if (walk_active_q && 32'(walk_deadline_q) <= DeadlineGuard) begin
        undo_slot_hold_o <= 1'b1;
      end
    end
  end

  // Checker view of the list and the ring. An append must never reach the
  // oldest row still waiting to be replayed.
  logic                   replay_full;
  logic                   ring_overrun;
  logic [RowPtrWidth-1:0] protect_row;

  assign replay_full = ((replay_write_q - replay_read_q) == ReplayPtrWidth'(ReplayDepth))
      && !replay_pop;
  assign protect_row = walk_active_q ? walk_first_q : replay_head.first;
  assign ring_overrun = append && (walk_active_q || (|replay_live_q)) && (head_q == protect_row);

endmodule

// In-order buffer with a flop front, a two-bank RAM behind it and a tail cut
//
// Each push takes the next position, and the oldest entries sit in a flop front whose first
// entry is the head. A push goes straight to the front while nothing waits behind it, else
// through a two-entry write queue into bank position[0], or from the queue to the front when the
// front reaches it first. Bank b is written in cycles of phase b and read in the others, so one
// write and one read per cycle fit on single-port RAMs, and a cut drops every entry at or above
// a position wherever it sits.
module ptr_dec_buf #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned FrontDepth = 4,
    localparam int unsigned PosWidth = $clog2(Depth) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [Width-1:0] push_data_i,

    input logic                cut_i,
    input logic [PosWidth-1:0] cut_pos_i,

    output logic                head_valid_o,
    output logic [   Width-1:0] head_data_o,
    output logic [PosWidth-1:0] head_pos_o,
    input  logic                pop_i,

    // Head after this edge, for a user that registers what the next cycle offers
    output logic head_valid_next_o,

    // The entry that will follow the head after this edge, or be the head of an empty front,
    // leaving out a cut in the same cycle
    output logic             next_valid_o,
    output logic             next_from_push_o,
    output logic [Width-1:0] next_data_o,

    output logic [PosWidth-1:0] tail_pos_o,
    output logic                empty_o,
    output logic                empty_next_o
);

  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned RowWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned FrontIndexWidth = $clog2(FrontDepth);
  localparam int unsigned FrontCountWidth = $clog2(FrontDepth + 1);
  localparam int unsigned QueueDepth = 2;

  if (Depth < 4 || (Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $error("ptr_dec_buf needs a power-of-two Depth of at least 4");
  end
  if (FrontDepth < 4 || (FrontDepth & (FrontDepth - 1)) != 0) begin : g_bad_front
    $error("ptr_dec_buf needs a power-of-two FrontDepth of at least 4");
  end

  // Positions
  logic [PosWidth-1:0] tail_pos_q;
  logic [PosWidth-1:0] head_pos_q;
  logic [PosWidth-1:0] tail_pos_d;
  logic [PosWidth-1:0] head_pos_d;

  // Front
  logic [FrontDepth-1:0][Width-1:0] front_data_q;
  logic [FrontIndexWidth-1:0] front_first_q;
  logic [FrontCountWidth-1:0] front_count_q;
  logic [FrontIndexWidth-1:0] front_first_d;
  logic [FrontCountWidth-1:0] front_count_d;

  // Write queue, holding positions tail - count to tail - 1
  logic [QueueDepth-1:0][Width-1:0] queue_data_q;
  logic [1:0] queue_count_q;
  logic [1:0] queue_count_d;

  // Banks and phase
  logic phase_q;
  logic read_pending_q;
  logic read_bank_q;
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  logic [1:0][RowWidth-1:0] bank_addr;
  logic [1:0][Width-1:0] bank_rdata;

  // Back state
  logic [PosWidth-1:0] read_pos;
  logic [PosWidth-1:0] queue_pos;
  logic [PosWidth-1:0] stored_count;
  logic back_empty;
  logic write_fire;
  logic read_fire;
  logic move;
  logic front_room;
  logic land;
  logic direct;

  assign read_pos = head_pos_q + PosWidth'(front_count_q) + PosWidth'(read_pending_q);
  assign queue_pos = tail_pos_q - PosWidth'(queue_count_q);
  assign stored_count = queue_pos - read_pos;
  assign back_empty = read_pos == tail_pos_q;

  // Room is judged without this cycle's pop, to keep the ready off the front write path
  assign front_room = 32'(front_count_q) + 32'(read_pending_q) < FrontDepth;

  assign move = (queue_count_q != '0) && (queue_pos == read_pos) && front_room;
  assign write_fire = (queue_count_q != '0) && (queue_pos[0] == phase_q) && !move;
  assign read_fire = (stored_count != '0) && (read_pos[0] != phase_q) && front_room;
  assign land = read_pending_q;
  assign direct = push_i && back_empty && front_room;

  // Bank ports
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (bank == int'(phase_q)) begin
        bank_req[bank]  = write_fire;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = RowWidth'(queue_pos[PosWidth-2:1]);
      end else begin
        bank_req[bank]  = read_fire;
        bank_we[bank]   = 1'b0;
        bank_addr[bank] = RowWidth'(read_pos[PosWidth-2:1]);
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    ptr_ram_1p #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(queue_data_q[0]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Next pointers and counts
  logic [FrontCountWidth-1:0] front_kept;
  logic [FrontIndexWidth-1:0] land_slot;
  logic [FrontIndexWidth-1:0] direct_slot;
  logic [1:0] queue_kept;
  logic [PosWidth-1:0] cut_front_room;
  logic [PosWidth-1:0] cut_queue_room;

  always_comb begin
    head_pos_d = head_pos_q + PosWidth'(pop_i);
    front_first_d = front_first_q + FrontIndexWidth'(pop_i);
    front_kept = front_count_q - FrontCountWidth'(pop_i);
    // The first free slot does not depend on the pop, so the write decode stays off it
    land_slot = front_first_q + FrontIndexWidth'(front_count_q);
    direct_slot = land_slot + FrontIndexWidth'(land);
    front_count_d = front_kept + FrontCountWidth'(land) + FrontCountWidth'(direct || move);

    queue_kept = queue_count_q - 2'(write_fire || move);
    queue_count_d = queue_kept + 2'(push_i && !direct);
    tail_pos_d = tail_pos_q + PosWidth'(push_i);

    // Cut, every position at or above cut_pos_i goes
    cut_front_room = cut_pos_i - head_pos_d;
    cut_queue_room = cut_pos_i - (queue_pos + PosWidth'(write_fire || move));
    if (cut_i) begin
      tail_pos_d = cut_pos_i;
      if (cut_front_room < PosWidth'(front_count_d)) begin
        front_count_d = FrontCountWidth'(cut_front_room);
      end
      if (cut_queue_room[PosWidth-1]) begin
        queue_count_d = '0;
      end else if (cut_queue_room < PosWidth'(queue_kept)) begin
        queue_count_d = 2'(cut_queue_room);
      end else begin
        queue_count_d = queue_kept;
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_pos_q <= '0;
      head_pos_q <= '0;
      front_first_q <= '0;
      front_count_q <= '0;
      queue_count_q <= '0;
      phase_q <= 1'b0;
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      tail_pos_q <= tail_pos_d;
      head_pos_q <= head_pos_d;
      front_first_q <= front_first_d;
      front_count_q <= front_count_d;
      queue_count_q <= queue_count_d;
      phase_q <= !phase_q;
      read_pending_q <= read_fire && !(cut_i && ((read_pos - cut_pos_i) < PosWidth'(Depth)));
      if (read_fire) begin
        read_bank_q <= read_pos[0];
      end
    end
  end

  // Front data
  always_ff @(posedge clk_i) begin
    if (land) begin
      front_data_q[land_slot] <= bank_rdata[read_bank_q];
    end
    if (direct) begin
      front_data_q[direct_slot] <= push_data_i;
    end
    if (move) begin
      front_data_q[direct_slot] <= queue_data_q[0];
    end
  end

  // Write queue data, entry 0 is the oldest
  always_ff @(posedge clk_i) begin
    if (write_fire || move) begin
      queue_data_q[0] <= queue_data_q[1];
    end
    if (push_i && !direct) begin
      queue_data_q[queue_kept[0]] <= push_data_i;
    end
  end

  // Next entry. Writes into the front go behind every entry it keeps, so the second entry
  // stays where it is, and a front of one or none takes the landing entry before the direct one.
  // When the next entry can only be this cycle's push, the user takes push_data_i itself, which
  // keeps the push data off the selects here.
  logic [FrontIndexWidth-1:0] second_slot;
  logic                       second_kept;

  assign second_slot = front_first_q + FrontIndexWidth'(1);
  assign second_kept = 32'(front_count_q) >= 2;

  assign next_valid_o = second_kept || land || direct || move;
  assign next_from_push_o = !second_kept && !land && !move;

  always_comb begin
    if (second_kept) begin
      next_data_o = front_data_q[second_slot];
    end else if (land) begin
      next_data_o = bank_rdata[read_bank_q];
    end else begin
      next_data_o = queue_data_q[0];
    end
  end

  assign head_valid_o = front_count_q != '0;
  assign head_data_o = front_data_q[front_first_q];
  assign head_pos_o = head_pos_q;
  assign head_valid_next_o = front_count_d != '0;
  assign tail_pos_o = tail_pos_q;
  assign empty_o = tail_pos_q == head_pos_q;

  // Empty after this edge, from flops and the late push, pop and cut alone
  logic one_left;
  logic cut_at_head;
  logic cut_at_second;

  assign one_left = tail_pos_q - head_pos_q == PosWidth'(1);
  assign cut_at_head = cut_pos_i == head_pos_q;
  assign cut_at_second = cut_pos_i == head_pos_q + PosWidth'(1);
  assign empty_next_o = cut_i ? (pop_i ? cut_at_second : cut_at_head)
      : (!push_i && (empty_o || (one_left && pop_i)));

endmodule

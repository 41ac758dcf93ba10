// Assertions for the egress and notice buffer
module ptr_dec_buf_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    localparam int unsigned PosWidth = $clog2(Depth) + 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                push_i,
    input logic                cut_i,
    input logic [PosWidth-1:0] cut_pos_i,
    input logic                head_valid_o,
    input logic [   Width-1:0] head_data_o,
    input logic [PosWidth-1:0] head_pos_o,
    input logic                pop_i,
    input logic [PosWidth-1:0] tail_pos_o,
    input logic                empty_o,
    input logic [         1:0] queue_kept,
    input logic                direct
);

  logic [PosWidth-1:0] level;
  logic [PosWidth-1:0] cut_keep;
  logic [PosWidth-1:0] head_next;

  assign level = tail_pos_o - head_pos_o;
  assign head_next = head_pos_o + PosWidth'(pop_i);
  assign cut_keep = cut_pos_i - head_next;

  // Level and write queue bounds
  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level) <= Depth);

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(level) < Depth);

  queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !direct |-> queue_kept < 2'd2);

  // Head
  pop_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  head_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> !$isunknown(
      head_data_o
  ));

  head_only_when_filled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> !empty_o);

  // A cut removes only entries still in the buffer and comes without a push
  cut_without_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> !push_i);

  cut_inside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> cut_keep <= tail_pos_o - head_next);

endmodule

bind ptr_dec_buf ptr_dec_buf_chk #(
    .Width(Width),
    .Depth(Depth)
) u_ptr_dec_buf_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .cut_i       (cut_i),
    .cut_pos_i   (cut_pos_i),
    .head_valid_o(head_valid_o),
    .head_data_o (head_data_o),
    .head_pos_o  (head_pos_o),
    .pop_i       (pop_i),
    .tail_pos_o  (tail_pos_o),
    .empty_o     (empty_o),
    .queue_kept  (queue_kept),
    .direct      (direct)
);

// Reject notice builder, queue and beat formatter
//
// The reasons of the open message are kept as one nibble per entry, since entry reasons are
// the twelve codes 0x10 to 0x1b. When the message ends its header word and nibbles go into a
// notice buffer that puts a pushed notice at its head in the next cycle, so a notice can leave
// at t_last + 7. The formatter cuts the head notice into beats and derives the bitmap from the
// nibbles. Reason words cover at most 256 entries, however large the count field is.
module ptr_dec_ntc
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                                dec_ntc_clear_i,
    input logic           [LaneCount-1:0]                      dec_ntc_write_i,
    input logic           [LaneCount-1:0][EntryIndexWidth-1:0] dec_ntc_index_i,
    input logic           [LaneCount-1:0][                7:0] dec_ntc_reason_i,
    input logic                                                dec_ntc_push_i,
    input notice_header_t                                      dec_ntc_header_i,

    output logic                     ntc_tvalid_o,
    input  logic                     ntc_tready_i,
    output logic [  NoticeWidth-1:0] ntc_tdata_o,
    output logic [NoticeWidth/8-1:0] ntc_tkeep_o,
    output logic                     ntc_tlast_o,
    output logic                     ntc_dec_done_o
);

  localparam int unsigned NibbleWidth = 4;
  localparam int unsigned ReasonWords = MaxEntries / LaneBytes;
  localparam int unsigned HeadWords = 3;
  localparam int unsigned StoredWords = HeadWords + ReasonWords;
  localparam int unsigned LaneShift = $clog2(LaneCount);
  localparam int unsigned WordWidth = CountWidth + 2;
  localparam int unsigned ReasonShift = $clog2(LaneBytes);
  localparam logic [3:0] EntryReasonHigh = 4'h1;

  typedef logic [MaxEntries-1:0][NibbleWidth-1:0] nibbles_t;

  typedef struct packed {
    nibbles_t       nibbles;
    notice_header_t header;
  } notice_rec_t;

  // Nibbles of the open message
  nibbles_t nibbles_q;
  nibbles_t nibbles_d;

  always_comb begin
    nibbles_d = dec_ntc_clear_i ? '0 : nibbles_q;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (dec_ntc_write_i[lane]) begin
        nibbles_d[dec_ntc_index_i[lane]] = dec_ntc_reason_i[lane][3:0] + 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nibbles_q <= '0;
    end else if (dec_ntc_clear_i || (dec_ntc_write_i != '0)) begin
      nibbles_q <= nibbles_d;
    end
  end

  // Notice queue
  notice_rec_t                         push_rec;
  notice_rec_t                         head_rec;
  logic                                head_valid;
  logic                                head_pop;
  logic        [$clog2(NoticeDepth):0] unused_head_pos;
  logic        [$clog2(NoticeDepth):0] unused_tail_pos;
  logic                                unused_empty;

  assign push_rec.nibbles = nibbles_d;
  assign push_rec.header  = dec_ntc_header_i;

  ptr_dec_buf #(
      .Width($bits(notice_rec_t)),
      .Depth(NoticeDepth)
  ) u_notice_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (dec_ntc_push_i),
      .push_data_i (push_rec),
      .cut_i       (1'b0),
      .cut_pos_i   ('0),
      .head_valid_o(head_valid),
      .head_data_o (head_rec),
      .head_pos_o  (unused_head_pos),
      .pop_i       (head_pop),
      .tail_pos_o  (unused_tail_pos),
      .empty_o     (unused_empty)
  );

  // Words of the head notice
  logic [StoredWords-1:0][LaneWidth-1:0] words;
  logic [CountWidth-1:0] reason_count;
  logic [WordWidth-1:0] word_count;
  logic [WordWidth-1:0] last_beat;

  always_comb begin
    words = '0;
    words[0] = head_rec.header;
    for (int entry = 0; entry < MaxEntries; entry++) begin
      logic [NibbleWidth-1:0] nibble;
      nibble = head_rec.nibbles[entry];
      words[1+entry/LaneWidth][entry%LaneWidth] = nibble != '0;
      if (nibble != '0) begin
        words[HeadWords+entry/LaneBytes][(entry%LaneBytes)*8+:8] = {EntryReasonHigh, nibble - 4'd1};
      end
    end
  end

  // One reason word per 16 entries, counting no entry past the 256th
  assign reason_count = (head_rec.header.count > CountWidth'(MaxEntries))
      ? CountWidth'(MaxEntries) : head_rec.header.count;
  assign word_count = WordWidth'(HeadWords)
      + ((WordWidth'(reason_count) + WordWidth'(LaneBytes - 1)) >> ReasonShift);
  assign last_beat = (word_count - WordWidth'(1)) >> LaneShift;

  // Beat formatter
  logic [WordWidth-1:0] beat_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [WordWidth-1:0] word;
      word = (beat_q << LaneShift) | WordWidth'(lane);
      if (word < WordWidth'(StoredWords)) begin
        ntc_tdata_o[lane*LaneWidth+:LaneWidth] = words[word];
      end else begin
        ntc_tdata_o[lane*LaneWidth+:LaneWidth] = '0;
      end
      ntc_tkeep_o[lane*LaneBytes+:LaneBytes] = {LaneBytes{word < word_count}};
    end
  end

  assign ntc_tvalid_o = head_valid;
  assign ntc_tlast_o = beat_q == last_beat;
  assign head_pop = head_valid && ntc_tready_i && ntc_tlast_o;
  assign ntc_dec_done_o = head_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (head_valid && ntc_tready_i) begin
      beat_q <= ntc_tlast_o ? '0 : beat_q + WordWidth'(1);
    end
  end

  logic unused_reason_high;
  always_comb begin
    unused_reason_high = ^{unused_head_pos, unused_tail_pos, unused_empty};
    for (int lane = 0; lane < LaneCount; lane++) begin
      unused_reason_high ^= ^dec_ntc_reason_i[lane][7:4];
    end
  end

endmodule

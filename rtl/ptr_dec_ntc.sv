// Reject notice builder, queue and beat formatter
//
// The reasons of the open message are kept as one nibble per entry, since entry reasons are
// the fourteen codes 0x10 to 0x1d. When the message ends its header word, its nibbles and the
// number of entries judged go into a notice buffer that puts a pushed notice at its head in
// the next cycle, so a notice can leave at t_last + 7. The formatter cuts the head notice into
// beats a cycle ahead, into the port registers. After the header word comes one byte string,
// the bitmap bytes and then one reason byte per entry judged, so each word is a bitmap word ORed
// with a window of two reason words shifted by the bitmap length.
module ptr_dec_ntc
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
#(
    parameter int unsigned Depth = 32,
    localparam int unsigned JudgedWidth = $clog2(MaxEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_pin_ni,

    input logic                                                  dec_ntc_clear_i,
    input logic           [  LaneCount-1:0]                      dec_ntc_write_i,
    input logic           [  LaneCount-1:0][EntryIndexWidth-1:0] dec_ntc_index_i,
    input logic           [  LaneCount-1:0][                7:0] dec_ntc_reason_i,
    input logic                                                  dec_ntc_push_i,
    input notice_header_t                                        dec_ntc_header_i,
    input logic           [JudgedWidth-1:0]                      dec_ntc_judged_i,

    output logic                     ntc_tvalid_o,
    input  logic                     ntc_tready_i,
    output logic [  NoticeWidth-1:0] ntc_tdata_o,
    output logic [NoticeWidth/8-1:0] ntc_tkeep_o,
    output logic                     ntc_tlast_o,
    output logic                     ntc_dec_done_o
);

  localparam int unsigned NibbleWidth = 4;
  localparam int unsigned ReasonWords = MaxEntries / LaneBytes;
  localparam int unsigned BitmapWords = MaxEntries / LaneWidth;
  localparam int unsigned ReasonIndexWidth = $clog2(ReasonWords);
  localparam int unsigned BitmapIndexWidth = $clog2(BitmapWords);
  localparam int unsigned BitmapBytes = MaxEntries / 8;
  localparam int unsigned StringBytes = BitmapBytes + MaxEntries;
  localparam int unsigned NoticeWords = 1 + (StringBytes + LaneBytes - 1) / LaneBytes;
  localparam int unsigned LaneShift = $clog2(LaneCount);
  localparam int unsigned WordWidth = $clog2(NoticeWords + LaneCount) + 1;
  localparam int unsigned ByteShift = $clog2(LaneBytes);
  localparam int unsigned OffsetWidth = $clog2(StringBytes + LaneBytes) + 2;
  localparam int unsigned WindowWidth = 2 * LaneBytes * NibbleWidth;
  localparam logic [3:0] EntryReasonHigh = 4'h1;

  typedef logic [MaxEntries-1:0][NibbleWidth-1:0] nibbles_t;

  typedef struct packed {
    logic [JudgedWidth-1:0] judged;
    nibbles_t nibbles;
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
  notice_rec_t                   push_rec;
  notice_rec_t                   head_rec;
  logic                          head_valid;
  logic                          head_pop;
  logic        [$clog2(Depth):0] unused_head_pos;
  logic        [$clog2(Depth):0] unused_tail_pos;
  logic                          unused_empty;
  logic                          unused_empty_next;
  logic                          next_valid;
  logic                          next_from_push;
  notice_rec_t                   next_stored;
  notice_rec_t                   next_rec;

  assign push_rec.judged = dec_ntc_judged_i;
  assign push_rec.nibbles = nibbles_d;
  assign push_rec.header = dec_ntc_header_i;
  assign next_rec = next_from_push ? push_rec : next_stored;

  ptr_dec_buf #(
      .Width($bits(notice_rec_t)),
      .Depth(Depth)
  ) u_notice_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (dec_ntc_push_i),
      .push_data_i     (push_rec),
      .cut_i           (1'b0),
      .cut_pos_i       ('0),
      .head_valid_o    (head_valid),
      .head_data_o     (head_rec),
      .head_pos_o      (unused_head_pos),
      .pop_i           (head_pop),
      .next_valid_o    (next_valid),
      .next_from_push_o(next_from_push),
      .next_data_o     (next_stored),
      .tail_pos_o      (unused_tail_pos),
      .empty_o         (unused_empty),
      .empty_next_o    (unused_empty_next)
  );

  // One word of the byte string. Byte s is bitmap byte s below the bitmap length and reason
  // byte s minus that length above it.
  function automatic logic [LaneWidth-1:0] string_word(
      input logic [WordWidth-1:0] index, input logic [OffsetWidth-1:0] shift,
      input logic [BitmapWords-1:0][LaneWidth-1:0] bitmap,
      input logic [ReasonWords-1:0][LaneBytes*NibbleWidth-1:0] reasons);
    logic [LaneWidth-1:0] word;
    logic signed [OffsetWidth:0] offset;
    logic signed [OffsetWidth:0] low_word;
    logic [ByteShift-1:0] skew;
    logic [WindowWidth-1:0] window;
    word = '0;
    if (index < WordWidth'(BitmapWords)) begin
      word = bitmap[index[BitmapIndexWidth-1:0]];
    end

    // The reason bytes start shift bytes into the string. The word index is cut to the array's
    // width after the range test, so no read can pass the end of the array.
    offset = $signed({1'b0, OffsetWidth'(index) << ByteShift}) - $signed({1'b0, shift});
    low_word = offset >>> ByteShift;
    skew = offset[ByteShift-1:0];
    window = '0;
    for (int half = 0; half < 2; half++) begin
      logic signed [OffsetWidth:0] source;
      source = low_word + (OffsetWidth + 1)'(half);
      if (source >= 0 && source < (OffsetWidth + 1)'(ReasonWords)) begin
        window[half*LaneBytes*NibbleWidth+:LaneBytes*NibbleWidth] =
            reasons[source[ReasonIndexWidth-1:0]];
      end
    end
    window = window >> (skew * NibbleWidth);
    for (int index_byte = 0; index_byte < LaneBytes; index_byte++) begin
      logic [NibbleWidth-1:0] nibble;
      nibble = window[index_byte*NibbleWidth+:NibbleWidth];
      if (nibble != '0) begin
        word[index_byte*8+:8] = {EntryReasonHigh, nibble - 4'd1};
      end
    end
    return word;
  endfunction

  typedef struct packed {
    logic last;
    logic [NoticeWidth/8-1:0] keep;
    logic [NoticeWidth-1:0] data;
  } notice_beat_t;

  // Beat number beat of a notice. Entries past the judged ones hold no nibble, so their bits and
  // bytes are already zero.
  function automatic notice_beat_t format_beat(input notice_rec_t rec,
                                               input logic [WordWidth-1:0] beat);
    notice_beat_t out;
    logic [BitmapWords-1:0][LaneWidth-1:0] bitmap_words;
    logic [ReasonWords-1:0][LaneBytes*NibbleWidth-1:0] reason_words;
    logic [OffsetWidth-1:0] bitmap_bytes;
    logic [OffsetWidth-1:0] string_bytes;
    logic [WordWidth-1:0] word_count;
    for (int entry = 0; entry < MaxEntries; entry++) begin
      bitmap_words[entry/LaneWidth][entry%LaneWidth] = rec.nibbles[entry] != '0;
      reason_words[entry/LaneBytes][(entry%LaneBytes)*NibbleWidth+:NibbleWidth] =
          rec.nibbles[entry];
    end
    bitmap_bytes = (OffsetWidth'(rec.judged) + OffsetWidth'(7)) >> 3;
    string_bytes = bitmap_bytes + OffsetWidth'(rec.judged);
    word_count = WordWidth'(1)
        + WordWidth'((string_bytes + OffsetWidth'(LaneBytes - 1)) >> ByteShift);
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [WordWidth-1:0] word;
      word = (beat << LaneShift) | WordWidth'(lane);
      if (word == '0) begin
        out.data[lane*LaneWidth+:LaneWidth] = rec.header;
      end else if (word < word_count) begin
        out.data[lane*LaneWidth+:LaneWidth] =
            string_word(word - WordWidth'(1), bitmap_bytes, bitmap_words, reason_words);
      end else begin
        out.data[lane*LaneWidth+:LaneWidth] = '0;
      end
      out.keep[lane*LaneBytes+:LaneBytes] = {LaneBytes{word < word_count}};
    end
    out.last = beat == (word_count - WordWidth'(1)) >> LaneShift;
    return out;
  endfunction

  // Port registers. Each holds the beat of the head notice that the next cycle offers: the same
  // beat while it waits, the next beat of the head, or the first beat of the notice behind it.
  // Both candidates are formatted ahead, so the ready only picks between them.
  logic         [    WordWidth-1:0] beat_q;
  logic                             valid_q;
  logic                             last_q;
  logic         [  NoticeWidth-1:0] data_q;
  logic         [NoticeWidth/8-1:0] keep_q;
  notice_beat_t                     head_next_beat;
  notice_beat_t                     next_first_beat;
  logic                             advance;

  assign head_next_beat = format_beat(head_rec, beat_q + WordWidth'(1));
  assign next_first_beat = format_beat(next_rec, '0);
  assign advance = valid_q && ntc_tready_i;

  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (!rst_ni) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (!valid_q || advance) begin
      if (valid_q && !last_q) begin
        last_q <= head_next_beat.last;
      end else begin
        valid_q <= next_valid;
        last_q  <= next_valid && next_first_beat.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!valid_q || advance) begin
      if (valid_q && !last_q) begin
        data_q <= head_next_beat.data;
        keep_q <= head_next_beat.keep;
      end else begin
        data_q <= next_first_beat.data;
        keep_q <= next_first_beat.keep;
      end
    end
  end

  assign ntc_tvalid_o = valid_q;
  assign ntc_tdata_o = data_q;
  assign ntc_tkeep_o = keep_q;
  assign ntc_tlast_o = last_q;
  assign head_pop = advance && last_q;
  assign ntc_dec_done_o = head_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (advance) begin
      beat_q <= last_q ? '0 : beat_q + WordWidth'(1);
    end
  end

  logic unused_reason_high;
  always_comb begin
    unused_reason_high = ^{
      unused_head_pos, unused_tail_pos, unused_empty, unused_empty_next, head_valid
    };
    for (int lane = 0; lane < LaneCount; lane++) begin
      unused_reason_high ^= ^dec_ntc_reason_i[lane][7:4];
    end
  end

endmodule

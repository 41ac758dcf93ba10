// Message boundaries at the ingress, followed at the edge itself while judging runs behind
class ptr_model_framer;

  bit open;
  bit discarding;
  bit discard_to_last;
  int expected_beats;
  int beats_seen;
  int count;

  function new();
    clear();
  endfunction

  function void clear();
    open = 1'b0;
    discarding = 1'b0;
    discard_to_last = 1'b0;
    expected_beats = 0;
    beats_seen = 0;
    count = 0;
  endfunction

  // Keep of beat index: all ones but in the last expected beat
  function bit [KeepWidth-1:0] keep_of(int index);
    bit [KeepWidth-1:0] keep;
    int lanes;
    if (index < expected_beats - 1) return '1;
    lanes = count + 1 - (expected_beats - 1) * LaneCount;
    keep = '0;
    for (int i = 0; i < lanes * 16; i++) keep[i] = 1'b1;
    return keep;
  endfunction

  function bit framing_ok(int index, bit [KeepWidth-1:0] keep, bit last);
    return (last == (index == expected_beats - 1)) && (keep == keep_of(index));
  endfunction

  function void beat(bit [DataWidth-1:0] data, bit [KeepWidth-1:0] keep, bit last);
    bit [7:0] msg_type;
    bit count_ok;
    if (discard_to_last) begin
      if (last) discard_to_last = 1'b0;
      return;
    end

    // Header: a type or count error discards up to tlast
    if (!open) begin
      msg_type = data[7:0];
      count = int'(data[31:16]);
      case (msg_type)
        TypeNewOrder, TypeReplace: count_ok = count == 1;
        TypeCancel, TypeMassCancel: count_ok = count == 0;
        TypeMassQuote: count_ok = count >= 1 && count <= MaxEntries;
        default: count_ok = 1'b0;
      endcase
      if (!count_ok) begin
        open = !last;
        discarding = !last;
        return;
      end
      expected_beats = (count + LaneCount) / LaneCount;
      if (!framing_ok(0, keep, last)) begin
        discard_to_last = !last;
        return;
      end
      beats_seen = 1;
      open = beats_seen != expected_beats;
      return;
    end

    if (discarding) begin
      if (last) begin
        open = 1'b0;
        discarding = 1'b0;
      end
      return;
    end
    if (!framing_ok(beats_seen, keep, last)) begin
      open = 1'b0;
      discard_to_last = !last;
      return;
    end
    beats_seen++;
    if (beats_seen == expected_beats) open = 1'b0;
  endfunction

  // Kill abort of an open message, the rest discarded up to tlast
  function void abort();
    if (!open || discarding) return;
    open = 1'b0;
    discard_to_last = 1'b1;
  endfunction

  // For the marker rule a message being discarded counts as open
  function bit busy();
    return open || discard_to_last;
  endfunction

endclass

// Market-data reference-price table, kept as the records and clears at their edges
class ptr_model_md;

  // Records kept for every view still to come: the newest few of each instrument
  localparam longint KeepEdges = 64;
  localparam int ClearsKept = 32;

  typedef struct {
    longint taken_at;
    bit valid;
    bit signed [31:0] price;
    longint stamp;
  } md_record_t;

  // Age counter: a unit of 2^unit_log2 cycles, saturating at stamp_limit
  int unsigned unit_log2;
  longint stamp_limit;

  md_record_t history[int][$];
  longint clear_edges[$];
  longint reset_clear;
  bit known;

  function new();
    unit_log2 = 14;
    stamp_limit = 64'h7fff_ffff;
    clear();
    known = 1'b0;
  endfunction

  function void clear();
    history.delete();
    clear_edges.delete();
    reset_clear = -1;
  endfunction

  // Reset acts as a clear at r - 1, r being the edge at which the internal reset ends
  function void reset_at(longint c);
    clear();
    clear_edges.push_back(c);
    reset_clear = c;
    known = 1'b1;
  endfunction

  function void clear_at(longint c);
    clear_edges.push_back(c);
    while (clear_edges.size() > ClearsKept) void'(clear_edges.pop_front());
  endfunction

  // C(t): 0 at c + 1 after the last clear c before t, one more every unit, stopping at the limit
  function longint counter(longint t);
    longint start;
    longint units;
    start = -1;
    foreach (clear_edges[i]) begin
      if (clear_edges[i] <= t - 1 && clear_edges[i] + 1 > start) start = clear_edges[i] + 1;
    end
    if (start < 0) return 0;
    units = (t - start) >>> unit_log2;
    return (units > stamp_limit) ? stamp_limit : units;
  endfunction

  // Records up to this edge are erased for a beat accepted at t
  function longint erased_through(longint t);
    longint through;
    through = -1000;
    foreach (clear_edges[i]) begin
      if (clear_edges[i] <= t && clear_edges[i] + 1 > through) through = clear_edges[i] + 1;
    end
    return through;
  endfunction

  // A record taken at edge m, stamped with C(m)
  function void take(longint m, int instrument, bit valid, bit signed [31:0] price);
    md_record_t record;
    record = '{taken_at: m, valid: valid, price: price, stamp: counter(m)};
    history[instrument].push_back(record);
    while (history[instrument].size() > 1 && history[instrument][1].taken_at <= m - KeepEdges) begin
      void'(history[instrument].pop_front());
    end
  endfunction

  // The word that an entry of a beat accepted at t sees: the records up to t - 1, less those
  // that a clear applied up to t erased
  function bit view(int instrument, longint t, output bit signed [31:0] price,
                    output longint stamp);
    price = '0;
    stamp = 0;
    if (!history.exists(instrument)) return 1'b0;
    for (int i = history[instrument].size() - 1; i >= 0; i--) begin
      md_record_t record;
      record = history[instrument][i];
      if (record.taken_at > t - 1) continue;
      if (record.taken_at <= erased_through(t) || !record.valid) return 1'b0;
      price = record.price;
      stamp = record.stamp;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fresh: valid, the counter below its limit and the age at most the maximum age
  function bit fresh(int instrument, longint t, longint max_age, output bit signed [31:0] price);
    longint stamp;
    longint now_count;
    if (!view(instrument, t, price, stamp)) return 1'b0;
    now_count = counter(t);
    return now_count < stamp_limit && now_count - stamp <= max_age;
  endfunction

  // md_tready_o at edge n: low up to r + 128 after a reset, and from c + 2 to c + 129 after a
  // clear applied at c
  function bit ready(longint n);
    if (reset_clear >= 0 && n <= reset_clear + 1 + MdSweepEdges) return 1'b0;
    foreach (clear_edges[i]) begin
      if (clear_edges[i] != reset_clear && n >= clear_edges[i] + 2 &&
          n <= clear_edges[i] + 1 + MdSweepEdges)
        return 1'b0;
    end
    return 1'b1;
  endfunction

endclass

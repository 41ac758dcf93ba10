// Update stores of the instrument table banks, for the store hold of ingress ready
class ptr_model_instrument_store;

  localparam int Banks = 4;
  localparam int HoldAt = 7;

  // Per bank, oldest first, the lanes that have written each update
  bit [LaneCount-1:0] store[Banks][$];
  int level_max;

  // Instrument read per lane by the beat accepted at an edge, -1 for none
  int reads_at[longint][LaneCount];
  int joins_at[longint][$];
  int level_after[longint];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (store[b]) store[b].delete();
    level_max = 0;
    reads_at.delete();
    joins_at.delete();
    level_after.delete();
  endfunction

  function void beat_reads(longint t, int instruments[LaneCount]);
    reads_at[t] = instruments;
  endfunction

  function void add_update(int bank, longint x);
    joins_at[x].push_back(bank);
  endfunction

  function int lane_read(longint t, int lane);
    if (!reads_at.exists(t)) return -1;
    return reads_at[t][lane];
  endfunction

  // Cycle n ends at edge n: lanes write around their new-row reads, then updates join
  function void step(longint n);
    int new_bank[LaneCount];
    int level;
    for (int lane = 0; lane < LaneCount; lane++) begin
      int now_read;
      now_read = lane_read(n - 1, lane);
      new_bank[lane] = -1;
      if (now_read >= 0 && now_read != lane_read(n - 2, lane)) new_bank[lane] = now_read % Banks;
    end
    for (int b = 0; b < Banks; b++) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (new_bank[lane] == b) continue;
        for (int i = 0; i < store[b].size(); i++) begin
          if (!store[b][i][lane]) begin
            store[b][i][lane] = 1'b1;
            break;
          end
        end
      end
      while (store[b].size() > 0 && store[b][0] == '1) void'(store[b].pop_front());
    end
    if (joins_at.exists(n)) begin
      for (int i = 0; i < joins_at[n].size(); i++) store[joins_at[n][i]].push_back('0);
      joins_at.delete(n);
    end
    level = 0;
    foreach (store[b]) if (store[b].size() > level) level = store[b].size();
    if (level > level_max) level_max = level;
    level_after[n] = level;
    if (level_after.exists(n - 16)) level_after.delete(n - 16);
    if (reads_at.exists(n - 4)) reads_at.delete(n - 4);
  endfunction

  // The rule reads the store at the edge that starts the cycle, which is either side of it,
  // so a cycle is certain only when both agree
  // The hold reads the levels after the edge that starts the cycle
  function bit hold_certain(longint e);
    return level_after.exists(e) && level_after[e] >= HoldAt;
  endfunction

  function bit hold_possible(longint e);
    return hold_certain(e);
  endfunction

endclass

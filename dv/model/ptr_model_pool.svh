// Quote-slot write pool, stepped once per edge, for the pool hold of ingress ready
class ptr_model_pool;

  localparam int Copies = LaneCount + 1;
  localparam int PoolSize = (LaneCount > 1) ? 80 : 32;
  localparam int BankCount = SlotBankCount;
  localparam int HoldAbove = 9 * LaneCount + 8;
  localparam longint ReadWindow = 5;
  localparam longint WriteDelay = 6;

  // Pool entries
  bit live[PoolSize];
  longint entry_key[PoolSize];
  int entry_bank[PoolSize];
  bit pending[PoolSize][Copies];
  int pointer[BankCount];
  int live_in_bank[BankCount];
  int live_total;

  // Lane reads by acceptance edge (bank per lane, -1 for none) and writes by edge
  int reads_at[longint][LaneCount];
  int read_count_at[longint];
  pool_write_t writes_at[longint][$];

  // Bank the report copy reads in the cycle that ends at an edge, for a report or a peek
  int report_read_at[longint];

  // Count after each recent edge
  int count_after[longint];
  int count_max;
  bit overflowed;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (live[i]) begin
      live[i] = 1'b0;
      for (int c = 0; c < Copies; c++) pending[i][c] = 1'b0;
    end
    foreach (pointer[b]) begin
      pointer[b] = 0;
      live_in_bank[b] = 0;
    end
    live_total = 0;
    reads_at.delete();
    read_count_at.delete();
    writes_at.delete();
    report_read_at.delete();
    count_after.delete();
    count_max  = 0;
    overflowed = 1'b0;
  endfunction

  // Reads of the beat accepted at t, lane by lane
  function void beat_reads(longint t, int banks[LaneCount]);
    int count;
    count = 0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      reads_at[t][lane] = banks[lane];
      if (banks[lane] >= 0) count++;
    end
    read_count_at[t] = count;
  endfunction

  // Slot writes of the beat accepted at t, in lane order, land at edge t + 6
  function void beat_writes(longint t, pool_write_t writes[$]);
    foreach (writes[i]) writes_at[t+WriteDelay].push_back(writes[i]);
  endfunction

  // A report's or a restore's write that lands at edge w, behind the writes already queued there
  function void slot_write(longint w, pool_write_t write);
    writes_at[w].push_back(write);
  endfunction

  function bit lane_reads_bank(longint t, int lane, int bank);
    if (!reads_at.exists(t)) return 1'b0;
    return reads_at[t][lane] == bank;
  endfunction

  // The cycle that ends at edge x: drains, then the writes of edge x, then the count after x
  function void step(longint x);
    bit written[PoolSize];
    bit was_live[PoolSize];
    int opened[longint];
    int live_count;

    // Nothing live and nothing to write: only the count moves
    if (live_total == 0 && !writes_at.exists(x)) begin
      count_reads(x, 0);
      return;
    end
    foreach (live[i]) begin
      was_live[i] = live[i];
      written[i]  = 1'b0;
    end

    // Writes of edge x go to their slot's live entry, or to one opened at this edge. A slot is
    // its set and way, whichever key holds it.
    if (writes_at.exists(x)) begin
      pool_write_t writes[$];
      writes = writes_at[x];
      foreach (writes[w]) begin
        longint key;
        int found;
        key   = writes[w].key;
        found = -1;
        for (int i = 0; i < PoolSize; i++) begin
          if (was_live[i] && entry_key[i] == key) begin
            found = i;
            break;
          end
        end
        if (found < 0 && opened.exists(key)) found = opened[key];
        if (found < 0) begin
          for (int i = 0; i < PoolSize; i++) begin
            if (!was_live[i] && !written[i]) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            overflowed = 1'b1;
            continue;
          end
          opened[key] = found;
          entry_key[found] = key;
          entry_bank[found] = writes[w].bank;
        end
        written[found] = 1'b1;
      end
      writes_at.delete(x);
    end

    // Each bank drains one entry into the copies free for it, those not reading it this cycle
    for (int b = 0; b < BankCount; b++) begin
      bit free[Copies];
      if (live_in_bank[b] == 0) continue;
      for (int lane = 0; lane < LaneCount; lane++) free[lane] = !lane_reads_bank(x - 1, lane, b);
      free[LaneCount] = !(report_read_at.exists(x) && report_read_at[x] == b);
      for (int n = 0; n < PoolSize; n++) begin
        int i;
        bit drains;
        i = (pointer[b] + n) % PoolSize;
        if (!was_live[i] || entry_bank[i] != b) continue;
        drains = 1'b0;
        for (int c = 0; c < Copies; c++) if (pending[i][c] && free[c]) drains = 1'b1;
        if (!drains) continue;
        if (!written[i]) begin
          for (int c = 0; c < Copies; c++) if (free[c]) pending[i][c] = 1'b0;
        end
        pointer[b] = (i + 1) % PoolSize;
        break;
      end
    end

    // Written entries are pending in every copy
    live_count = 0;
    foreach (live_in_bank[b]) live_in_bank[b] = 0;
    for (int i = 0; i < PoolSize; i++) begin
      if (written[i]) for (int c = 0; c < Copies; c++) pending[i][c] = 1'b1;
      live[i] = 1'b0;
      for (int c = 0; c < Copies; c++) if (pending[i][c]) live[i] = 1'b1;
      if (live[i]) begin
        live_count++;
        live_in_bank[entry_bank[i]]++;
      end
    end
    live_total = live_count;
    count_reads(x, live_count);
  endfunction

  // Count after edge x: the reads of the last five beats and the live entries
  function void count_reads(longint x, int live_count);
    int reads;
    reads = 0;
    for (longint t = x - ReadWindow; t <= x - 1; t++) begin
      if (read_count_at.exists(t)) reads += read_count_at[t];
    end
    count_after[x] = reads + live_count;
    if (count_after[x] > count_max) count_max = count_after[x];

    // History kept for a few edges
    if (report_read_at.exists(x - 8)) report_read_at.delete(x - 8);
    if (count_after.exists(x - 8)) count_after.delete(x - 8);
    if (reads_at.exists(x - 8)) reads_at.delete(x - 8);
    if (read_count_at.exists(x - 8)) read_count_at.delete(x - 8);
  endfunction

  function void report_read(longint x, int bank);
    report_read_at[x] = bank;
  endfunction

  // Hold of the cycle that starts at edge e, from the count after e - 1
  function bit hold(longint e);
    if (!count_after.exists(e - 1)) return 1'b0;
    return count_after[e-1] > HoldAbove;
  endfunction

endclass

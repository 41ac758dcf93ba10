// Write queues of the open-order banks, for the order hold of ingress ready
class ptr_model_order_banks;

  localparam int Banks = 4;
  localparam int Copies = 2;
  localparam int HoldAt = 7;

  int level[Banks][Copies];
  int level_max;

  // Reads per copy and writes, by edge
  bit read_at[longint][Banks][Copies];
  int writes_at[longint][Banks];
  bit hold_after[longint];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (level[b, c]) level[b][c] = 0;
    level_max = 0;
    read_at.delete();
    writes_at.delete();
    hold_after.delete();
  endfunction

  function void read(int copy, int bank, longint x);
    if (!read_at.exists(x)) read_at[x] = '{default: 1'b0};
    read_at[x][bank][copy] = 1'b1;
  endfunction

  function void write(int bank, longint x);
    if (!writes_at.exists(x)) writes_at[x] = '{default: 0};
    writes_at[x][bank]++;
  endfunction

  // Levels after edge x: a copy not read at x takes one write it held before the edge
  function void step(longint x);
    bit hold;
    hold = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < Copies; c++) begin
        bit was_read;
        bit held;
        was_read = read_at.exists(x) && read_at[x][b][c];
        held = level[b][c] > 0;
        if (writes_at.exists(x)) level[b][c] += writes_at[x][b];
        if (held && !was_read) level[b][c]--;
        if (level[b][c] >= HoldAt) hold = 1'b1;
        if (level[b][c] > level_max) level_max = level[b][c];
      end
    end
    hold_after[x] = hold;
    if (read_at.exists(x)) read_at.delete(x);
    if (writes_at.exists(x)) writes_at.delete(x);
    if (hold_after.exists(x - 16)) hold_after.delete(x - 16);
  endfunction

  // Hold of the cycle that starts at edge e, from the levels after e - 1
  function bit hold(longint e);
    return hold_after.exists(e - 1) && hold_after[e-1];
  endfunction

endclass

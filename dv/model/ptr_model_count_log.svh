// Edges at which a counter's events may move it, for reads taken while they are in flight. The
// windows are kept in plain queues, because a class object drawn at construction would move the
// random sequence of every test.

// An event moves its count at an edge from earliest to latest, both included. One whose last
// edge waits on a transfer or a tlast stays open until that is seen.
typedef struct {
  longint earliest;
  longint latest;
  int key;
} count_window_t;

localparam longint OpenEdge = 64'sh7fff_ffff_ffff_ffff;

// The oldest open event of a key gets its last edge
function automatic bit window_close(ref count_window_t windows[$], input int key,
                                    input longint latest);
  foreach (windows[i]) begin
    if (windows[i].key == key && windows[i].latest == OpenEdge) begin
      windows[i].latest = latest;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Events certainly counted after edge x
function automatic longint windows_lower(ref count_window_t windows[$], input longint x);
  longint count;
  count = 0;
  foreach (windows[i]) if (windows[i].latest <= x) count++;
  return count;
endfunction

// Events possibly counted after edge x
function automatic longint windows_upper(ref count_window_t windows[$], input longint x);
  longint count;
  count = 0;
  foreach (windows[i]) if (windows[i].earliest <= x) count++;
  return count;
endfunction

function automatic bit windows_closed_by(ref count_window_t windows[$], input longint x);
  foreach (windows[i]) if (windows[i].latest > x) return 1'b0;
  return 1'b1;
endfunction

// Takes out the events that every read after edge x counts, and returns how many
function automatic longint windows_fold(ref count_window_t windows[$], input longint x);
  longint folded;
  folded = 0;
  for (int i = windows.size() - 1; i >= 0; i--) begin
    if (windows[i].latest <= x) begin
      folded++;
      windows.delete(i);
    end
  end
  return folded;
endfunction

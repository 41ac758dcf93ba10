// Edges at which counted events move their registers, for reads taken while they are in flight.
// The edges are kept in plain queues, because a class object drawn at construction would move
// the random sequence of every test.

// Events counted after edge x
function automatic longint edges_counted(ref longint edges[$], input longint x);
  longint count;
  count = 0;
  foreach (edges[i]) if (edges[i] <= x) count++;
  return count;
endfunction

function automatic bit edges_passed_by(ref longint edges[$], input longint x);
  foreach (edges[i]) if (edges[i] > x) return 1'b0;
  return 1'b1;
endfunction

// Takes out the events that every read after edge x counts, and returns how many
function automatic longint edges_fold(ref longint edges[$], input longint x);
  longint folded;
  folded = 0;
  for (int i = edges.size() - 1; i >= 0; i--) begin
    if (edges[i] <= x) begin
      folded++;
      edges.delete(i);
    end
  end
  return folded;
endfunction

// Undo log rows and the take-backs of the restore list

// One row per beat that writes a quote: each slot it writes, with its quote before the beat, in
// the lane of the last entry on the slot
class ptr_model_undo_row;

  longint t;
  longint number;
  longint keys[$];
  slot_t priors[$];

  function void add(longint key, slot_t prior);
    foreach (keys[i]) begin
      if (keys[i] == key) begin
        prior = priors[i];
        keys.delete(i);
        priors.delete(i);
        break;
      end
    end
    keys.push_back(key);
    priors.push_back(prior);
  endfunction

endclass

// A message being taken back, in the restore list from d + 1
class ptr_model_takeback;

  int id;
  bit [15:0] account;
  bit [7:0] session;
  bit [23:0] sequence_bits;
  int writes_due;
  longint join_edge;
  longint fence_end;
  ptr_model_undo_row rows[$];
  int unread;

endclass

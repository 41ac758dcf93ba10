// Message being received at the ingress
class ptr_model_message;

  int id;
  longint t_first;
  longint t_last;
  longint t_reveal;
  bit [63:0] tod;

  // Header
  bit [7:0] msg_type;
  bit [7:0] session;
  bit [15:0] count;
  bit [31:0] seq_number;
  bit [15:0] account;
  bit [15:0] flags;
  bit [31:0] client;

  // Framing, and the edge of every beat taken up to the message's last
  longint beat_edges[$];
  int expected_beats;
  int beats_seen;
  bit discarding;

  // Verdict
  bit [7:0] header_reason;
  bit [7:0] late_reason;
  bit late;
  bit aborted;
  bit committed;
  bit reject_mode;
  bit single_order;
  bit order_set_full;
  bit order_checks_ok;
  bit dropped_early;
  bit [7:0] entry_reason[MaxEntries];
  bit entry_judged[MaxEntries];

  // Egress beats not yet handed to the expected queue
  bit [DataWidth-1:0] out_data[$];
  bit [KeepWidth-1:0] out_keep[$];
  longint out_edge[$];
  int flushed;
  int beats_taken;
  int beats_out;

  // Undo rows of the beats that wrote quotes
  ptr_model_undo_row rows[$];
  ptr_model_undo_row beat_row;

  function new();
    t_last = -1;
    t_reveal = -1;
    foreach (entry_reason[j]) begin
      entry_reason[j] = ReasonNone;
      entry_judged[j] = 1'b0;
    end
  endfunction

  function bit any_entry_rejected();
    foreach (entry_reason[j]) begin
      if (entry_reason[j] != ReasonNone) return 1'b1;
    end
    return 1'b0;
  endfunction

endclass

// Assertions for the write pool of the quote-slot table
module ptr_slot_queue_chk
  import ptr_slot_pkg::*;
#(
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned Ports      = 3,
    parameter  int unsigned Copies     = 2,
    parameter  int unsigned Banks      = 4,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned BankWidth  = (Banks > 1) ? $clog2(Banks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the valid flags and slots of the writes are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_write_t [Ports-1:0] write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          drain_enable_i,
    input logic [Banks-1:0][Copies-1:0]  free_i,

    input logic [Depth-1:0]                    live,
    input logic [Depth-1:0][SlotSetWidth-1:0]  entry_set_o,
    input logic [Depth-1:0][SlotWayWidth-1:0]  entry_way_o,
    input logic [CountWidth-1:0]               live_count_o,
    input logic [Ports-1:0][Depth-1:0]         target,
    input logic [CountWidth-1:0]               open_count,
    input logic [CountWidth-1:0]               free_count,

    input logic [Banks-1:0]                   drain_valid_o,
    input logic [Banks-1:0][Copies-1:0]       drain_copy_o,
    input logic [Banks-1:0][IndexWidth-1:0]   drain_index
);

  // Openings always find a free entry, so no write is dropped
  queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count <= free_count)
  else $error("write pool overflows: %0d openings, %0d free entries", open_count, free_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(live_count_o) == $countones(live))
  else $error("live count out of step with the entries");

  // Every write lands in exactly one entry
  for (genvar port = 0; port < Ports; port++) begin : g_port
    write_lands_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_i[port].valid |-> $onehot(target[port]))
    else $error("write of port %0d lands in %0d entries", port, $countones(target[port]));

    write_only_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !write_i[port].valid |-> target[port] == '0);
  end

  // A slot never has two live entries
  function automatic logic slots_distinct(input logic [Depth-1:0] entry_live,
                                          input logic [Depth-1:0][SlotSetWidth-1:0] set,
                                          input logic [Depth-1:0][SlotWayWidth-1:0] way);
    for (int unsigned first = 0; first < Depth; first++) begin
      for (int unsigned second = first + 1; second < Depth; second++) begin
        if (entry_live[first] && entry_live[second] && set[first] == set[second]
            && way[first] == way[second]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  slot_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slots_distinct(live, entry_set_o, entry_way_o))
  else $error("a slot has two live pool entries");

  // Drains go into free copies of their own bank only, and not during init
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    drain_enabled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_valid_o[bank] |-> drain_enable_i);

    drain_free_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_valid_o[bank] |-> drain_copy_o[bank] != '0
            && (drain_copy_o[bank] & ~free_i[bank]) == '0)
    else $error("bank %0d drains into a copy that reads it", bank);

    drain_own_entry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_valid_o[bank] |-> 32'(drain_index[bank]) < Depth && live[drain_index[bank]]
            && BankWidth'(entry_set_o[drain_index[bank]]) == BankWidth'(bank))
    else $error("bank %0d drains an entry that is not its own", bank);
  end

endmodule

bind ptr_slot_queue ptr_slot_queue_chk #(
    .Depth (Depth),
    .Ports (Ports),
    .Copies(Copies),
    .Banks (Banks)
) u_ptr_slot_queue_chk (.*);

// Slot table reads against serial evaluation of its writes
//
// We keep our own table and apply every write of a cycle to it one after
// another, in the store's port order, part by part. Every read made after init
// must then return the row of that table after the read's edge, whichever
// pool entries and copies still hold the writes. The proofs follow a single
// slot chosen by the solver, the simulator every slot.
module ptr_slot_forward_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;
#(
    parameter int unsigned RestoreCount = LaneCount
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [LaneCount-1:0]                   read_valid_s1_i,
    input logic            [LaneCount-1:0][SlotSetWidth-1:0] read_set_s1_i,
    input slot_lane_view_t [LaneCount-1:0][SlotWayCount-1:0] read_data_s2_o,

    input logic                            report_read_valid_i,
    input logic         [SlotSetWidth-1:0] report_read_set_i,
    input slot_record_t [SlotWayCount-1:0] report_read_data_o,

    input slot_write_t [   LaneCount-1:0] write_i,
    input slot_write_t                    report_write_i,
    input slot_write_t [RestoreCount-1:0] restore_i,

    input logic store_init_done_o
);

  localparam int unsigned SetCount = SlotCount / SlotWayCount;
  localparam int unsigned Copies = LaneCount + 1;
  localparam int unsigned ReportCopy = LaneCount;
  localparam int unsigned Ports = LaneCount + 1 + RestoreCount;

  // Writes in port order: lanes, report, restores
  slot_write_t [Ports-1:0] port_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      port_write[lane] = write_i[lane];
    end
    port_write[LaneCount] = report_write_i;
    for (int unsigned restore = 0; restore < RestoreCount; restore++) begin
      port_write[LaneCount+1+restore] = restore_i[restore];
    end
  end

  // Reads of the cycle before
  logic [Copies-1:0]                   read_q;
  logic [Copies-1:0][SlotSetWidth-1:0] read_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {report_read_valid_i, read_valid_s1_i} & {Copies{store_init_done_o}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      read_set_q[lane] <= read_set_s1_i[lane];
    end
    read_set_q[ReportCopy] <= report_read_set_i;
  end

  // Serial table. Init leaves every row empty, and writes during init are
  // dropped.
  logic [Copies-1:0] copy_match;

`ifdef FORMAL

  // One slot, fixed by the solver through an unconstrained first value
  logic         [SlotSetWidth-1:0] watch_set_q;
  logic         [SlotWayWidth-1:0] watch_way_q;
  slot_record_t                    serial_q;

  always_ff @(posedge clk_i) begin
    watch_set_q <= watch_set_q;
    watch_way_q <= watch_way_q;
  end

  always_ff @(posedge clk_i) begin
    slot_record_t record;
    record = serial_q;
    for (int unsigned port = 0; port < Ports; port++) begin
      record = slot_write_over(record, '{set: watch_set_q, way: watch_way_q}, port_write[port]);
    end
    serial_q <= store_init_done_o ? record : '0;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      copy_match[lane] = !read_q[lane] || read_set_q[lane] != watch_set_q
          || read_data_s2_o[lane][watch_way_q] == slot_lane_view(serial_q);
    end
    copy_match[ReportCopy] = !read_q[ReportCopy] || read_set_q[ReportCopy] != watch_set_q
        || report_read_data_o[watch_way_q] == serial_q;
  end

`else

  slot_record_t serial_q[SetCount][SlotWayCount];

  always_ff @(posedge clk_i) begin
    if (!store_init_done_o) begin
      for (int unsigned set = 0; set < SetCount; set++) begin
        for (int unsigned way = 0; way < SlotWayCount; way++) begin
          serial_q[set][way] <= '0;
        end
      end
    end else begin
      // Every port on a slot lays all the writes of the cycle over it in
      // order, so they all store the same record
      for (int unsigned port = 0; port < Ports; port++) begin
        slot_id_t id;
        slot_record_t record;
        id = '{set: port_write[port].set, way: port_write[port].way};
        record = serial_q[id.set][id.way];
        for (int unsigned later = 0; later < Ports; later++) begin
          record = slot_write_over(record, id, port_write[later]);
        end
        if (port_write[port].valid) begin
          serial_q[id.set][id.way] <= record;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      copy_match[copy] = 1'b1;
      for (int unsigned way = 0; way < SlotWayCount; way++) begin
        if (read_q[copy]) begin
          if (copy == ReportCopy) begin
            if (report_read_data_o[way] != serial_q[read_set_q[copy]][way]) begin
              copy_match[copy] = 1'b0;
            end
          end else if (read_data_s2_o[copy][way] != slot_lane_view(
                  serial_q[read_set_q[copy]][way]
              )) begin
            copy_match[copy] = 1'b0;
          end
        end
      end
    end
  end

`endif

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    serial_read_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) copy_match[copy]);
  end

endmodule

bind ptr_slot_store ptr_slot_forward_chk #(
    .RestoreCount($size(restore_i))
) u_ptr_slot_forward_chk (.*);

// Unit testbench for the audit writer and the statistics counters

// The models keep their state with blocking assignments in edge processes, stimulus starts
// from declared values, and the scoreboard samples the reset.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_aud_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned RecordBits = AuditRecordBeats * AuditDataWidth;
  localparam int unsigned RecordBytes = RecordBits / 8;
  localparam int unsigned RingFree = 16;
  localparam int unsigned PageBytes = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.5 rst_n = 1'b0;
  always #1 clk = !clk;

  // Unit ports
  logic                                    rec_valid = 1'b0;
  logic [RecordBits-1:0]                   rec_data = '0;
  logic                                    enable = 1'b1;
  logic [AuditAddrWidth-1:0]               base = '0;
  logic [31:0]                             size = 32'd256;
  logic [31:0]                             tail = '0;
  logic                                    size_write = 1'b0;
  logic                                    control_write = 1'b0;
  logic [31:0]                             head;
  logic [31:0]                             drops;
  logic                                    error;
  logic [StatCount-1:0][StatStepWidth-1:0] dec_stat = '0;
  logic                                    frame_error = 1'b0;
  logic                                    stall = 1'b0;
  logic                                    reports_in = 1'b0;
  logic                                    reports_unknown = 1'b0;
  logic                                    slot_unknown = 1'b0;
  logic [StatCount-1:0][31:0]              stat;
  logic [MdStatCount-1:0][StatStepWidth-1:0] md_step = '0;
  logic [MdStatCount-1:0][31:0]            md_stat;
  logic                                    awvalid;
  logic                                    awready = 1'b0;
  logic [AuditAddrWidth-1:0]               awaddr;
  logic [7:0]                              awlen;
  logic [2:0]                              awsize;
  logic [1:0]                              awburst;
  logic [3:0]                              awcache;
  logic [2:0]                              awprot;
  logic                                    wvalid;
  logic                                    wready = 1'b0;
  logic [AuditDataWidth-1:0]               wdata;
  logic [AuditDataWidth/8-1:0]             wstrb;
  logic                                    wlast;
  logic                                    bvalid = 1'b0;
  logic                                    bready;

  // The top level drives bready from the internal reset
  assign bready = rst_n;
  logic [1:0]                              bresp = '0;

  ptr_aud u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .rst_pin_ni               (rst_n),
      .dec_aud_valid_i          (rec_valid),
      .dec_aud_record_i         (rec_data),
      .csr_aud_enable_i         (enable),
      .csr_aud_base_i           (base),
      .csr_aud_size_i           (size),
      .csr_aud_tail_i           (tail),
      .csr_aud_size_write_i     (size_write),
      .csr_aud_control_write_i  (control_write),
      .aud_csr_head_o           (head),
      .aud_csr_drops_o          (drops),
      .aud_csr_error_o          (error),
      .dec_aud_stat_i           (dec_stat),
      .ing_aud_frame_error_i    (frame_error),
      .ing_aud_stall_i          (stall),
      .xrp_aud_reports_in_i     (reports_in),
      .xrp_aud_reports_unknown_i(reports_unknown),
      .slot_aud_report_unknown_i(slot_unknown),
      .aud_csr_stat_o           (stat),
      .mdp_aud_stat_i           (md_step),
      .aud_csr_md_stat_o        (md_stat),
      .aud_awvalid_o            (awvalid),
      .aud_awready_i            (awready),
      .aud_awaddr_o             (awaddr),
      .aud_awlen_o              (awlen),
      .aud_awsize_o             (awsize),
      .aud_awburst_o            (awburst),
      .aud_awcache_o            (awcache),
      .aud_awprot_o             (awprot),
      .aud_wvalid_o             (wvalid),
      .aud_wready_i             (wready),
      .aud_wdata_o              (wdata),
      .aud_wstrb_o              (wstrb),
      .aud_wlast_o              (wlast),
      .aud_bvalid_i             (bvalid),
      .aud_bresp_i              (bresp)
  );

  int errors;
  longint now;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $error("edge %0d: %s", now, message);
  endfunction

  // Record length from the count field, per the Audit table
  function automatic int record_bytes(input logic [RecordBits-1:0] record);
    int count;
    count = int'(record[80+:16]);
    return 32 + ((count > 48) ? 16 : 0) + ((count > 176) ? 16 : 0);
  endfunction

  // Records made so far, each with a unique sequence field
  logic [RecordBits-1:0] made[$];
  int next_id;

  function automatic logic [RecordBits-1:0] random_record(input int count);
    logic [RecordBits-1:0] record;
    for (int word = 0; word < RecordBits / 32; word++) record[word*32+:32] = $urandom;
    record[80+:16] = 16'(count);
    record[96+:32] = 32'(next_id);
    // Bytes past the record length are not written, so they are zero here
    for (int index = record_bytes(record); index < RecordBytes; index++) begin
      record[index*8+:8] = 8'h00;
    end
    next_id++;
    return record;
  endfunction

  function automatic int random_count();
    case ($urandom_range(0, 3))
      0: return $urandom_range(49, 176);
      1: return $urandom_range(177, 300);
      default: return $urandom_range(0, 48);
    endcase
  endfunction

  // Memory and slave. Write data may come before its address, so both are queued.
  logic [7:0] memory[longint];
  typedef struct {
    longint addr;
    int len;
  } burst_t;
  typedef struct {
    longint due;
    logic [1:0] resp;
  } response_t;
  burst_t aw_queue[$];
  logic [AuditDataWidth:0] w_queue[$];
  response_t b_queue[$];
  int ready_percent = 100;
  int response_delay_max = 4;
  int fail_bursts = 0;
  int bursts_seen;
  int page_splits;
  int ring_splits;
  bit stale_response = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awvalid || wvalid) fail("valid high in reset");
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        if (awsize !== 3'd4 || awburst !== 2'b01) fail("burst is not INCR of 16-byte beats");
        if (awaddr[3:0] != 0) fail("burst not 16-byte aligned");
        burst.addr = longint'(awaddr);
        burst.len = int'(awlen) + 1;
        if (burst.addr % PageBytes + 16 * burst.len > PageBytes) fail("burst crosses 4 KiB");
        if (burst.addr < longint'(base) || burst.addr + 16 * burst.len > longint'(base) + size) begin
          fail($sformatf("burst %h of %0d beats outside the ring", burst.addr, burst.len));
        end
        if ((burst.addr + 16 * burst.len) % PageBytes == 0) page_splits++;
        if (burst.addr + 16 * burst.len == longint'(base) + size) ring_splits++;
        aw_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        if (wstrb !== '1) fail("write strobes not all set");
        w_queue.push_back({wlast, wdata});
      end
      while (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].len) begin
        burst_t burst;
        response_t response;
        burst = aw_queue.pop_front();
        for (int beat = 0; beat < burst.len; beat++) begin
          logic [AuditDataWidth:0] entry;
          entry = w_queue.pop_front();
          if (entry[AuditDataWidth] != (beat == burst.len - 1)) fail("wlast misplaced");
          for (int index = 0; index < 16; index++) begin
            memory[burst.addr+16*beat+index] = entry[index*8+:8];
          end
        end
        response.due = now + $urandom_range(1, response_delay_max);
        response.resp = AxiRespOkay;
        if (fail_bursts > 0) begin
          response.resp = ($urandom_range(0, 1) == 0) ? 2'b10 : 2'b11;
          fail_bursts--;
        end
        b_queue.push_back(response);
        bursts_seen++;
      end
      if (bvalid && bready && !stale_response && b_queue.size() != 0) void'(b_queue.pop_front());
    end
    now++;
  end

  always @(negedge clk) begin
    awready <= rst_n && $urandom_range(0, 99) < ready_percent;
    wready <= rst_n && $urandom_range(0, 99) < ready_percent;
    if (stale_response) begin
      bvalid <= 1'b1;
      bresp <= AxiRespOkay;
    end else if (b_queue.size() != 0 && b_queue[0].due <= now) begin
      bvalid <= 1'b1;
      bresp <= b_queue[0].resp;
    end else begin
      bvalid <= 1'b0;
    end
  end

  // Market-data counters. A step in the cycle that ends at an edge counts at that edge, and the
  // counters wrap at 32 bits.
  logic [31:0] model_md_stat[MdStatCount];
  bit md_directed = 0;
  int md_steps_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_md_stat[index]) model_md_stat[index] = '0;
    end else begin
      for (int index = 0; index < MdStatCount; index++) begin
        if (md_stat[index] !== model_md_stat[index]) begin
          fail($sformatf("market-data counter %0d is %h, expected %h", index, md_stat[index],
                         model_md_stat[index]));
        end
        model_md_stat[index] += 32'(md_step[index]);
        if (md_step[index] != 0) md_steps_seen++;
      end
    end
  end

  // One record a cycle, taken or dropped, and REFERENCE entries among the rejected ones
  function automatic logic [MdStatCount-1:0][StatStepWidth-1:0] random_md_step(
      input logic [StatStepWidth-1:0] rejected);
    logic [MdStatCount-1:0][StatStepWidth-1:0] step;
    step = '0;
    case ($urandom_range(0, 2))
      0: step[MdStatRecords] = 1;
      1: step[MdStatDrops] = 1;
      default: ;
    endcase
    step[MdStatClears] = StatStepWidth'($urandom_range(0, 5) == 0);
    step[MdStatReference] = StatStepWidth'($urandom_range(0, int'(rejected)));
    return step;
  endfunction

  // Statistics, one counter per event
  logic [31:0] model_stat[StatCount];
  bit drive_stats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_stat[index]) model_stat[index] = '0;
    end else begin
      for (int index = 0; index < StatCount; index++) begin
        if (stat[index] !== model_stat[index]) begin
          fail($sformatf("counter %0d is %0d, expected %0d", index, stat[index], model_stat[index]));
        end
      end
      for (int index = 0; index < StatCount; index++) begin
        if (!(index inside {StatReportsIn, StatReportsLost, StatFrameErrors, StatStallCycles})) begin
          model_stat[index] += 32'(dec_stat[index]);
        end
      end
      model_stat[StatReportsIn] += 32'(reports_in);
      model_stat[StatReportsLost] += 32'(reports_unknown) + 32'(slot_unknown);
      model_stat[StatFrameErrors] += 32'(frame_error);
      model_stat[StatStallCycles] += 32'(stall);
    end
  end

  always @(negedge clk) begin
    if (drive_stats) begin
      logic [StatCount-1:0][StatStepWidth-1:0] dec_random;
      dec_random = (StatCount * StatStepWidth)'({$urandom, $urandom, $urandom});
      dec_stat <= dec_random;
      md_step <= random_md_step(dec_random[StatEntryReject]);
      frame_error <= $urandom_range(0, 1);
      stall <= $urandom_range(0, 1);
      reports_in <= $urandom_range(0, 1);
      reports_unknown <= $urandom_range(0, 1);
      slot_unknown <= $urandom_range(0, 1);
    end else begin
      {frame_error, stall, reports_in, reports_unknown, slot_unknown} <= '0;
      if (!md_directed) begin
        dec_stat <= '0;
        md_step  <= '0;
      end
    end
  end

  // Host side. It reads records between its tail and the head, finds each among the records
  // made, and counts every record made before it and not found as dropped.
  int host_tail;
  int read_index;
  int records_read;
  int drops_expected;
  bit host_reading = 0;

  function automatic logic [RecordBits-1:0] read_record(input int offset);
    logic [RecordBits-1:0] record;
    record = '0;
    for (int index = 0; index < 32; index++) begin
      record[index*8+:8] = memory[longint'(base)+(offset+index)%size];
    end
    for (int index = 32; index < record_bytes(record); index++) begin
      record[index*8+:8] = memory[longint'(base)+(offset+index)%size];
    end
    return record;
  endfunction

  task automatic host_read_one();
    logic [RecordBits-1:0] record;
    int id;
    record = read_record(host_tail);
    id = int'(record[96+:32]);
    while (read_index < made.size() && int'(made[read_index][96+:32]) != id) begin
      read_index++;
      drops_expected++;
    end
    if (read_index >= made.size()) begin
      fail($sformatf("record %0d at offset %0d was never made or is out of order", id, host_tail));
    end else begin
      if (record !== made[read_index]) fail($sformatf("record %0d bytes differ", id));
      read_index++;
    end
    records_read++;
    host_tail = (host_tail + record_bytes(record)) % size;
  endtask

  always @(posedge clk) begin
    if (rst_n && host_reading && int'(head) != host_tail) begin
      host_read_one();
      tail <= 32'(host_tail);
    end
  end

  // Drive one record at the next edge. The record is handed to a driver at the falling edge,
  // because back-to-back pushes would clear and set the valid with two nonblocking writes at one
  // edge, and Verilator applied the clear last, so only the first record of a run was seen.
  logic [RecordBits-1:0] next_record = '0;
  bit next_valid = 0;

  always @(negedge clk) begin
    rec_valid <= next_valid;
    rec_data <= next_record;
    next_valid = 0;
  end

  task automatic push(input logic [RecordBits-1:0] record);
    next_record = record;
    next_valid = 1;
    @(posedge clk);
    if (enable) made.push_back(record);
  endtask

  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (awvalid || wvalid || aw_queue.size() != 0 || b_queue.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  // Read what is left and check the drop counter against the records never found
  task automatic account(input string name);
    settle();
    host_reading = 0;
    while (int'(head) != host_tail) host_read_one();
    tail <= 32'(host_tail);
    drops_expected += made.size() - read_index;
    read_index = made.size();
    @(posedge clk);
    if (int'(drops) != drops_expected) begin
      fail($sformatf("%s: AUDIT_DROPS %0d, expected %0d", name, drops, drops_expected));
    end
    $display("%s: %0d records made, %0d read, %0d dropped", name, made.size(), records_read,
             drops_expected);
  endtask

  // Point the ring somewhere new, with the host tail at the head
  task automatic new_ring(input longint ring_base, input int ring_size);
    base <= AuditAddrWidth'(ring_base);
    size <= 32'(ring_size);
    size_write <= 1'b1;
    @(posedge clk);
    size_write <= 1'b0;
    host_tail = 0;
    tail <= '0;
    @(posedge clk);
    if (head != 0) fail("head not cleared by a size write");
  endtask

  // Scenarios
  task automatic wrap_with_host();
    new_ring(64'h1_0000_0f00, 512);
    host_reading = 1;
    ready_percent = 60;
    repeat (400) begin
      push(random_record(random_count()));
      repeat ($urandom_range(2, 10)) @(posedge clk);
    end
    account("wrap with host");
    if (page_splits == 0 || ring_splits == 0) fail("no split at 4 KiB or at the ring end");
  endtask

  task automatic full_ring();
    int used;
    int expected_written;
    int read_before;
    new_ring(64'h2_0000_0000, 256);
    ready_percent = 100;
    used = 0;
    expected_written = 0;
    read_before = records_read;
    repeat (40) begin
      logic [RecordBits-1:0] record;
      record = random_record(random_count());
      if (used + record_bytes(record) + RingFree <= 256) begin
        used += record_bytes(record);
        expected_written++;
      end
      push(record);
      repeat (12) @(posedge clk);
    end
    account("full ring");
    if (records_read - read_before != expected_written) begin
      fail($sformatf("full ring wrote %0d records, expected %0d", records_read - read_before,
                     expected_written));
    end
  endtask

  task automatic full_fifo();
    int read_before;
    int made_before;
    new_ring(64'h3_0000_0000, 65536);
    read_before = records_read;
    made_before = made.size();
    // Never ready, then ready at random
    ready_percent = 0;
    repeat (30) push(random_record($urandom_range(0, 48)));
    repeat (50) @(posedge clk);
    ready_percent = 50;
    account("full FIFO");
    // Records are dropped only at the FIFO, so the ones written are the first ones made
    for (int index = made_before; index < made_before + records_read - read_before; index++) begin
      if (read_record(int'((index - made_before) * 32))[96+:32] !== made[index][96+:32]) begin
        fail("records written past a dropped one");
      end
    end
    if (records_read - read_before < AuditRecordDepth) fail("fewer records kept than the FIFO holds");
  endtask

  task automatic sustained();
    longint start;
    longint stop;
    int read_before;
    int drops_before;
    new_ring(64'h4_0000_0000, 1 << 20);
    drops_before = drops_expected;
    ready_percent = 100;
    response_delay_max = 8;
    read_before = records_read;
    host_reading = 1;
    start = now;
    repeat (200) begin
      push(random_record($urandom_range(0, 48)));
      @(posedge clk);
    end
    stop = now;
    account("sustained");
    if (drops_expected != drops_before) fail("records dropped at one record every two cycles");
    $display("sustained: %0d records in %0d edges", records_read - read_before, stop - start);
  endtask

  // A record every cycle with the master ready: which records the FIFO keeps follows from the
  // writer's schedule in the Audit section, counted in edges from the first push
  task automatic fifo_schedule();
    int enter_edge[$];
    int leave_edge[$];
    bit expect_kept[$];
    int last_leave;
    int made_before;
    int read_before;
    int drops_before;
    int kept_count;
    new_ring(64'h8_0000_0000, 1 << 20);
    ready_percent = 100;
    response_delay_max = 4;
    host_reading = 0;
    made_before = made.size();
    read_before = records_read;
    drops_before = drops_expected;
    last_leave = -1000;
    kept_count = 0;
    for (int index = 0; index < 80; index++) begin
      logic [RecordBits-1:0] record;
      int occupancy;
      int start;
      record = random_record(random_count());
      occupancy = 0;
      foreach (enter_edge[kept]) begin
        if (enter_edge[kept] <= index - 1 && leave_edge[kept] >= index) occupancy++;
      end
      expect_kept.push_back(occupancy < AuditRecordDepth);
      if (occupancy < AuditRecordDepth) begin
        start = (index > last_leave) ? index : last_leave;
        last_leave = start + record_bytes(record) / 16;
        enter_edge.push_back(index);
        leave_edge.push_back(last_leave);
        kept_count++;
      end
      push(record);
    end
    account("FIFO schedule");
    if (records_read - read_before != kept_count) begin
      fail($sformatf("FIFO schedule kept %0d records, expected %0d", records_read - read_before,
                     kept_count));
    end
    begin
      int offset;
      int kept;
      offset = 0;
      kept = 0;
      foreach (expect_kept[index]) begin
        if (expect_kept[index]) begin
          logic [RecordBits-1:0] record;
          record = read_record(offset);
          if (record[96+:32] !== made[made_before+index][96+:32]) begin
            fail($sformatf("FIFO schedule: record %0d not where expected", index));
          end
          offset += record_bytes(record);
        end
      end
    end
  endtask

  task automatic error_response();
    int restart_offset;
    new_ring(64'h5_0000_0000, 1024);
    ready_percent = 100;
    host_reading = 1;
    repeat (5) begin
      push(random_record(random_count()));
      repeat (6) @(posedge clk);
    end
    settle();
    restart_offset = int'(head);
    fail_bursts = 1;
    push(random_record(random_count()));
    repeat (20) @(posedge clk);
    if (!error) fail("error not flagged after SLVERR or DECERR");
    if (int'(head) != restart_offset) fail("head moved past a failed record");
    // Records while halted are dropped
    repeat (3) begin
      push(random_record(random_count()));
      repeat (4) @(posedge clk);
    end
    control_write <= 1'b1;
    @(posedge clk);
    control_write <= 1'b0;
    @(posedge clk);
    if (error) fail("error not cleared by a control write");
    repeat (4) begin
      push(random_record(random_count()));
      repeat (6) @(posedge clk);
    end
    account("error response");
  endtask

  task automatic reset_with_burst();
    new_ring(64'h6_0000_0000, 1024);
    ready_percent = 100;
    response_delay_max = 40;
    host_reading = 0;
    push(random_record(200));
    repeat (3) @(posedge clk);
    if (aw_queue.size() == 0 && b_queue.size() == 0) fail("no burst outstanding before reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    // A response from before the reset shows up in the first cycle after it, with a record
    rst_n <= 1'b1;
    made.delete();
    read_index = 0;
    drops_expected = int'(drops);
    host_tail = 0;
    tail <= '0;
    stale_response = 1;
    push(random_record(10));
    stale_response = 0;
    response_delay_max = 4;
    drops_expected = 0;
    account("reset with a burst outstanding");
    if (records_read == 0 || int'(head) != 32) fail("record after reset not written at offset 0");
  endtask

  task automatic disabled();
    int made_before;
    new_ring(64'h7_0000_0000, 1024);
    enable <= 1'b0;
    @(posedge clk);
    made_before = made.size();
    repeat (10) push(random_record(5));
    if (made.size() != made_before) fail("records made while disabled");
    enable <= 1'b1;
    @(posedge clk);
    account("disabled");
  endtask

  // One step of each market-data counter on its own, seen unchanged before its edge and moved
  // after it
  task automatic md_counter_edges();
    md_directed = 1;
    for (int index = 0; index < MdStatCount; index++) begin
      logic [StatStepWidth-1:0] size;
      logic [31:0] old_value;
      size = (index == MdStatReference) ? StatStepWidth'(LaneCount) : StatStepWidth'(1);
      @(negedge clk);
      old_value = md_stat[index];
      md_step <= '0;
      md_step[index] <= size;
      dec_stat[StatEntryReject] <= size;
      @(posedge clk);
      if (md_stat[index] !== old_value) fail($sformatf("market-data counter %0d moved early", index));
      @(negedge clk);
      md_step <= '0;
      dec_stat <= '0;
      if (md_stat[index] !== old_value + 32'(size)) begin
        fail($sformatf("market-data counter %0d is %h after its edge, expected %h", index,
                       md_stat[index], old_value + 32'(size)));
      end
      for (int other = 0; other < MdStatCount; other++) begin
        if (other != index && md_stat[other] !== model_md_stat[other]) begin
          fail($sformatf("market-data counter %0d moved with counter %0d", other, index));
        end
      end
      @(posedge clk);
      @(negedge clk);
      if (md_stat[index] !== old_value + 32'(size)) begin
        fail($sformatf("market-data counter %0d moved without a step", index));
      end
    end
    md_directed = 0;
  endtask

  // Counters loaded just below 2^32 wrap through zero. The checker's step assertion would see the
  // load as a jump, so it is killed for the cycle of the load.
  task automatic md_counter_wrap();
    logic [31:0] start_value[MdStatCount];
    int total;
    md_directed = 1;
    @(negedge clk);
    md_step <= '0;
    dec_stat <= '0;
    @(negedge clk);
    $assertkill(0, u_dut.u_ptr_aud_chk);
    for (int index = 0; index < MdStatCount; index++) begin
      start_value[index] = 32'hffff_fffe - 32'(index);
      u_dut.md_stat_q[index] = start_value[index];
      model_md_stat[index] = start_value[index];
    end
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut.u_ptr_aud_chk);
    total = 0;
    repeat (6) begin
      md_step <= '0;
      md_step[MdStatRecords] <= 1;
      md_step[MdStatClears] <= 1;
      md_step[MdStatReference] <= StatStepWidth'(LaneCount);
      dec_stat[StatEntryReject] <= StatStepWidth'(LaneCount);
      @(negedge clk);
      total++;
    end
    md_step <= '0;
    dec_stat <= '0;
    @(negedge clk);
    if (md_stat[MdStatRecords] !== start_value[MdStatRecords] + 32'(total) ||
        md_stat[MdStatRecords] !== 32'd4) begin
      fail($sformatf("MD_RECORDS %h after the wrap, expected 4", md_stat[MdStatRecords]));
    end
    if (md_stat[MdStatDrops] !== start_value[MdStatDrops]) fail("MD_DROPS moved without a step");
    if (md_stat[MdStatClears] !== 32'd2) begin
      fail($sformatf("MD_CLEARS %h after the wrap, expected 2", md_stat[MdStatClears]));
    end
    if (md_stat[MdStatReference] !== 32'(6 * LaneCount) - 32'd5) begin
      fail($sformatf("MD_REFERENCE %h after the wrap, expected %h", md_stat[MdStatReference],
                     32'(6 * LaneCount) - 32'd5));
    end
    md_directed = 0;
  endtask

  // Reset clears every counter, also with steps held high through it
  task automatic md_counter_reset();
    logic [31:0] drops_value;
    md_directed = 1;
    @(negedge clk);
    drops_value = md_stat[MdStatDrops];
    md_step <= '0;
    md_step[MdStatDrops] <= 1;
    md_step[MdStatClears] <= 1;
    md_step[MdStatReference] <= 1;
    dec_stat[StatEntryReject] <= 1;
    repeat (3) @(negedge clk);
    if (md_stat[MdStatDrops] !== drops_value + 32'd3) fail("MD_DROPS not counting before the reset");
    rst_n <= 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (md_stat !== '0) fail("market-data counters not cleared in reset");
    end
    rst_n <= 1'b1;
    md_step <= '0;
    dec_stat <= '0;
    @(negedge clk);
    if (md_stat !== '0) fail("market-data counters not zero after the reset");
    md_step[MdStatRecords] <= 1;
    @(negedge clk);
    md_step <= '0;
    if (md_stat[MdStatRecords] !== 32'd1) fail("MD_RECORDS not counting after the reset");
    repeat (2) @(negedge clk);
    md_directed = 0;
  endtask

  initial begin
    errors = 0;
    drops_expected = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive_stats = 1;
    wrap_with_host();
    full_ring();
    full_fifo();
    sustained();
    fifo_schedule();
    error_response();
    disabled();
    reset_with_burst();
    drive_stats = 0;
    md_counter_edges();
    md_counter_wrap();
    md_counter_reset();
    repeat (4) @(posedge clk);
    if (md_steps_seen < 1000) fail("too few market-data counter steps");
    $display("aud %s: %0d records read, %0d bursts, %0d page splits, %0d ring splits", BuildName,
             records_read, bursts_seen, page_splits, ring_splits);
    $display("  %0d market-data counter steps", md_steps_seen);
    if (errors != 0) $error("%0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "time-out");
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

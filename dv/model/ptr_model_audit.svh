// Audit record FIFO and writer, stepped edge by edge from the audit port
class ptr_model_audit;

  localparam int FifoDepth = 8;
  localparam int MaxOutstanding = 16;
  localparam int FreeBytes = 16;
  localparam int BeatBytes = 16;

  // Fate of each record, by its number
  localparam int FatePending = 0;
  localparam int FateWritten = 1;
  localparam int FateDropped = 2;
  localparam int FateNotMade = 3;
  localparam int FateComplete = 4;

  typedef struct {
    int number;
    longint enter_edge;
    int length;
  } record_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int number;
    bit last;
  } burst_t;

  // Records made by the model, waiting for their edge t_last + 6
  record_t incoming[$];

  // Records in the FIFO, the one being written at the front
  record_t fifo[$];
  int fate[int];
  int record_end[int];
  int next_number;

  // Writer: the record at the front of the FIFO from its start cycle on. A record that is not
  // sent leaves at the end of its start cycle.
  bit busy;
  longint start_edge;
  bit sending;
  int beats_sent;
  int beats_total;
  bit ideal;
  longint leave_edge;

  // Bursts of the records sent, before and after their address handshake
  burst_t planned[$];
  burst_t addresses[$];
  burst_t outstanding[$];
  bit taken_halted[int];

  // Records in flight at an error response, counted as dropped when their last response comes
  bit doomed[int];

  int unsigned write_offset;
  int unsigned head;
  longint drops;
  longint drop_edges[$];
  longint drops_folded;
  bit error;
  bit halted;
  longint size_write_edge;
  longint change_edge;
  longint error_change_edge;
  int errors;
  string messages[$];

  bit verbose;

  function new();
    verbose = $test$plusargs("MODEL_VERBOSE");
    clear();
  endfunction

  function void clear();
    incoming.delete();
    fifo.delete();
    fate.delete();
    record_end.delete();
    next_number = 0;
    busy = 1'b0;
    sending = 1'b0;
    beats_sent = 0;
    beats_total = 0;
    ideal = 1'b0;
    planned.delete();
    addresses.delete();
    outstanding.delete();
    taken_halted.delete();
    doomed.delete();
    write_offset = 0;
    head = 0;
    drops = 0;
    drop_edges.delete();
    drops_folded = 0;
    error = 1'b0;
    halted = 1'b0;
    size_write_edge = -1000;
    change_edge = -1000;
    error_change_edge = -1000;
  endfunction

  function int make(longint enter_edge, int length);
    record_t record;
    record.number = next_number++;
    record.enter_edge = enter_edge;
    record.length = length;
    fate[record.number] = FatePending;
    incoming.push_back(record);
    return record.number;
  endfunction

  function void fail(string text);
    errors++;
    if (messages.size() < 20) messages.push_back(text);
    $error("[model] audit: %s", text);
  endfunction

  // A drop counted in AUDIT_DROPS at edge x
  function void drop(int number, longint e, longint x);
    if (verbose) $display("[model] audit record %0d dropped, counted at edge %0d", number, x);
    fate[number] = FateDropped;
    drops++;
    drop_edges.push_back(x);
    change_edge = e;
  endfunction

  // A write of AUDIT_SIZE sets the head and the write offset to 0, and the writer starts nothing
  // in the cycle after it
  function void size_written(longint e);
    size_write_edge = e;
    write_offset = 0;
    head = 0;
    change_edge = e;
  endfunction

  // A write of AUDIT_CONTROL clears the error
  function void control_written(longint e);
    if (error) error_change_edge = e;
    error = 1'b0;
  endfunction

  // Bursts of a record at an offset, split at the ring end and at 4 KiB boundaries
  function void plan_bursts(int number, int unsigned offset, int length, longint unsigned base,
                            int unsigned size);
    int left;
    left = length;
    while (left > 0) begin
      burst_t burst;
      longint unsigned addr;
      int bytes;
      addr  = base + 64'(offset);
      bytes = left;
      if (offset + 32'(bytes) > size) bytes = int'(size - offset);
      if ((addr & 64'hfff) + 64'(bytes) > 64'h1000) bytes = int'(64'h1000 - (addr & 64'hfff));
      burst.addr = addr;
      burst.beats = bytes / BeatBytes;
      burst.number = number;
      left -= bytes;
      burst.last = left == 0;
      planned.push_back(burst);
      offset = (offset + 32'(bytes)) % size;
    end
  endfunction

  // The address of a burst may come before the writer starts its record by this rule, as the
  // address and data channels are independent, so they are matched once both are known
  function void match_addresses(longint e);
    while (addresses.size() > 0 && planned.size() > 0) begin
      burst_t seen;
      burst_t burst;
      seen  = addresses.pop_front();
      burst = planned.pop_front();
      if (seen.addr != burst.addr || seen.beats != burst.beats) begin
        fail($sformatf("edge %0d: burst at 0x%0h of %0d beats, expected 0x%0h of %0d", e,
                       seen.addr, seen.beats, burst.addr, burst.beats));
      end
      if (taken_halted.exists(burst.number)) begin
        fail($sformatf("edge %0d: burst at 0x%0h for record %0d, taken while the writer was halted",
                       e, seen.addr, burst.number));
        taken_halted.delete(burst.number);
      end
      outstanding.push_back(burst);
      if (outstanding.size() > MaxOutstanding) begin
        fail($sformatf("edge %0d: %0d bursts wait for responses", e, outstanding.size()));
      end
    end
  endfunction

  // One edge of the audit port, after the register writes of that edge
  function void edge_step(longint e, bit enabled, longint unsigned base, int unsigned size,
                          int unsigned tail_before, bit awvalid, bit awready,
                          bit [63:0] awaddr, bit [7:0] awlen, bit wvalid, bit wready,
                          bit bvalid, bit bready, bit [1:0] bresp);
    int count_before;
    bit master_ready;
    count_before = fifo.size();
    if (verbose && (awvalid || wvalid || bvalid || incoming.size() > 0 && incoming[0].enter_edge <= e))
      $display("[model] audit port at edge %0d: aw %0b%0b w %0b%0b b %0b%0b, fifo %0d, busy %0b sending %0b from %0d, %0d beats sent",
               e, awvalid, awready, wvalid, wready, bvalid, bready, fifo.size(), busy, sending,
               start_edge, beats_sent);
    master_ready = awready && wready && outstanding.size() < MaxOutstanding;
    if (!master_ready) ideal = 1'b0;

    // Responses, in burst order. A response with no burst outstanding follows a reset.
    if (bvalid && bready && outstanding.size() > 0) begin
      burst_t burst;
      burst = outstanding.pop_front();
      change_edge = e;
      if (bresp[1]) begin
        if (!error) error_change_edge = e;
        error  = 1'b1;
        halted = 1'b1;
        if (doomed.exists(burst.number)) begin
          doomed.delete(burst.number);
          drop_edges.push_back(e);
        end else if (fate[burst.number] == FateWritten) begin
          drop(burst.number, e, e);
        end
        foreach (fate[n]) begin
          if (fate[n] == FateWritten) begin
            fate[n] = FateDropped;
            drops++;
            doomed[n] = 1'b1;
          end
        end
      end else if (burst.last && doomed.exists(burst.number)) begin
        doomed.delete(burst.number);
        drop_edges.push_back(e);
      end else if (burst.last && fate[burst.number] == FateWritten) begin
        fate[burst.number] = FateComplete;
        head = record_end[burst.number];
      end
    end

    // Addresses, matched in order with the bursts of the records written
    if (awvalid && awready) begin
      burst_t burst;
      burst.addr = awaddr;
      burst.beats = int'(awlen) + 1;
      burst.number = -1;
      burst.last = 1'b0;
      addresses.push_back(burst);
      if (addresses.size() > FifoDepth + 2) begin
        fail($sformatf("edge %0d: burst at 0x%0h with no record to write", e, awaddr));
        void'(addresses.pop_front());
      end
    end
    match_addresses(e);

    // Data of the record being sent, which leaves the FIFO with its last beat. With both readies
    // high since its start and room for bursts, every beat goes in its own cycle.
    if (wvalid && wready) begin
      if (!sending) begin
        fail($sformatf("edge %0d: audit data beat with no record being sent", e));
      end else begin
        beats_sent++;
        if (beats_sent == beats_total) begin
          leave_edge = e;
          sending = 1'b0;
        end
      end
    end else if (sending && ideal && e > start_edge + beats_sent) begin
      fail($sformatf("edge %0d: audit beat %0d of record %0d not sent with the master ready", e,
                     beats_sent, fifo[0].number));
      ideal = 1'b0;
    end
    if (busy && !sending && leave_edge <= e) begin
      void'(fifo.pop_front());
      busy = 1'b0;
      change_edge = e;
    end

    // Entry at t_last + 6, dropped when 8 records were in the FIFO before the edge
    while (incoming.size() > 0 && incoming[0].enter_edge <= e) begin
      record_t record;
      record = incoming.pop_front();
      if (!enabled) begin
        fate[record.number] = FateNotMade;
      end else if (count_before >= FifoDepth) begin
        drop(record.number, e, e);
      end else begin
        fifo.push_back(record);
        change_edge = e;
      end
    end

    // The writer starts again at the head once the error is cleared and every response is in
    if (halted && !error && outstanding.size() == 0 && addresses.size() == 0) begin
      halted = 1'b0;
      write_offset = head;
      for (int i = planned.size() - 1; i >= 0; i--) begin
        if (!(sending && planned[i].number == fifo[0].number)) planned.delete(i);
      end
    end

    // Start of the next record in the cycle after this edge
    if (!busy && fifo.size() > 0 && e != size_write_edge) begin
      record_t record;
      int unsigned used;
      record = fifo[0];
      busy = 1'b1;
      start_edge = e;
      change_edge = e;
      used = (size == 0) ? 0 : (write_offset + size - tail_before % size) % size;
      if (halted || size == 0 || int'(size - used) - record.length < FreeBytes) begin
        // A record that does not fit, or is taken while halted, is counted at the end of its
        // start cycle
        drop(record.number, e, e + 1);
        sending = 1'b0;
        leave_edge = e + 1;

        // A burst of a record taken while halted is a fault, but it is matched all the same so
        // that the records after it stay aligned
        if (halted && size != 0) begin
          taken_halted[record.number] = 1'b1;
          plan_bursts(record.number, write_offset, record.length, base, size);
          match_addresses(e);
        end
      end else begin
        fate[record.number] = FateWritten;
        record_end[record.number] = int'((write_offset + 32'(record.length)) % size);
        plan_bursts(record.number, write_offset, record.length, base, size);
        match_addresses(e);
        write_offset = (write_offset + 32'(record.length)) % size;
        sending = 1'b1;
        beats_sent = 0;
        beats_total = record.length / BeatBytes;
        ideal = 1'b1;
        leave_edge = -1;
      end
    end
  endfunction

  function bit error_known(longint e);
    return e - error_change_edge >= 4;
  endfunction

endclass

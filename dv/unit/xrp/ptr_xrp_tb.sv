// Execution-report parser unit testbench

// The model runs with blocking assignments inside the clock process, and the open-order table
// is played by the testbench from a script of answers.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module ptr_xrp_tb;
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
  import ptr_slot_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned RecordBits = ReportRecordBytes * 8;
  localparam int unsigned Horizon = 64;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ResultEdges = 5;
  localparam int unsigned RequestEdges = 1;

  // Clock, reset and init
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                            rpt_tvalid = 1'b0;
  logic                            rpt_tready;
  logic         [   DataWidth-1:0] rpt_tdata = '0;
  logic         [   KeepWidth-1:0] rpt_tkeep = '0;
  logic                            rpt_tlast = 1'b0;
  logic                            ord_valid;
  report_type_e                    ord_type;
  logic         [AccountWidth-1:0] ord_account;
  logic         [            31:0] ord_client;
  logic         [    QtyWidth-1:0] ord_quantity;
  slot_report_t                    ord_report = '0;
  logic                            ord_unknown = 1'b0;
  slot_report_t                    slot_report;
  logic                            stat_in;
  logic                            stat_unknown;

  ptr_xrp u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .rst_pin_ni                (rst_n),
      .rpt_tvalid_i              (rpt_tvalid),
      .rpt_tready_o              (rpt_tready),
      .rpt_tdata_i               (rpt_tdata),
      .rpt_tkeep_i               (rpt_tkeep),
      .rpt_tlast_i               (rpt_tlast),
      .top_xrp_init_done_i       (init_done),
      .xrp_ord_valid_o           (ord_valid),
      .xrp_ord_type_o            (ord_type),
      .xrp_ord_account_o         (ord_account),
      .xrp_ord_client_o          (ord_client),
      .xrp_ord_quantity_o        (ord_quantity),
      .ord_xrp_report_i          (ord_report),
      .ord_xrp_unknown_i         (ord_unknown),
      .xrp_slot_report_o         (slot_report),
      .xrp_stat_reports_in_o     (stat_in),
      .xrp_stat_reports_unknown_o(stat_unknown)
  );

  // Beats to send, each with the idle cycles in front of it
  typedef struct {
    int unsigned gap;
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic last;
  } beat_item_t;

  beat_item_t beats[$];

  int unsigned error_count = 0;
  longint unsigned edge_count = 0;

  function automatic void fail(string what);
    error_count++;
    $error("edge %0d: %s", edge_count, what);
    if (error_count >= ErrorLimit) $fatal(1, "too many mismatches");
  endfunction

  // Expectations by edge, in a ring of Horizon edges
  typedef struct {
    bit request;
    logic [7:0] request_type;
    logic [15:0] request_account;
    logic [31:0] request_client;
    logic [15:0] request_quantity;
    bit result;
    slot_report_t report;
    bit unknown;
    bit report_in;
  } expect_t;

  expect_t                          expected               [Horizon];
  // Answers of the stand-in order table, driven at the edge before the cycle they belong to
  bit                               answer_valid           [Horizon];
  slot_report_t                     answer_report          [Horizon];
  bit                               answer_unknown         [Horizon];

  // Model of the specification's framing and ready rule
  bit                               accepted_last = 1'b0;
  bit                               init_done_last = 1'b0;
  int unsigned                      beat_index = 0;
  bit                               discarding = 1'b0;
  logic            [RecordBits-1:0] record;
  int unsigned                      count_in = 0;
  int unsigned                      count_unknown = 0;
  int unsigned                      seen_in = 0;
  int unsigned                      seen_unknown = 0;
  int unsigned                      seen_quote = 0;
  int unsigned                      seen_order_found = 0;
  int unsigned                      seen_order_missing = 0;
  int unsigned                      seen_malformed = 0;
  int unsigned                      seen_range = 0;
  int unsigned                      seen_bad_side = 0;
  int unsigned                      seen_back_to_back = 0;
  int unsigned                      seen_first_cycle = 0;
  longint unsigned                  last_report_edge = 0;
  bit                               stand_in_found = 1'b1;

  function automatic logic [KeepWidth-1:0] keep_bytes(int unsigned bytes);
    logic [KeepWidth-1:0] keep;
    keep = '0;
    for (int unsigned index = 0; index < bytes && index < KeepWidth; index++) keep[index] = 1'b1;
    return keep;
  endfunction

  function automatic void clear_expectations();
    for (int unsigned slot = 0; slot < Horizon; slot++) begin
      expected[slot] = '{default: '0};
      answer_valid[slot] = 1'b0;
      answer_unknown[slot] = 1'b0;
      answer_report[slot] = '0;
    end
  endfunction

  // A whole report: quote reports are translated, single-order reports are asked of the table
  function automatic void report_arrives(longint unsigned at_edge);
    report_t     fields;
    expect_t     request_slot;
    int unsigned result_slot;
    fields = report_t'(record);
    expected[(at_edge+RequestEdges)%Horizon].report_in = 1'b1;
    result_slot = (at_edge + ResultEdges) % Horizon;
    if (at_edge - last_report_edge == 2) seen_back_to_back++;
    last_report_edge = at_edge;
    if (int'(fields.account) >= AccountCount) begin
      expected[result_slot].unknown = 1'b1;
      seen_range++;
    end else if (fields.kind == 8'd0) begin
      if (longint'(fields.instrument) >= longint'(InstrumentCount)) begin
        expected[result_slot].unknown = 1'b1;
        seen_range++;
      end else if (fields.side > 8'd1) begin
        expected[result_slot].unknown = 1'b1;
        seen_bad_side++;
      end else begin
        expected[result_slot].result = 1'b1;
        expected[result_slot].report = '0;
        expected[result_slot].report.valid = 1'b1;
        expected[result_slot].report.rpt_type = report_type_e'(fields.rpt_type);
        expected[result_slot].report.account = fields.account[AccountWidth-1:0];
        expected[result_slot].report.instrument = fields.instrument[InstrumentWidth-1:0];
        expected[result_slot].report.sell = fields.side[0];
        expected[result_slot].report.quantity = fields.qty;
        expected[result_slot].report.version = fields.ref_id;
        seen_quote++;
      end
    end else begin
      request_slot = expected[(at_edge+RequestEdges)%Horizon];
      request_slot.request = 1'b1;
      request_slot.request_type = fields.rpt_type;
      request_slot.request_account = fields.account;
      request_slot.request_client = fields.ref_id;
      request_slot.request_quantity = fields.qty;
      expected[(at_edge+RequestEdges)%Horizon] = request_slot;
    end
  endfunction

  function automatic void beat_arrives(longint unsigned at_edge, logic [DataWidth-1:0] data,
                                       logic [KeepWidth-1:0] keep, logic last);
    bit          final_beat;
    bit          shape_ok;
    int unsigned last_bytes;
    last_bytes = ReportRecordBytes - (ReportBeats - 1) * BeatBytes;
    if (discarding) begin
      if (last) begin
        discarding = 1'b0;
        expected[(at_edge+ResultEdges)%Horizon].unknown = 1'b1;
        seen_malformed++;
      end
      return;
    end
    final_beat = beat_index == ReportBeats - 1;
    shape_ok = (last == final_beat) &&
        (keep == (final_beat ? keep_bytes(last_bytes) : keep_bytes(BeatBytes)));
    if (!shape_ok) begin
      beat_index = 0;
      if (last) begin
        expected[(at_edge+ResultEdges)%Horizon].unknown = 1'b1;
        seen_malformed++;
      end else begin
        discarding = 1'b1;
      end
      return;
    end
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (beat_index * DataWidth + bit_index < RecordBits) begin
        record[beat_index*DataWidth+bit_index] = data[bit_index];
      end
    end
    if (final_beat) begin
      beat_index = 0;
      report_arrives(at_edge);
    end else begin
      beat_index++;
    end
  endfunction

  // Checks at every edge, on the values of the cycle that ends there
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_last = 1'b0;
      init_done_last = 1'b0;
      beat_index = 0;
      discarding = 1'b0;
      clear_expectations();
      ord_report  <= '0;
      ord_unknown <= 1'b0;
    end else begin
      int unsigned slot;
      bit expect_ready;
      bit accept;
      edge_count++;
      slot = edge_count % Horizon;

      // The ready is a register, so it follows init done one edge late
      expect_ready = init_done_last && !(ReportBeats == 1 && accepted_last);
      if (rpt_tready !== expect_ready) begin
        fail($sformatf("ready %b, expected %b", rpt_tready, expect_ready));
      end
      accept = rpt_tvalid && expect_ready;
      accepted_last = accept;
      init_done_last = init_done;

      // Order-table request of a single-order report
      if (ord_valid !== expected[slot].request) begin
        fail($sformatf("order request %b, expected %b", ord_valid, expected[slot].request));
      end else if (ord_valid) begin
        int unsigned answer_slot;
        if (ord_type !== report_type_e'(expected[slot].request_type)
            || ord_account !== expected[slot].request_account[AccountWidth-1:0]
            || ord_client !== expected[slot].request_client
            || ord_quantity !== expected[slot].request_quantity) begin
          fail("order request fields differ from the report");
        end
        answer_slot = (edge_count + ResultEdges - RequestEdges - 1) % Horizon;
        answer_valid[answer_slot] = 1'b1;
        if (stand_in_found) begin
          answer_report[answer_slot] = '0;
          answer_report[answer_slot].valid = 1'b1;
          answer_report[answer_slot].order = 1'b1;
          answer_report[answer_slot].rpt_type = ord_type;
          answer_report[answer_slot].account = ord_account;
          answer_report[answer_slot].instrument = InstrumentWidth'($urandom());
          answer_report[answer_slot].sell = 1'($urandom());
          answer_report[answer_slot].quantity = 16'($urandom());
          answer_report[answer_slot].notional = {$urandom(), $urandom()};
          answer_unknown[answer_slot] = 1'b0;
          expected[(edge_count+ResultEdges-RequestEdges)%Horizon].result = 1'b1;
          expected[(edge_count+ResultEdges-RequestEdges)%Horizon].report =
              answer_report[answer_slot];
          seen_order_found++;
        end else begin
          answer_report[answer_slot] = '0;
          answer_unknown[answer_slot] = 1'b1;
          expected[(edge_count+ResultEdges-RequestEdges)%Horizon].unknown = 1'b1;
          seen_order_missing++;
        end
      end

      // Hand-over to the slot path and statistics
      if (expected[slot].result) begin
        if (slot_report !== expected[slot].report) begin
          fail($sformatf("slot report %p, expected %p", slot_report, expected[slot].report));
        end
      end else if (slot_report.valid !== 1'b0) begin
        fail("slot report valid without a report due");
      end
      if (stat_unknown !== expected[slot].unknown) begin
        fail($sformatf("unknown count pulse %b, expected %b", stat_unknown, expected[slot].unknown
             ));
      end
      if (stat_in !== expected[slot].report_in) begin
        fail($sformatf("report count pulse %b, expected %b", stat_in, expected[slot].report_in));
      end
      seen_in += stat_in;
      seen_unknown += stat_unknown;
      count_in += expected[slot].report_in;
      count_unknown += expected[slot].unknown;
      expected[slot] = '{default: '0};

      // The stand-in table answers in the cycle after this edge
      ord_report  <= answer_valid[slot] ? answer_report[slot] : '0;
      ord_unknown <= answer_valid[slot] && answer_unknown[slot];
      answer_valid[slot] = 1'b0;

      if (accept) begin
        beat_arrives(edge_count, rpt_tdata, rpt_tkeep, rpt_tlast);
      end
    end
  end

  // Driver: a beat is held until it is taken, then the next one follows its gap
  int unsigned gap_left = 0;
  bit          driving = 1'b0;
  bit          hold_valid_in_reset = 1'b0;

  always @(posedge clk) begin
    if (rpt_tvalid && rpt_tready && rst_n) begin
      void'(beats.pop_front());
      rpt_tvalid <= 1'b0;
      driving = 1'b0;
      if (beats.size() != 0) gap_left = beats[0].gap;
    end
    if (!driving && beats.size() != 0 && (rst_n || hold_valid_in_reset)) begin
      if (gap_left == 0 || (rpt_tvalid && !rpt_tready)) begin
        rpt_tvalid <= 1'b1;
        rpt_tdata  <= beats[0].data;
        rpt_tkeep  <= beats[0].keep;
        rpt_tlast  <= beats[0].last;
        driving = 1'b1;
      end else begin
        gap_left--;
      end
    end
  end

  // Traffic
  function automatic logic [RecordBits-1:0] random_record(int unsigned flavour);
    report_t fields;
    fields = '0;
    fields.rpt_type = 8'($urandom_range(0, 5));
    fields.session = 8'($urandom());
    fields.account = 16'($urandom_range(AccountCount - 1));
    fields.instrument = 32'($urandom_range(InstrumentCount - 1));
    fields.side = ($urandom_range(3) == 0) ? 8'($urandom()) : 8'($urandom_range(1));
    fields.kind = ($urandom_range(2) == 0) ? 8'($urandom_range(1, 255)) : 8'($urandom_range(1));
    fields.qty = 16'($urandom());
    fields.price = $urandom();
    fields.ref_id = $urandom();
    fields.reserved = {$urandom(), $urandom(), $urandom()};
    if (flavour == 1) fields.account = 16'($urandom_range(AccountCount, 16'hffff));
    if (flavour == 2) begin
      fields.kind = 8'd0;
      fields.instrument = $urandom_range(InstrumentCount, 32'hffff_ffff);
    end
    return RecordBits'(fields);
  endfunction

  function automatic void add_beat(int unsigned gap, logic [DataWidth-1:0] data,
                                   logic [KeepWidth-1:0] keep, logic last);
    beat_item_t item;
    item.gap  = gap;
    item.data = data;
    item.keep = keep;
    item.last = last;
    beats.push_back(item);
  endfunction

  function automatic logic [DataWidth-1:0] noise();
    logic [DataWidth-1:0] data;
    for (int unsigned word = 0; word < DataWidth / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  // A well-formed report, in the build's packing, with noise above the record
  function automatic void add_report(int unsigned gap, int unsigned inner_gap,
                                     int unsigned flavour);
    logic [RecordBits-1:0] fields;
    fields = random_record(flavour);
    for (int unsigned index = 0; index < ReportBeats; index++) begin
      logic [DataWidth-1:0] data;
      bit final_beat;
      final_beat = index == ReportBeats - 1;
      data = noise();
      for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
        if (index * DataWidth + bit_index < RecordBits) begin
          data[bit_index] = fields[index*DataWidth+bit_index];
        end
      end
      add_beat(index == 0 ? gap : inner_gap, data, final_beat ? keep_bytes(
               ReportRecordBytes - (ReportBeats - 1) * BeatBytes) : keep_bytes(BeatBytes),
               final_beat);
    end
  endfunction

  // A packet of another shape: wrong length, a wrong keep on some beat, or both
  function automatic void add_malformed(int unsigned gap);
    int unsigned length;
    int unsigned bad_beat;
    int unsigned shape;
    shape = $urandom_range(3);
    length = (shape == 0) ? ReportBeats + $urandom_range(1, 3) : (shape == 1 && ReportBeats > 1) ?
        $urandom_range(1, ReportBeats - 1) : ReportBeats;
    if (shape == 1 && ReportBeats == 1) length = $urandom_range(2, 4);
    bad_beat = $urandom_range(length - 1);
    for (int unsigned index = 0; index < length; index++) begin
      logic [KeepWidth-1:0] keep;
      bit final_beat;
      final_beat = index == length - 1;
      keep = (index == ReportBeats - 1) ?
          keep_bytes(ReportRecordBytes - (ReportBeats - 1) * BeatBytes) : keep_bytes(BeatBytes);
      if (shape >= 2 && index == bad_beat) begin
        case ($urandom_range(
            3
        ))
          0: keep = '0;
          1: keep = keep_bytes(BeatBytes);
          2: keep = keep_bytes($urandom_range(1, BeatBytes - 1));
          default: keep = keep ^ (KeepWidth'(1) << $urandom_range(KeepWidth - 1));
        endcase
        if (keep == ((index == ReportBeats - 1) ? keep_bytes(
                ReportRecordBytes - (ReportBeats - 1) * BeatBytes
            ) : keep_bytes(
                BeatBytes
            ))) begin
          keep = keep ^ KeepWidth'(1);
        end
      end
      add_beat(index == 0 ? gap : $urandom_range(0, 1), noise(), keep, final_beat);
    end
  endfunction

  task automatic wait_sent();
    while (beats.size() != 0) @(posedge clk);
    repeat (ResultEdges + 3) @(posedge clk);
  endtask

  initial begin
    int unsigned rounds;
    rounds = 3000;
    void'($value$plusargs("reports=%d", rounds));

    // Ready stays low until init is done
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    add_report(0, 0, 0);
    repeat (5) @(posedge clk);
    if (beats.size() == 0) fail("report taken before init was done");
    init_done = 1'b1;
    wait_sent();

    // Every packing, back to back and with gaps, reports and malformed packets mixed
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      stand_in_found = $urandom_range(3) != 0;
      if (pick < 60)
        add_report($urandom_range(2) == 0 ? $urandom_range(1, 4) : 0, $urandom_range(4
                   ) == 0 ? $urandom_range(1, 2) : 0, 0);
      else if (pick < 66) add_report(0, 0, 1);
      else if (pick < 72) add_report(0, 0, 2);
      else add_malformed($urandom_range(1) == 0 ? 0 : $urandom_range(1, 3));
      if (beats.size() > 8) wait_sent();
    end
    wait_sent();

    // Reset in the middle of a packet, then a beat ready at the first edge after reset
    // Beats already on the bus stay there through the reset
    for (int unsigned trial = 0; trial < 40; trial++) begin
      add_report(0, 0, 0);
      add_malformed(0);
      add_report(0, 0, 0);
      repeat ($urandom_range(1, 2 * ReportBeats + 2)) @(posedge clk);
      @(negedge clk);
      hold_valid_in_reset = 1'b1;
      rst_n = 1'b0;
      init_done = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
      @(negedge clk);
      init_done = 1'b1;
      rst_n = 1'b1;
      if (rpt_tvalid) seen_first_cycle++;
      wait_sent();
      hold_valid_in_reset = 1'b0;
    end

    $display("reports %0d, quote %0d, order found %0d, order missing %0d, out of range %0d",
             count_in, seen_quote, seen_order_found, seen_order_missing, seen_range);
    $display("malformed %0d, back to back %0d, first cycle after reset %0d", seen_malformed,
             seen_back_to_back, seen_first_cycle);
    if (seen_in != count_in)
      fail($sformatf("%0d reports counted, expected %0d", seen_in, count_in));
    if (seen_unknown != count_unknown) begin
      fail($sformatf("%0d unknown counted, expected %0d", seen_unknown, count_unknown));
    end
    if (seen_bad_side == 0) fail("no quote report with a bad side byte");
    if (seen_quote == 0 || seen_order_found == 0 || seen_order_missing == 0 || seen_range == 0
        || seen_malformed == 0 || seen_back_to_back == 0 || seen_first_cycle == 0) begin
      fail("a report case was never produced");
    end
    if (error_count != 0) $fatal(1, "FAIL: %0d mismatches", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule

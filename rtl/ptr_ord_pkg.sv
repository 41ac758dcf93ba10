// Open-order table records and the folding of table writes into a lookup's view
package ptr_ord_pkg;

  import ptr_pkg::*;
  import ptr_cfg_pkg::*;

  localparam int unsigned OrderWays = 4;
  localparam int unsigned OrderWayWidth = $clog2(OrderWays);
  localparam int unsigned OrderSetWidth = $clog2(OrderCount / OrderWays);
  localparam int unsigned ClientWidth = 32;
  localparam int unsigned UnitWidth = PriceWidth + MultiplierWidth;

  typedef struct packed {
    logic [AccountWidth-1:0] account;
    logic [ClientWidth-1:0]  client_id;
  } order_key_t;

  // The unit notional |price| x multiplier prices a fill, and the notional is what a replace
  // takes over. Reports need only the unit notional and order messages only the notional, so
  // the two sit at either end and each copy of a bank stores the slice it reads.
  typedef struct packed {
    logic [NotionalWidth-1:0] notional;
    logic valid;
    order_key_t key;
    logic [InstrumentWidth-1:0] instrument;
    logic sell;
    logic [QtyWidth-1:0] quantity;
    logic [UnitWidth-1:0] unit;
  } order_rec_t;

  localparam int unsigned OrderRecordWidth = $bits(order_rec_t);
  localparam int unsigned OrderCommonWidth = OrderRecordWidth - NotionalWidth - UnitWidth;
  localparam int unsigned OrderSliceLow = UnitWidth;
  localparam int unsigned OrderSliceWidth = OrderCommonWidth + NotionalWidth;
  localparam int unsigned ReportSliceLow = 0;
  localparam int unsigned ReportSliceWidth = UnitWidth + OrderCommonWidth;

  typedef struct packed {
    logic valid;
    logic [OrderSetWidth-1:0] set;
    logic [OrderWayWidth-1:0] way;
    order_rec_t record;
  } table_write_t;

  typedef struct packed {
    logic found;
    logic [OrderWayWidth-1:0] found_way;
    logic [OrderWays-1:0] used;
    order_rec_t record;
  } ord_view_t;


  function automatic logic [OrderSetWidth-1:0] order_set(order_key_t key);
    return key.client_id[OrderSetWidth-1:0] ^ key.client_id[2*OrderSetWidth-1:OrderSetWidth]
        ^ OrderSetWidth'(key.account);
  endfunction

  // A write to the set of a view marks its way, and finds or loses the view's key
  function automatic ord_view_t fold_write(ord_view_t view, order_key_t key,
                                           logic [OrderSetWidth-1:0] set, table_write_t write);
    ord_view_t folded;
    folded = view;
    if (write.valid && write.set == set) begin
      folded.used[write.way] = write.record.valid;
      if (write.record.valid && write.record.key == key) begin
        folded.found = 1'b1;
        folded.found_way = write.way;
        folded.record = write.record;
      end else if (view.found && view.found_way == write.way) begin
        folded.found = 1'b0;
      end
    end
    return folded;
  endfunction

  function automatic logic [OrderWayWidth-1:0] free_way_of(logic [OrderWays-1:0] used);
    logic [OrderWayWidth-1:0] way_index;
    way_index = '0;
    for (int way = OrderWays - 1; way >= 0; way--) begin
      if (!used[way]) way_index = OrderWayWidth'(way);
    end
    return way_index;
  endfunction


  function automatic ord_view_t view_of_row(logic [OrderWays-1:0][OrderRecordWidth-1:0] row,
                                            order_key_t key);
    ord_view_t  view;
    order_rec_t way_record;
    view = '0;
    for (int unsigned way = 0; way < OrderWays; way++) begin
      way_record = order_rec_t'(row[way]);
      view.used[way] = way_record.valid;
      if (way_record.valid && way_record.key == key) begin
        view.found = 1'b1;
        view.found_way = OrderWayWidth'(way);
        view.record = way_record;
      end
    end
    return view;
  endfunction


endpackage

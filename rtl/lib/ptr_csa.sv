// Carry-save reduction of unsigned rows to a sum row and a carry row
//
// Each level turns every full group of three rows into two with 3:2 counters, so the
// depth grows with the log of the row count and no carry runs along a row. The total of
// the rows must fit Width bits: every row is then below 2^Width too, so the carry bit
// shifted out at the top is always zero and sum_o + carry_o equals the total exactly.
module ptr_csa #(
    parameter int unsigned Width = 64,
    parameter int unsigned Rows  = 16
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            carry_o
);

  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = Rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  // Rows only shrink, so this counts the levels still above two rows
  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    for (int unsigned level = 0; level < Rows; level++) begin
      if (rows_after(level) > 2) begin
        levels++;
      end
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  if (Rows < 2) begin : g_rows_check
    $error("ptr_csa needs at least two rows");
  end

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(level);

    logic [Count-1:0][Width-1:0] rows;

    if (level == 0) begin : g_input
      assign rows = rows_i;
    end else begin : g_reduce
      localparam int unsigned Above = rows_after(level - 1);
      localparam int unsigned Groups = Above / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [Width-1:0] first;
        logic [Width-1:0] second;
        logic [Width-1:0] third;

        assign first = g_level[level-1].rows[3*group];
        assign second = g_level[level-1].rows[3*group+1];
        assign third = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = first ^ second ^ third;
        assign rows[2*group+1] = {
          (first[Width-2:0] & second[Width-2:0]) |
          (first[Width-2:0] & third[Width-2:0]) |
          (second[Width-2:0] & third[Width-2:0]),
          1'b0
        };
      end

      // Rows left over from the groups pass down unchanged
      for (genvar rest = 3 * Groups; rest < Above; rest++) begin : g_rest
        assign rows[rest-Groups] = g_level[level-1].rows[rest];
      end
    end
  end

  assign sum_o   = g_level[Levels].rows[0];
  assign carry_o = g_level[Levels].rows[1];

endmodule

// One-read, one-write RAM from two single-port copies and a live-value table
//
// A read goes to the copy that holds the newest value of its row, and a write in the same
// cycle goes to the other copy, which the table then marks as live for the written row. Read
// data comes one cycle after the request, and a read of the row written in the same cycle
// returns the value from before the write.
module ptr_ram_1r1w #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  localparam int unsigned CopyCount = 2;

  // Live-value table
  logic [Depth-1:0] live_q;
  logic             read_copy;
  logic             write_copy;
  logic             read_copy_q;

  assign read_copy  = live_q[rd_addr_i];
  assign write_copy = rd_req_i ? !read_copy : 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (wr_req_i) begin
      live_q[wr_addr_i] <= write_copy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copy_q <= 1'b0;
    end else if (rd_req_i) begin
      read_copy_q <= read_copy;
    end
  end

  // Copies
  logic [CopyCount-1:0][Width-1:0] copy_rdata;

  for (genvar copy = 0; copy < CopyCount; copy++) begin : g_copy
    logic                 request;
    logic                 write;
    logic [AddrWidth-1:0] addr;

    assign write = wr_req_i && (write_copy == 1'(copy));
    assign request = write || (rd_req_i && (read_copy == 1'(copy)));
    assign addr = write ? wr_addr_i : rd_addr_i;

    ptr_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_copy (
        .clk_i  (clk_i),
        .req_i  (request),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(wr_data_i),
        .rdata_o(copy_rdata[copy])
    );
  end

  assign rd_data_o = copy_rdata[read_copy_q];

endmodule

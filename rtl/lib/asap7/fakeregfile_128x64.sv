// Simulation model of the ASAP7 kit's 128x64 two-port register file
//
// Written from the macro's Liberty and LEF views: one read port on rclk (ren_in, raddr_in,
// rdata_out, read data after the rising edge) and one write port on wclk (wen_in, waddr_in,
// wdata_in, wmask_in, sampled at the rising edge). The views do not define what the read data
// holds in other cases, so the model gives unknown data wherever it could differ:
// - after a read-clock edge without a read, and after a read with an unknown enable or address;
// - after a read of an address that is written at the same instant on the write clock, until the
//   next read-clock edge (a later write to that address keeps it unknown too);
// - an unknown write enable, or an unknown address with the enable set, corrupts every word.
// A set bit of wmask_in writes its data bit, and a clear one keeps the stored bit.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;

  logic    [63:0] mem_q       [Words];
  // Time of the last write-clock edge that wrote each word
  realtime        write_time_q[Words];

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      mem_q <= '{default: 'x};
      write_time_q <= '{default: $realtime};
    end else if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      write_time_q[waddr_in] <= $realtime;
    end
  end

  // Read port. The word and the time of the read are kept, and the write port's times tell
  // whether the read met a write of its word at the same instant.
  logic    [63:0] read_q;
  logic           read_on_q;
  logic    [ 6:0] read_addr_q;
  realtime        read_time_q;

  always_ff @(posedge rclk) begin
    read_on_q   <= ren_in === 1'b1 && !$isunknown(raddr_in);
    read_addr_q <= raddr_in;
    read_time_q <= $realtime;
    if (ren_in === 1'b1) begin
      read_q <= mem_q[raddr_in];
    end else begin
      read_q <= 'x;
    end
  end

  logic clash;

  assign clash = read_on_q && write_time_q[read_addr_q] >= read_time_q;
  assign rdata_out = (read_on_q && !clash) ? read_q : 'x;

endmodule

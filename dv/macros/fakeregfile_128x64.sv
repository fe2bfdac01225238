// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128 x 64 register file
// =============================================================================

// The platform gives this macro a LEF and a Liberty view only. The model
// follows the Liberty pins: one read port on rclk, one masked write port on
// wclk, and rdata_out kept until the next read. The views do not say what a
// read returns when a write of the same word is in the same edge, so the
// model fails an assertion there and returns an unknown word. Edges of the
// two clocks at one time step count as one edge, whichever runs first.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem           [128];

  // Last read and write edge, stamped when the edge runs
  time         read_time = 0;
  logic        read_on = 1'b0;
  logic [ 6:0] read_word = '0;
  time         write_time = 0;
  logic        write_on = 1'b0;
  logic [ 6:0] write_word = '0;

  always @(posedge wclk) begin
    write_time = $time;
    write_on   = wen_in;
    write_word = waddr_in;
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      if (read_on && read_time == $time && read_word == waddr_in) begin
        rdata_out <= 'x;
        $error("fakeregfile_128x64 %m: read and write of word %0d in one edge", waddr_in);
      end
    end
  end

  always @(posedge rclk) begin
    read_time = $time;
    read_on   = ren_in;
    read_word = raddr_in;
    if (ren_in) begin
      if (write_on && write_time == $time && write_word == raddr_in) begin
        rdata_out <= 'x;
        $error("fakeregfile_128x64 %m: read and write of word %0d in one edge", raddr_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule

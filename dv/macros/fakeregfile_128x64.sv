// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128 x 64 register file
// =============================================================================

// The platform gives this macro a LEF and a Liberty view only. The model
// follows the Liberty pins: one read and one masked write port on one clock,
// and rdata_out kept until the next read. The views do not say what a read
// returns when a write of the same word is in the same edge, so the model
// fails an assertion there and returns an unknown word.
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

  logic [63:0] mem     [128];
  logic        collide;

  assign collide = ren_in && wen_in && (raddr_in == waddr_in);

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= collide ? 'x : mem[raddr_in];
    end
  end

  // The first edge is not checked, because the wrapper registers that drive
  // the pins start random.
  logic armed;

  initial armed = 1'b0;

  always @(posedge rclk) begin
    armed <= 1'b1;
    if (armed) begin
      assert (!collide)
      else $error("fakeregfile_128x64 %m: read and write of word %0d in one edge", raddr_in);
    end
  end

endmodule

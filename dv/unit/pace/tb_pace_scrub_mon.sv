// =============================================================================
// tb_pace_scrub_mon.sv : time record shadow and stale mark checks
// =============================================================================

module tb_pace_scrub_mon
  import agt_pkg::*;
  import agt_pace_pkg::*;
#(
    parameter  string       NAME        = "dut",
    parameter  int unsigned FLOWS       = 64,
    parameter  int unsigned SCRUB_W     = 12,
    parameter  int unsigned WRITE_SLACK = 16,
    parameter  longint      AGE         = longint'(1) << 30,
    localparam int unsigned FIDX_W      = $clog2(FLOWS)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_init_done,
    input logic [TIME_W-1:0] i_now,

    // Time record write port and the scrubber's grant on it
    input logic              i_rec_we,
    input logic [FIDX_W-1:0] i_rec_waddr,
    input time_rec_t         i_rec_wdata,
    input logic              i_scrub_wr,

    output int unsigned      o_marks,
    output longint           o_max_age,
    output logic [FLOWS-1:0] o_rec_valid
);

  localparam longint PERIOD = longint'(1) << SCRUB_W;

  time_rec_t shadow   [FLOWS];
  longint    passed_at[FLOWS];
  longint    cycle;
  logic [TIME_W-1:0] aged_now;

  // A record may be marked once it lies AGE cycles behind now
  assign aged_now = i_now - TIME_W'(AGE);

  initial begin
    cycle     = 0;
    o_marks   = 0;
    o_max_age = 0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      shadow[f]    = '0;
      passed_at[f] = -1;
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FLOWS; f++) o_rec_valid[f] = shadow[f].valid;
  end

  always @(posedge i_clk) begin
    cycle++;

    // Stale marks
    if (i_rst_n && i_init_done && i_rec_we && i_scrub_wr) begin
      if (i_rec_wdata.valid) begin
        $fatal(1, "FAIL: %s scrubber wrote a valid record to flow %0d", NAME, i_rec_waddr);
      end
      if (!shadow[i_rec_waddr].valid) begin
        $fatal(1, "FAIL: %s scrubber marked flow %0d, whose record is not valid", NAME,
               i_rec_waddr);
      end
      if (serial_lt(aged_now, shadow[i_rec_waddr].elig)) begin
        $fatal(1, "FAIL: %s scrubber marked flow %0d, earliest time %h is less than %0d cycles before %h",
               NAME, i_rec_waddr, shadow[i_rec_waddr].elig, AGE, i_now);
      end
      o_marks++;
    end

    // Record ages
    for (int unsigned f = 0; f < FLOWS; f++) begin
      if (!i_rst_n || !i_init_done || !shadow[f].valid || serial_lt(aged_now, shadow[f].elig)) begin
        passed_at[f] = -1;
      end else if (passed_at[f] < 0) begin
        passed_at[f] = cycle;
      end else begin
        if (cycle - passed_at[f] > o_max_age) o_max_age = cycle - passed_at[f];
        if (cycle - passed_at[f] > PERIOD + WRITE_SLACK) begin
          $fatal(1, "FAIL: %s flow %0d record aged out %0d cycles ago and is still valid", NAME, f,
                 cycle - passed_at[f]);
        end
      end
    end

    // Shadow of the memory
    if (i_rst_n && i_rec_we) begin
      shadow[i_rec_waddr] = i_rec_wdata;
      passed_at[i_rec_waddr] = -1;
    end
  end

endmodule

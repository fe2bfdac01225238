// =============================================================================
// agt_csr_flow_bytes.sv : per-flow sent byte counters in RAM
// =============================================================================

module agt_csr_flow_bytes
  import agt_pkg::*;
  import agt_csr_pkg::*;
#(
    parameter int unsigned FLOWS = 16384
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Sent packets
    input logic              i_sent_valid,
    input logic [FLOW_W-1:0] i_sent_flow,
    input logic [ LEN_W-1:0] i_sent_len,

    // Register reads
    input  logic              i_rd_valid,
    input  logic [FLOW_W-1:0] i_rd_flow,
    output logic              o_rd_ready,
    output logic              o_rd_resp_valid,
    output logic [ CNT_W-1:0] o_rd_value
);

  localparam int unsigned ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1;

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------
  logic              sweep_r;
  logic [ADDR_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + ADDR_W'(1);
      if (32'(sweep_addr_r) == FLOWS - 1) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweep_r;

  // ---------------------------------------------------------------------------
  // Read-modify-write pipeline
  // ---------------------------------------------------------------------------
  // The RAM (read latency 2) is read in the cycle an event or register read
  // is taken, so its data meets stage B. Stage B adds and stage C writes
  // back. The read misses the writes of its own cycle and the two after it,
  // which are those of stages C, D and E when it reaches stage B, so all
  // three are forwarded into stage B. A register read travels the same
  // stages with nothing added and no write.
  logic              a_valid_r;
  logic              a_read_r;
  logic [ADDR_W-1:0] a_flow_r;
  logic [ LEN_W-1:0] a_len_r;
  logic              b_valid_r;
  logic              b_read_r;
  logic [ADDR_W-1:0] b_flow_r;
  logic [ LEN_W-1:0] b_len_r;
  logic              c_valid_r;
  logic              c_read_r;
  logic [ADDR_W-1:0] c_flow_r;
  logic [ CNT_W-1:0] c_sum_r;
  logic              d_valid_r;
  logic [ADDR_W-1:0] d_flow_r;
  logic [ CNT_W-1:0] d_sum_r;
  logic              e_valid_r;
  logic [ADDR_W-1:0] e_flow_r;
  logic [ CNT_W-1:0] e_sum_r;

  logic              event_in;
  logic              take;
  logic [ADDR_W-1:0] take_flow;
  logic [ CNT_W-1:0] ram_rdata;
  logic [ CNT_W-1:0] base;
  logic [ CNT_W-1:0] sum;
  logic              c_write;
  logic              ram_re;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [ CNT_W-1:0] ram_wdata;

  assign event_in   = i_sent_valid && !sweep_r;
  assign o_rd_ready = !event_in && !sweep_r;
  assign c_write    = c_valid_r && !c_read_r;
  assign take       = event_in || i_rd_valid && o_rd_ready;
  assign take_flow  = event_in ? ADDR_W'(i_sent_flow) : ADDR_W'(i_rd_flow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
    end else begin
      a_valid_r <= take;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
      d_valid_r <= c_write;
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_in) begin
      a_read_r <= 1'b0;
      a_len_r  <= i_sent_len;
    end else begin
      a_read_r <= 1'b1;
      a_len_r  <= '0;
    end
    a_flow_r <= take_flow;
    b_read_r <= a_read_r;
    b_flow_r <= a_flow_r;
    b_len_r  <= a_len_r;
    c_read_r <= b_read_r;
    c_flow_r <= b_flow_r;
    c_sum_r  <= sum;
    d_flow_r <= c_flow_r;
    d_sum_r  <= c_sum_r;
    e_flow_r <= d_flow_r;
    e_sum_r  <= d_sum_r;
  end

  // Forwarding, newest first
  always_comb begin
    if (c_write && c_flow_r == b_flow_r) begin
      base = c_sum_r;
    end else if (d_valid_r && d_flow_r == b_flow_r) begin
      base = d_sum_r;
    end else if (e_valid_r && e_flow_r == b_flow_r) begin
      base = e_sum_r;
    end else begin
      base = ram_rdata;
    end
  end

  assign sum = base + CNT_W'(b_len_r);

  // Both ports are held off during reset, when the pipeline flops may still
  // hold their power-up state.
  assign ram_re = i_rst_n && take;

  // Write port: the clear sweep, then stage C
  always_comb begin
    if (sweep_r) begin
      ram_we    = i_rst_n;
      ram_waddr = sweep_addr_r;
      ram_wdata = '0;
    end else begin
      ram_we    = i_rst_n && c_write;
      ram_waddr = c_flow_r;
      ram_wdata = c_sum_r;
    end
  end

  agt_ram_1r1w #(
      .DEPTH       (FLOWS),
      .WIDTH       (CNT_W),
      .READ_LATENCY(2)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(take_flow),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  assign o_rd_resp_valid = c_valid_r && c_read_r;
  assign o_rd_value      = c_sum_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !(i_sent_valid));
  ap_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent_valid && !sweep_r |-> 32'(i_sent_flow) < FLOWS);
  ap_rd_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> 32'(i_rd_flow) < FLOWS);
  ap_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd_flow
  ));
  ap_pipe_idle_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_r |-> !a_valid_r && !b_valid_r && !c_valid_r);
`endif

endmodule

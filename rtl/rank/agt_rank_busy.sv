// =============================================================================
// agt_rank_busy.sv : classes with a flow being ranked
// =============================================================================

module agt_rank_busy
  import agt_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup stage, with the class read from the flow table
    input logic               i_look_valid,
    input logic [CLASS_W-1:0] i_look_class,

    // Tag stage, written to the output queue
    input logic               i_tag_valid,
    input logic [CLASS_W-1:0] i_tag_class,

    // Output queue head taken by the tier lists
    input logic               i_out_take,
    input logic [CLASS_W-1:0] i_out_class,

    output logic [NUM_CLASS-1:0] o_class_busy
);

  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);

  logic [NUM_CLASS-1:0][CNT_W-1:0] queued_r;
  logic [NUM_CLASS-1:0]            busy_nxt;
  logic [NUM_CLASS-1:0]            busy_r;

  // ---------------------------------------------------------------------------
  // Flows in the output queue, by class
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
        queued_r[cls] <= queued_r[cls]
                         + CNT_W'(i_tag_valid && (i_tag_class == CLASS_W'(cls)))
                         - CNT_W'(i_out_take && (i_out_class == CLASS_W'(cls)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  // A flow counts from the cycle after its class is read in the lookup stage.
  // The tag stage reads the program in that cycle, so a class table write
  // checked against this vector never reaches a flow ranked before it. The
  // queue count still holds a flow in the cycle it is taken, and the tier
  // lists count it from the cycle after.
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      busy_nxt[cls] = (i_look_valid && (i_look_class == CLASS_W'(cls)))
                      || (i_tag_valid && (i_tag_class == CLASS_W'(cls)))
                      || (queued_r[cls] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_class_busy = busy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CNT_W+CLASS_W-1:0] queued_total;

  always_comb begin
    queued_total = '0;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      queued_total = queued_total + (CNT_W + CLASS_W)'(queued_r[cls]);
    end
  end

  ap_queued_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queued_total) <= OUT_DEPTH);
  ap_take_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_take |-> queued_r[i_out_class] != '0);
  // The program is read in the tag stage, while the class is counted
  ap_program_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |-> o_class_busy[i_tag_class]);
  ap_tag_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |=> o_class_busy[$past(
      i_tag_class
  )]);
`endif

endmodule

// =============================================================================
// agt_tiers_regfile.sv : flop register file for one record field
// =============================================================================

module agt_tiers_regfile #(
    parameter  int unsigned ENTRIES = 256,
    parameter  int unsigned WIDTH   = 14,
    parameter  int unsigned READS   = 1,
    parameter  int unsigned WRITES  = 2,
    localparam int unsigned IDX_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic i_clk,

    // Reads, data in the same cycle
    input  logic [READS-1:0][IDX_W-1:0] i_rd_idx,
    output logic [READS-1:0][WIDTH-1:0] o_rd_data,

    // Writes, the highest port wins on a shared entry
    input logic [WRITES-1:0]            i_wr_valid,
    input logic [WRITES-1:0][IDX_W-1:0] i_wr_idx,
    input logic [WRITES-1:0][WIDTH-1:0] i_wr_data,

    // Every entry, for compares made ahead of a read
    output logic [ENTRIES-1:0][WIDTH-1:0] o_data
);

  logic [ENTRIES-1:0][  WIDTH-1:0] data_r;
  logic [ENTRIES-1:0][  WIDTH-1:0] data_nxt;

  // Reads and writes are one-hot AND-OR selects, which map to fewer cells
  // than binary mux trees of the same ports.

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic [  READS-1:0][ENTRIES-1:0] rd_sel;

  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
        rd_sel[port][idx] = (i_rd_idx[port] == IDX_W'(idx));
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      o_rd_data[port] = '0;
      for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
        o_rd_data[port] = o_rd_data[port] | ({WIDTH{rd_sel[port][idx]}} & data_r[idx]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][WRITES-1:0] wr_hit;
  logic [ENTRIES-1:0][WRITES-1:0] wr_sel;
  logic [ENTRIES-1:0]             hold;

  always_comb begin
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      for (int unsigned port = 0; port < WRITES; port++) begin
        wr_hit[idx][port] = i_wr_valid[port] && (i_wr_idx[port] == IDX_W'(idx));
      end
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      hold[idx] = 1'b1;
      for (int port = WRITES - 1; port >= 0; port--) begin
        wr_sel[idx][port] = wr_hit[idx][port] && hold[idx];
        hold[idx]         = hold[idx] && !wr_hit[idx][port];
      end
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      data_nxt[idx] = {WIDTH{hold[idx]}} & data_r[idx];
      for (int unsigned port = 0; port < WRITES; port++) begin
        data_nxt[idx] = data_nxt[idx] | ({WIDTH{wr_sel[idx][port]}} & i_wr_data[port]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  assign o_data = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic select_onehot;

  always_comb begin
    select_onehot = 1'b1;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      select_onehot = select_onehot && $onehot({hold[idx], wr_sel[idx]});
    end
  end

  ap_write_select_onehot :
  assert property (@(posedge i_clk) select_onehot);
`endif

endmodule

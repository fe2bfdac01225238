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
    input logic [WRITES-1:0][WIDTH-1:0] i_wr_data
);

  logic [ENTRIES-1:0][WIDTH-1:0] data_r;
  logic [ENTRIES-1:0][WIDTH-1:0] data_nxt;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      o_rd_data[port] = data_r[i_rd_idx[port]];
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      data_nxt[idx] = data_r[idx];
      for (int unsigned port = 0; port < WRITES; port++) begin
        if (i_wr_valid[port] && (i_wr_idx[port] == IDX_W'(idx))) begin
          data_nxt[idx] = i_wr_data[port];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

endmodule

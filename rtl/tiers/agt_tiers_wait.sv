// =============================================================================
// agt_tiers_wait.sv : lists waiting to enter the PIFO
// =============================================================================

module agt_tiers_wait
  import agt_pkg::*;
  import agt_pifo_pkg::*;
  import agt_tiers_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push contest at the slot end
    input  logic        i_slot_end,
    input  logic        i_contest,
    input  logic        i_repush_valid,
    input  pifo_entry_t i_repush,
    output pifo_key_t   o_first_key,
    input  logic        i_first_ahead,
    output logic        o_load_valid,
    output pifo_entry_t o_load,

    // Activation staging
    input  logic        i_stage_valid,
    input  pifo_entry_t i_stage,
    output logic        o_stage_take,

    // Overflow queue
    input  logic        i_queue_valid,
    input  pifo_entry_t i_queue,
    input  logic        i_queue_empty,
    output logic        o_queue_take,
    output logic        o_queue_wr,
    output pifo_entry_t o_queue_wr_data,

    // Age clamp
    input logic [  VALUE_W-1:0] i_threshold,
    input logic [NUM_CLASS-1:0] i_class_time,

    // Classes whose keys break ties by list
    input logic [NUM_CLASS-1:0] i_class_tag,

    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic        [DEPTH-1:0] valid_r;
  pifo_entry_t [DEPTH-1:0] entry_r;
  pifo_key_t   [DEPTH-1:0] key;

  function automatic pifo_key_t full_key(input pifo_entry_t entry);
    return key_of(entry, i_class_tag[entry.list[LIST_W-1-:CLASS_W]]);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      key[i] = full_key(entry_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Order of the waiting entries
  // ---------------------------------------------------------------------------
  // Entry i goes before entry j when its key is earlier, or equal and entry i
  // is older, so that equal keys leave in turn. older_r[i][j] is set when
  // entry i was written before entry j.
  logic [DEPTH-1:0][DEPTH-1:0] older_r;
  logic [DEPTH-1:0]            served_r;
  logic [DEPTH-1:0][DEPTH-1:0] precedes;
  logic [DEPTH-1:0]            first_onehot;
  logic [DEPTH-1:0]            last_onehot;
  logic                        any_valid;
  logic                        full;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      precedes[i][i] = 1'b0;
      for (int unsigned j = i + 1; j < DEPTH; j++) begin
        precedes[i][j] = key_lt(key[i], key[j]) || ((key[i] == key[j]) && older_r[i][j]);
        precedes[j][i] = !precedes[i][j];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      first_onehot[i] = valid_r[i];
      last_onehot[i]  = valid_r[i];
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (j != i && valid_r[j]) begin
          first_onehot[i] = first_onehot[i] && precedes[i][j];
          last_onehot[i]  = last_onehot[i] && precedes[j][i];
        end
      end
    end
  end

  assign any_valid = |valid_r;
  assign full      = &valid_r;

  pifo_entry_t first_entry;
  pifo_entry_t last_entry;

  always_comb begin
    first_entry = '0;
    last_entry  = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      first_entry = first_entry | ({$bits(pifo_entry_t) {first_onehot[i]}} & entry_r[i]);
      last_entry  = last_entry | ({$bits(pifo_entry_t) {last_onehot[i]}} & entry_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Contest: the earlier of the re-push and the first waiting entry
  // ---------------------------------------------------------------------------
  // The re-push key arrives late in the decision cycle. The parent compares
  // the first entry with the next value of every list ahead of the pop and
  // returns the popped list's result in i_first_ahead.
  logic take_first;
  logic displace;

  assign o_first_key  = full_key(first_entry);
  assign take_first   = i_contest && any_valid && (!i_repush_valid || i_first_ahead);
  assign displace     = take_first && i_repush_valid;
  assign o_load_valid = i_contest && (any_valid || i_repush_valid);
  assign o_load       = take_first ? first_entry : i_repush;

  // ---------------------------------------------------------------------------
  // Fill and rotation
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] free_onehot;
  logic             any_free;
  logic             fill_queue;
  logic             fill_stage;
  logic             rotate;
  logic             rotate_in;

  // Only the one-hot form of the result is used
  /* verilator lint_off PINCONNECTEMPTY */
  agt_find_first #(
      .N(DEPTH)
  ) u_free_first (
      .i_vec   (~valid_r),
      .o_found (any_free),
      .o_idx   (),
      .o_onehot(free_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Queue head with its age clamp, as it may have waited for many slots
  pifo_entry_t queue_head;

  always_comb begin
    queue_head = i_queue;
    if (i_class_time[i_queue.list[LIST_W-1-:CLASS_W]] && !serial_lt(
            i_threshold, i_queue.rank.value
        )) begin
      queue_head.rank.value = i_threshold;
    end
  end

  // The queue is served ahead of the staging FIFO to keep arrival order
  assign fill_queue   = any_free && i_queue_valid;
  assign fill_stage   = any_free && !i_queue_valid && i_queue_empty && i_stage_valid;
  assign o_stage_take = fill_stage;

  // With the set full, the queue head is compared with the last entry once a
  // slot, away from the contest. The later one goes to the end of the queue.
  // On an equal key the head joins only in place of a list served since it
  // joined, and otherwise stays at the head. Swapping two unserved lists would
  // let a ring of them pass through the set and the queue without a turn.
  logic last_served;
  logic head_equal;
  logic queue_hold;

  always_comb begin
    last_served = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      last_served = last_served | (last_onehot[i] && served_r[i]);
    end
  end

  assign head_equal      = full_key(queue_head) == full_key(last_entry);
  assign queue_hold      = full && !i_slot_end && i_queue_valid && head_equal && !last_served;
  assign rotate          = full && !i_slot_end && i_queue_valid && !queue_hold;
  assign rotate_in       = rotate && key_le(full_key(queue_head), full_key(last_entry));
  assign o_queue_take    = fill_queue || rotate;
  assign o_queue_wr      = rotate;
  assign o_queue_wr_data = rotate_in ? last_entry : queue_head;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic        [DEPTH-1:0] valid_nxt;
  pifo_entry_t [DEPTH-1:0] entry_nxt;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      valid_nxt[i] = valid_r[i];
      entry_nxt[i] = entry_r[i];
      if (valid_r[i] && i_class_time[entry_r[i].list[LIST_W-1-:CLASS_W]] && !serial_lt(
              i_threshold, entry_r[i].rank.value
          )) begin
        entry_nxt[i].rank.value = i_threshold;
      end

      if (take_first && first_onehot[i]) begin
        valid_nxt[i] = displace;
        entry_nxt[i] = i_repush;
      end else if (rotate_in && last_onehot[i]) begin
        entry_nxt[i] = queue_head;
      end else if (free_onehot[i] && (fill_queue || fill_stage)) begin
        valid_nxt[i] = 1'b1;
        entry_nxt[i] = fill_queue ? queue_head : i_stage;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Age order
  // ---------------------------------------------------------------------------
  // An entry written with a list is younger than every other entry. A fill
  // and a lost push-back can be written in one slot end, and the push-back is
  // then the younger, as its list has just been served.
  logic [DEPTH-1:0]            push_wr;
  logic [DEPTH-1:0]            entry_wr;
  logic [DEPTH-1:0][DEPTH-1:0] older_nxt;
  logic [DEPTH-1:0]            served_nxt;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      push_wr[i] = displace && first_onehot[i];
      entry_wr[i] = push_wr[i] || (rotate_in && last_onehot[i])
                    || (free_onehot[i] && (fill_queue || fill_stage));
      served_nxt[i] = entry_wr[i] ? push_wr[i] : served_r[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (i == j) begin
          older_nxt[i][j] = 1'b0;
        end else if (entry_wr[j]) begin
          older_nxt[i][j] = !entry_wr[i] || push_wr[j];
        end else if (entry_wr[i]) begin
          older_nxt[i][j] = 1'b0;
        end else begin
          older_nxt[i][j] = older_r[i][j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      served_r <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned j = 0; j < DEPTH; j++) begin
          older_r[i][j] <= (i < j);
        end
      end
    end else begin
      valid_r  <= valid_nxt;
      older_r  <= older_nxt;
      served_r <= served_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  always_comb begin
    o_count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      o_count = o_count + CNT_W'(valid_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic list_dup;
  logic load_late;

  always_comb begin
    list_dup  = 1'b0;
    load_late = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = i + 1; j < DEPTH; j++) begin
        list_dup = list_dup | (valid_r[i] && valid_r[j] && (entry_r[i].list == entry_r[j].list));
      end
      // The pushed key is at or ahead of every entry left waiting
      load_late = load_late
                  | (o_load_valid && valid_r[i] && !(take_first && first_onehot[i])
                     && key_lt(key[i], full_key(o_load)));
    end
    load_late = load_late | (displace && key_lt(full_key(i_repush), full_key(o_load)));
  end

  // The age order of the valid entries is strict: every pair is ordered one
  // way and no three entries form a cycle
  logic age_bad;

  always_comb begin
    age_bad = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (i != j && valid_r[i] && valid_r[j]) begin
          age_bad = age_bad | (older_r[i][j] == older_r[j][i]);
          for (int unsigned k = 0; k < DEPTH; k++) begin
            age_bad = age_bad | (valid_r[k] && older_r[i][j] && older_r[j][k] && older_r[k][i]);
          end
        end
      end
    end
  end

  ap_one_entry_per_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !list_dup);
  ap_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !age_bad);
  ap_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      first_onehot
  ) && (any_valid == (first_onehot != '0)));
  ap_last_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      last_onehot
  ) && (any_valid == (last_onehot != '0)));
  ap_load_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_late);
  ap_contest_at_slot_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_contest |-> i_slot_end);
  ap_repush_contest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_repush_valid |-> i_contest);
  ap_equal_join_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotate_in && head_equal |-> last_served);
  ap_fill_stage_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_stage |-> i_queue_empty);
  ap_first_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_repush_valid && any_valid
    |-> (i_first_ahead == key_le(
      o_first_key, full_key(i_repush)
  )));
`endif

endmodule

rtl/pkg/agt_pkg.sv
rtl/csr/agt_csr_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/rank/agt_rank_pkg.sv
rtl/pace/agt_pace_pkg.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/tiers/agt_tiers_pkg.sv
rtl/egress/agt_egress_pkg.sv
rtl/flowq/agt_flowq_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1p.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_rr_arb.sv
rtl/prim/agt_find_first.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/prim/agt_scrub.sv
rtl/ingress/agt_ingress_pkg.sv
rtl/ingress/agt_ingress_stage.sv
rtl/ingress/agt_ingress_pend.sv
rtl/ingress/agt_ingress_wr.sv
rtl/ingress/agt_ingress_cq.sv
rtl/ingress/agt_ingress.sv
rtl/admit/agt_admit_acct.sv
rtl/admit/agt_admit.sv
rtl/cellbuf/agt_cellbuf_bank.sv
rtl/cellbuf/agt_cellbuf_data.sv
rtl/cellbuf/agt_cellbuf_freelist.sv
rtl/cellbuf/agt_cellbuf_links.sv
rtl/cellbuf/agt_cellbuf_walker.sv
rtl/cellbuf/agt_cellbuf_audit.sv
rtl/cellbuf/agt_cellbuf.sv
rtl/flowq/agt_flowq_pipe.sv
rtl/flowq/agt_flowq_flush.sv
rtl/flowq/agt_flowq.sv
rtl/egress/agt_egress_fetch.sv
rtl/egress/agt_egress_budget.sv
rtl/egress/agt_egress.sv
rtl/rank/agt_rank_vtime.sv
rtl/rank/agt_rank_vhist.sv
rtl/rank/agt_rank_busy.sv
rtl/rank/agt_rank_weights.sv
rtl/rank/agt_rank.sv
rtl/pace/agt_pace_bucket.sv
rtl/pace/agt_pace_shaper.sv
rtl/pace/agt_pace_event.sv
rtl/pace/agt_pace_hold.sv
rtl/pace/agt_pace_wheel.sv
rtl/pace/agt_pace.sv
rtl/tiers/agt_tiers_pushq.sv
rtl/tiers/agt_tiers_wait.sv
rtl/tiers/agt_tiers_regfile.sv
rtl/tiers/agt_tiers_node.sv
rtl/tiers/agt_tiers.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
rtl/csr/agt_csr_cnt_bank.sv
rtl/csr/agt_csr_stats.sv
rtl/csr/agt_csr_flow_bytes.sv
rtl/csr/agt_csr_cfg.sv
rtl/csr/agt_csr_flush.sv
rtl/csr/agt_csr_regs.sv
rtl/csr/agt_csr_errors.sv
rtl/csr/agt_csr_apb.sv
rtl/csr/agt_csr.sv
rtl/top/agt_top.sv

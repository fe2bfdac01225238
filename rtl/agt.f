rtl/pkg/agt_pkg.sv
rtl/csr/agt_csr_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_1p.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_rr_arb.sv
rtl/prim/agt_find_first.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/ingress/agt_ingress_pkg.sv
rtl/ingress/agt_ingress_pend.sv
rtl/ingress/agt_ingress_wr.sv
rtl/ingress/agt_ingress_cq.sv
rtl/ingress/agt_ingress.sv
rtl/admit/agt_admit_acct.sv
rtl/admit/agt_admit.sv
rtl/cellbuf/agt_cellbuf.sv
rtl/flowq/agt_flowq.sv
rtl/egress/agt_egress.sv
rtl/rank/agt_rank.sv
rtl/pace/agt_pace.sv
rtl/tiers/agt_tiers.sv
rtl/pifo/agt_pifo.sv
rtl/csr/agt_csr_cnt_bank.sv
rtl/csr/agt_csr_stats.sv
rtl/csr/agt_csr_flow_bytes.sv
rtl/csr/agt_csr_cfg.sv
rtl/csr/agt_csr_flush.sv
rtl/csr/agt_csr_regs.sv
rtl/csr/agt_csr_apb.sv
rtl/csr/agt_csr.sv
rtl/top/agt_top.sv

# =============================================================================
# M22.eqy : admission counters against the extra class iteration
# =============================================================================

[gold]
read_slang -D SYNTHESIS --top agt_admit_acct gold/rtl/pkg/agt_pkg.sv gold/rtl/prim/agt_fifo.sv gold/rtl/prim/agt_rr_arb.sv gold/rtl/admit/agt_admit_acct.sv
prep -top agt_admit_acct
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS --top agt_admit_acct rtl/pkg/agt_pkg.sv rtl/prim/agt_fifo.sv rtl/prim/agt_rr_arb.sv rtl/admit/agt_admit_acct.sv
prep -top agt_admit_acct
memory_map
opt -full

[strategy sat]
use sat
depth 5

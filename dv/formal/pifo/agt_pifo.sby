# =============================================================================
# agt_pifo.sby : agt_pifo proofs and covers at eight entries
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 18

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FV_WINDOW -D FV_FIXED_TABLE agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
bmc: read_slang -D FORMAL agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
cover: read_slang -D FORMAL agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prep -top agt_pifo_fv

[files]
rtl/pkg/agt_pkg.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/prim/agt_find_first.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
dv/formal/pifo/agt_pifo_fv.sv

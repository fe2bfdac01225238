# =============================================================================
# agt_pifo.sby : agt_pifo proofs and covers at eight entries
# =============================================================================

[tasks]
prove_pipe
prove_shape
prove_order
prove_le
prove_source
prove_place
prove_next_hold
prove_next_push
prove_next_pop
prove_next_replace
prove_next_ahead
prove_next_subst
prove_output
bmc
cover
class_change
class_free

[options]
prove_pipe: mode prove
prove_pipe: depth 1
prove_shape: mode prove
prove_shape: depth 1
prove_order: mode prove
prove_order: depth 1
prove_le: mode prove
prove_le: depth 1
prove_source: mode prove
prove_source: depth 1
prove_place: mode prove
prove_place: depth 1
prove_next_hold: mode prove
prove_next_hold: depth 1
prove_next_push: mode prove
prove_next_push: depth 1
prove_next_pop: mode prove
prove_next_pop: depth 1
prove_next_replace: mode prove
prove_next_replace: depth 1
prove_next_ahead: mode prove
prove_next_ahead: depth 1
prove_next_subst: mode prove
prove_next_subst: depth 1
prove_output: mode prove
prove_output: depth 1
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 18
class_change: mode bmc
class_change: depth 10
class_free: mode bmc
class_free: depth 12

[engines]
smtbmc bitwuzla

[script]
# Property groups: assert, assume in the same cycle, or assume one cycle late
prove_pipe: read_slang -D FORMAL -D FV_PIPE=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_shape: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assert -D FV_ORDER_PRIOR -D FV_LE_PRIOR agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_order: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE_PRIOR -D FV_NEXT_PRIOR -D FV_ORDER=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_source: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_le: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_place: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_PLACE=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_hold: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=1 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_push: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=2 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_pop: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=4 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_replace: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=8 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_ahead: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=16 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_next_subst: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assert -D FV_CASES=32 agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prove_output: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_OUTPUT=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
bmc: read_slang -D FORMAL -D FV_PIPE=assert -D FV_SHAPE=assert -D FV_ORDER=assert -D FV_LE=assert -D FV_OUTPUT=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
cover: read_slang -D FORMAL -D FV_PIPE=assume -D FV_SHAPE=assume -D FV_ORDER=assume -D FV_LE=assume -D FV_SOURCE=assume -D FV_PLACE=assume -D FV_NEXT=assume -D FV_CASES=63 -D FV_OUTPUT=assume agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
class_change: read_slang -D FORMAL -D FV_CLASS_RULE -D FV_SHAPE=assert agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
class_free: read_slang -D FORMAL -D FV_CLASS_FREE agt_pkg.sv agt_pifo_pkg.sv agt_find_first.sv agt_pifo_group.sv agt_pifo.sv agt_pifo_fv.sv --top agt_pifo_fv
prep -top agt_pifo_fv

[files]
rtl/pkg/agt_pkg.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/prim/agt_find_first.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
dv/formal/pifo/agt_pifo_fv.sv

# =============================================================================
# top.mk : top-level testbench builds and runs
# =============================================================================
# Included by the Makefile, whose sim_build, SIM_RUN and BUILD it uses.

TOP_DIR     := $(BUILD)/top
TOP_RESULTS := $(BUILD)/results
TOP_LIST    ?= dv/tb/tests.list
TOP_SRCS    := $(call f_deps,dv/tb/tb.f) $(RTL_F) $(RTL_SRCS) \
               $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh \
                 dv/model/sched/*.sv dv/model/sched/*.svh dv/cover/*.sv dv/tb/*.c) \
               sw/agt_regs.h Makefile dv/tb/top.mk
TOP_ARGS    := --timescale 1ns/1ps -f dv/tb/tb.f

# -----------------------------------------------------------------------------
# Builds: default size and reduced size
# -----------------------------------------------------------------------------
TOP_SIZE_full    :=
TOP_SIZE_reduced := -GFLOWS=1024 -GCELLS=1024 -GTIERS=4

$(TOP_DIR)/full/sim $(TOP_DIR)/reduced/sim: $(TOP_DIR)/%/sim: $(TOP_SRCS)
	$(call sim_build,$(TOP_DIR)/$*,tb_top,$(TOP_ARGS) $(TOP_SIZE_$*))

.PHONY: top-build
top-build: $(TOP_DIR)/full/sim $(TOP_DIR)/reduced/sim

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# One job per test and seed, in list order (longest first): <name>:<size>:
# <cycle limit>:<seed>. Only the sizes the list names are built.
TOP_JOBS := $(shell grep -v '^\s*\#' $(TOP_LIST) | \
              awk 'NF >= 4 { for (i = 4; i <= NF; i++) print $$1 ":" $$2 ":" $$3 ":" $$i }')
top_field = $(word $(1),$(subst :, ,$(2)))
TOP_RUNS := $(foreach job,$(TOP_JOBS),top-$(call top_field,1,$(job))-seed$(call top_field,4,$(job)))

TOP_SIMS := $(foreach size,$(sort $(foreach job,$(TOP_JOBS),$(call top_field,2,$(job)))),$(TOP_DIR)/$(size)/sim)

.PHONY: top $(TOP_RUNS)

# The builds come first, so that both start before the runs take the slots.
top: $(TOP_SIMS) $(TOP_RUNS)
	@bash dv/tb/run_top.sh verdict $(TOP_RESULTS) $(TOP_LIST)

define TOP_RULE
top-$(1)-seed$(4): $(TOP_DIR)/$(2)/sim
	@mkdir -p $(TOP_RESULTS)
	@bash dv/tb/run_top.sh run $(TOP_DIR)/$(2)/sim $(TOP_RESULTS) $(1) $(3) $(4) "$(SIM_RUN)"
endef
$(foreach job,$(TOP_JOBS),$(eval $(call TOP_RULE,$(call top_field,1,$(job)),$(call top_field,2,$(job)),$(call top_field,3,$(job)),$(call top_field,4,$(job)))))

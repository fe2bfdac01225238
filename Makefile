# =============================================================================
# Makefile : lint, simulation, elaboration and mutation runs
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

RTL_F       := rtl/agt.f
RTL_SRCS    := $(shell cat $(RTL_F))

# Unit testbenches: dv/unit/<name>/tb.f, top module tb_<name>, seeds in
# dv/unit/<name>/seeds (one per line).
UNITS       := $(sort $(notdir $(wildcard dv/unit/*)))

# Simulation build flags. Random initial state comes from --x-initial unique
# and the +verilator+rand+reset+2 run argument.
SIM_FLAGS   := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -CFLAGS -O1
SIM_RUN     := +verilator+rand+reset+2

.PHONY: all ci lint test unit top elab mutants clean $(addprefix unit-,$(UNITS))

all: lint test elab

# The CI entry point
ci: lint elab test mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module agt_top
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module agt_top \
	  -GFLOWS=1024 -GCELLS=1024 -GTIERS=4
	$(SLANG) -q -f $(RTL_F) --top agt_top

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: unit top

unit: $(addprefix unit-,$(UNITS))
	@bash dv/scripts/summary.sh $(BUILD)/results $(UNITS)

define UNIT_RULE
unit-$(1):
	@mkdir -p $(BUILD)/unit/$(1) $(BUILD)/results
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$(1)/tb.f --top-module tb_$(1) \
	  --Mdir $(BUILD)/unit/$(1) -o sim
	@bash dv/scripts/run_seeds.sh $(BUILD)/unit/$(1)/sim dv/unit/$(1)/seeds \
	  $(BUILD)/results/unit-$(1) "$(SIM_RUN)"
endef
$(foreach u,$(UNITS),$(eval $(call UNIT_RULE,$(u))))

top:
	@if [ -f dv/tb/tb.f ]; then $(MAKE) --no-print-directory -f dv/tb/top.mk \
	  BUILD=$(BUILD) JOBS=$(JOBS) SIM_FLAGS="$(SIM_FLAGS)" SIM_RUN="$(SIM_RUN)"; \
	else echo "top: no top-level testbench"; exit 1; fi

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
# Yosys drives an undriven net with x after read_slang, so undriven nets and
# ports are caught by slang's own diagnostics, promoted to errors.
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	$(SLANG) -q -D SYNTHESIS -f $(RTL_F) --top agt_top \
	  -Wunassigned-variable -Wundriven-port \
	  -Werror=unassigned-variable -Werror=undriven-port

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Units whose own tests pass; their rows of dv/mutants/table.tsv run in CI.
MUTANT_UNITS ?=

mutants:
	python3 dv/mutants/mutate.py run --build $(abspath $(BUILD))/mutants --jobs 4 $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

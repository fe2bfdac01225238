# =============================================================================
# Makefile : lint, tests, coverage, formal, mutants and synthesis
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
               --x-assign unique --x-initial unique -CFLAGS -O1 \
               --coverage-line --coverage-user
SIM_RUN     := +verilator+rand+reset+2

# Each run writes its own coverage file (dv/scripts/run_seeds.sh, run_top.sh).
export COVERAGE := 1

.PHONY: all ci lint test unit top elab mutants clean $(addprefix unit-,$(UNITS))

all: lint test elab

# The CI entry point
ci: lint elab test coverage mutants formal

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
MUTANT_UNITS ?= ingress admit cellbuf flowq egress rank pace tiers pifo csr

mutants:
	python3 dv/mutants/mutate.py run --build $(abspath $(BUILD))/mutants --jobs 4 $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
# make synth UNIT=<module> SYN_PARAMS="NAME=value ..." synthesizes and times
# one unit, or the full-size top by default. make pnr lays out the units of
# PNR_UNITS one by one at the reduced size of the top, because the reduced top
# is past 40,000 cells. All runs use syn/config.mk and syn/constraint.sdc.
UNIT        ?= agt_top
SYN_PARAMS  ?=
NUM_CORES   ?= 3
export NUM_CORES

SYN_MACRO_SRCS := rtl/prim/agt_ram_1p_macro.sv rtl/prim/agt_ram_1r1w_macro.sv
SYN_SRCS       := $(abspath $(RTL_SRCS) $(filter-out $(RTL_SRCS),$(SYN_MACRO_SRCS)))

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
syn_tag    = $(1)$(if $(strip $(2)),_$(subst =,,$(subst $(syn_space),_,$(strip $(2)))))

# ORFS runs in a clean make environment. abc stalls when TERM is unset or
# TMPDIR is long, so both are set here.
define syn_flow
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=$${TERM:-dumb} \
	  make --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD)/syn/$(2)) \
	  SYN_ROOT=$(CURDIR) SYN_DESIGN=$(1) SYN_NICKNAME=$(2) \
	  SYN_PARAMS="$(subst =, ,$(3))" SYN_SOURCES="$(SYN_SRCS)" \
	  SYN_STAGE=$(4) SYN_REPORT_DIR=$(abspath $(BUILD)/syn/$(2)) \
	  $(5)
endef

SYN_TAG := $(call syn_tag,$(UNIT),$(SYN_PARAMS))

.PHONY: synth pnr syn-check

syn-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "syn: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }

synth: syn-check
	@mkdir -p $(BUILD)/syn/$(SYN_TAG)
	@rm -f $(BUILD)/syn/$(SYN_TAG)/summary.txt
	$(call syn_flow,$(UNIT),$(SYN_TAG),$(SYN_PARAMS),synth,synth)
	$(call syn_flow,$(UNIT),$(SYN_TAG),$(SYN_PARAMS),synth,\
	  run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=report)
	@cp $(BUILD)/syn/$(SYN_TAG)/reports/asap7/$(SYN_TAG)/base/synth_stat.txt $(BUILD)/syn/$(SYN_TAG)/
	@test -s $(BUILD)/syn/$(SYN_TAG)/summary.txt

# Each unit at the parameters that agt_top gives it with FLOWS=1024,
# CELLS=1024 and TIERS=4
PNR_UNITS   ?= agt_egress agt_admit agt_rank agt_tiers agt_pifo agt_flowq agt_cellbuf \
               agt_pace agt_csr agt_ingress

PNR_agt_ingress := FLOWS=1024 CELLS=1024
PNR_agt_admit   := FLOWS=1024 CELLS=1024
PNR_agt_cellbuf := CELLS=1024
PNR_agt_flowq   := FLOWS=1024 CELLS=1024
PNR_agt_egress  :=
PNR_agt_rank    := FLOWS=1024 TIERS=4
PNR_agt_pace    := FLOWS=1024
PNR_agt_tiers   := FLOWS=1024 TIERS=4
PNR_agt_pifo    := ENTRIES=32
PNR_agt_csr     := FLOWS=1024 CELLS=1024 TIERS=4

pnr: $(addprefix pnr-,$(PNR_UNITS))

define PNR_RULE
.PHONY: pnr-$(1)
pnr-$(1): syn-check
	@mkdir -p $(BUILD)/syn/$$(call syn_tag,$(1),$$(PNR_$(1)))
	@rm -f $(BUILD)/syn/$$(call syn_tag,$(1),$$(PNR_$(1)))/summary.txt
	$$(call syn_flow,$(1),$$(call syn_tag,$(1),$$(PNR_$(1))),$$(PNR_$(1)),final,finish)
	$$(call syn_flow,$(1),$$(call syn_tag,$(1),$$(PNR_$(1))),$$(PNR_$(1)),final,\
	  run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=report)
	python3 syn/check_pnr.py $(BUILD)/syn/$$(call syn_tag,$(1),$$(PNR_$(1)))
endef
$(foreach u,agt_ingress agt_admit agt_cellbuf agt_flowq agt_egress agt_rank agt_pace \
  agt_tiers agt_pifo agt_csr,$(eval $(call PNR_RULE,$(u))))

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every simulation build carries block and branch counters, and every run of
# the test target leaves its own coverage file beside its log in
# $(BUILD)/results. The coverage target merges them, reports each unit
# against the target and fails on any cover point of dv/cover unreached, so
# it runs after test.
COV_BUILD  := $(BUILD)/cov
COV_TARGET := 90
COV_RUNS   := $(addprefix unit-,$(UNITS)) top

.PHONY: coverage

coverage:
	@rm -rf $(COV_BUILD) && mkdir -p $(COV_BUILD)
	@dats=$$(ls $(BUILD)/results/*.dat 2>/dev/null); \
	  if [ -n "$$dats" ]; then verilator_coverage --write $(COV_BUILD)/merged.dat $$dats && \
	  verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-all $(COV_BUILD)/merged.dat; \
	  else echo "coverage: no coverage files in $(BUILD)/results"; fi
	python3 dv/coverage/cov_report.py --data $(COV_BUILD)/merged.dat --runs $(BUILD)/results \
	  --exclude dv/coverage/exclusions --target $(COV_TARGET) \
	  --uncovered $(COV_BUILD)/uncovered.txt $(COV_RUNS)

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
# Proofs and covers of agt_pifo (8 entries) and the cell buffer free list
# (16 cells, induction at 4), and a random run of the same properties in
# Verilator. Jobs run four at a time.
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  := dv/formal/pifo/agt_pifo.sby:bmc \
                dv/formal/pifo/agt_pifo.sby:prove \
                dv/formal/pifo/agt_pifo.sby:cover \
                dv/formal/freelist/agt_cellbuf_freelist.sby:bmc \
                dv/formal/freelist/agt_cellbuf_freelist.sby:prove \
                dv/formal/freelist/agt_cellbuf_freelist.sby:cover \
                sim:tb_pifo_fv:dv/formal/sim/pifo.f \
                sim:tb_cellbuf_freelist_fv:dv/formal/sim/freelist.f

.PHONY: formal

formal:
	@bash dv/formal/run.sh $(FORMAL_BUILD) $(VERILATOR) $(FORMAL_JOBS)

# =============================================================================
# Makefile : lint, tests, coverage, formal, mutants and synthesis
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE     ?= verible-verilog-format

RTL_F       := rtl/agt.f
RTL_SRCS    := $(shell cat $(RTL_F))
RTL_ALL     := $(sort $(wildcard rtl/*/*.sv))

# Unit testbenches: dv/unit/<name>/tb.f, top module tb_<name>, seeds in
# dv/unit/<name>/seeds (one per line). Testbench files that several units
# share sit in dv/unit itself. UNIT_ORDER starts the longest builds
# first, after tiers32, whose one seed runs for about 160 seconds.
UNITS       := $(sort $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))
UNIT_ORDER  := tiers32 pifo csr egress tiers pace ingress flowq rank admit cellbuf sched_model
UNIT_ORDER  := $(filter $(UNITS),$(UNIT_ORDER)) $(filter-out $(UNIT_ORDER),$(UNITS))

# -----------------------------------------------------------------------------
# Simulation builds
# -----------------------------------------------------------------------------
# Verilator writes one C++ file per split, and the C++ is compiled by a
# sub-make under this make's job server, so the compiles of every testbench,
# the runs and the mutants share JOBS slots. Random initial state comes from
# --x-initial unique and the +verilator+rand+reset+2 run argument.
SIM_FLAGS   := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 0 \
               --coverage-line --coverage-user
SIM_RUN     := +verilator+rand+reset+2

# Model code at SIM_OPT, run-once setup code at -O0. The PIFO and CSR unit
# testbenches are built at -O0, because their C++ is the largest and their
# runs are short, so -O1 costs more compile time than it saves in the runs. ccache keeps every object, so a
# mutant recompiles only the files its fault changes. HOME may be empty, so
# the cache lives in the build folder. Objects, archives and precompiled
# headers are deleted once the binary is linked, because they take most of the
# disk of a build and ccache holds the objects.
SIM_OPT       := -O1
SIM_OPT_pifo  := -O0
SIM_OPT_csr   := -O0
SIM_CXX        = OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
                 OBJCACHE=$(shell command -v ccache >/dev/null && echo ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Unit testbenches are compiled without Verilator's precompiled header. The
# header embeds the absolute path of its build folder, so with it every
# mutant copy missed ccache on nearly every file; without it a mutant
# recompiles only the files its fault changes.
SIM_NO_PCH    := VK_PCH_I_FAST= VK_PCH_I_SLOW=

# sim_build(folder, top module, verilator arguments, C++ optimisation,
#           extra sub-make arguments)
define sim_build
	@rm -f $(1)/sim && mkdir -p $(1)
	@echo "verilate $(1)"
	@$(VERILATOR) $(SIM_FLAGS) $(3) --top-module $(2) --Mdir $(1) -o sim > $(1)/verilate.log 2>&1 \
	  || { tail -30 $(1)/verilate.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(call SIM_CXX,$(or $(4),$(SIM_OPT))) $(5) > $(1)/compile.log 2>&1 \
	  || { grep -m 30 -B2 -A8 'error' $(1)/compile.log || tail -30 $(1)/compile.log; exit 1; }
	@rm -f $(1)/*.o $(1)/*.a $(1)/*.gch
endef

# Files a .f list names, the headers in its include folders, and the list
f_deps = $(1) $(filter %.sv %.svh %.v,$(shell cat $(1))) \
         $(foreach d,$(patsubst +incdir+%,%,$(filter +incdir+%,$(shell cat $(1)))),$(wildcard $(d)/*.sv $(d)/*.svh))

# Each run writes its own coverage file (dv/scripts/run_seeds.sh, run_top.sh).
export COVERAGE := 1

.PHONY: all ci ci-checks lint lint-verilator lint-slang lint-format test unit top elab \
        mutants clean $(addprefix unit-,$(UNITS))

all: lint test elab

# Top-level builds and runs; TOP_LIST picks the tests (dv/tb/tests.list).
include dv/tb/top.mk

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------
# One job server runs every check, longest chains first: the top-level and
# unit builds, their runs, formal, the mutants once their unit is built (so
# ccache holds its objects), lint and elab. Coverage merges the run files
# once the runs are done. A failing check does not stop the others, and any
# failure fails ci.
ci:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) ci-checks || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	echo "ci: $$([ $$status -eq 0 ] && echo passed || echo FAILED)"; exit $$status

ci-checks: $(TOP_SIMS) $(foreach u,$(UNIT_ORDER),$(BUILD)/unit/$(u)/sim) top unit formal mutants lint elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module agt_top
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module agt_top \
	  -GFLOWS=1024 -GCELLS=1024 -GTIERS=4

lint-slang:
	$(SLANG) -q -f $(RTL_F) --top agt_top

# Every RTL file must be as Verible formats it.
lint-format:
	@command -v $(VERIBLE) > /dev/null || { echo "lint-format: no $(VERIBLE)"; exit 1; }
	@fail=0; for file in $(RTL_ALL); do $(VERIBLE) --verify $$file || fail=1; done; \
	[ $$fail -eq 0 ] && echo "format: $(words $(RTL_ALL)) files as Verible formats them"; exit $$fail

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: unit top

unit: $(addprefix unit-,$(UNIT_ORDER))
	@bash dv/scripts/summary.sh $(BUILD)/results $(addprefix unit-,$(UNITS))

# Each seed is its own job. unit-<name>-seed<seed> runs one seed and keeps
# its verdict, and unit-<name> reports every seed and fails if any failed.
define UNIT_RULE
SEEDS_$(1) := $$(shell grep -v '^\#' dv/unit/$(1)/seeds 2>/dev/null || echo 1)

$(BUILD)/unit/$(1)/sim: $$(call f_deps,dv/unit/$(1)/tb.f) $$(wildcard dv/unit/$(1)/*) Makefile
	$$(call sim_build,$(BUILD)/unit/$(1),tb_$(1),-f dv/unit/$(1)/tb.f,$$(SIM_OPT_$(1)),$$(SIM_NO_PCH))

.PHONY: $$(foreach s,$$(SEEDS_$(1)),unit-$(1)-seed$$(s))
$$(foreach s,$$(SEEDS_$(1)),unit-$(1)-seed$$(s)): unit-$(1)-seed%: $(BUILD)/unit/$(1)/sim
	@mkdir -p $(BUILD)/results
	@bash dv/scripts/run_seeds.sh run $(BUILD)/unit/$(1)/sim $(BUILD)/results/unit-$(1) $$* "$(SIM_RUN)"

unit-$(1): $$(foreach s,$$(SEEDS_$(1)),unit-$(1)-seed$$(s))
	@bash dv/scripts/run_seeds.sh count $(BUILD)/results/unit-$(1) $$(SEEDS_$(1))
endef
$(foreach u,$(UNITS),$(eval $(call UNIT_RULE,$(u))))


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
# Each row is a job that waits for its unit's own build, so that the mutant
# build finds the unchanged objects in ccache.
MUTANT_UNITS ?= ingress admit cellbuf flowq egress rank pace tiers pifo csr
MUTANT_BUILD := $(abspath $(BUILD))/mutants
MUTANT_ROWS  := $(shell python3 dv/mutants/mutate.py rows $(MUTANT_UNITS))
MUTANT_IDS   := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))

.PHONY: $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@python3 dv/mutants/mutate.py report --build $(MUTANT_BUILD) $(MUTANT_UNITS)

# A row is printed as <id>:<unit of its test>, or <id>: for an eqy proof.
define MUTANT_RULE
mutant-$(1):$(if $(2), $(BUILD)/unit/$(2)/sim)
	+@python3 dv/mutants/mutate.py one --build $(MUTANT_BUILD) $(1)
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call MUTANT_RULE,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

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

SYN_MACRO_SRCS := rtl/prim/agt_ram_1p_macro.sv rtl/prim/agt_ram_1r1w_macro.sv rtl/prim/agt_clk_inv.sv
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
# CELLS=1024 and TIERS=4. A unit past about 50,000 cells there is laid out by
# its submodules, each at the parameters its parent gives it, because routing
# 60,000 cells takes 18 GB. A submodule still past the limit is split again.
PNR_UNITS   ?= agt_egress agt_admit agt_rank agt_tiers agt_pifo agt_flowq agt_ingress \
               $(PNR_SPLIT_cellbuf) $(PNR_SPLIT_pace) $(PNR_SPLIT_csr)

PNR_agt_ingress := FLOWS=1024 CELLS=1024
PNR_agt_admit   := FLOWS=1024 CELLS=1024
PNR_agt_flowq   := FLOWS=1024 CELLS=1024
PNR_agt_egress  :=
PNR_agt_rank    := FLOWS=1024 TIERS=4
PNR_agt_tiers   := FLOWS=1024 TIERS=4
PNR_agt_pifo    := ENTRIES=32
PNR_agt_cellbuf := CELLS=1024
PNR_agt_pace    := FLOWS=1024
PNR_agt_csr     := FLOWS=1024 CELLS=1024 TIERS=4

# Split units. The four data banks of agt_cellbuf are one module, so one
# layout serves them. The unit parameters above stay for make gate.
PNR_SPLIT_cellbuf    := agt_cellbuf_bank agt_cellbuf_audit agt_cellbuf_freelist \
                        agt_cellbuf_links agt_cellbuf_walker
PNR_agt_cellbuf_bank     := CELLS=1024 SKID_DEPTH=4
PNR_agt_cellbuf_audit    := CELLS=1024
PNR_agt_cellbuf_freelist := CELLS=1024 PF_DEPTH=16
PNR_agt_cellbuf_links    := CELLS=1024
PNR_agt_cellbuf_walker   :=

PNR_SPLIT_pace       := agt_pace_event agt_pace_wheel agt_pace_shaper
PNR_agt_pace_event   := FLOWS=1024
PNR_agt_pace_wheel   := FLOWS=1024
PNR_agt_pace_shaper  :=

PNR_SPLIT_csr        := agt_csr_stats agt_csr_regs agt_csr_errors agt_csr_flow_bytes \
                        agt_csr_apb agt_csr_cfg agt_csr_flush
PNR_agt_csr_stats      :=
PNR_agt_csr_regs       := FLOWS=1024 CELLS=1024 TIERS=4
PNR_agt_csr_errors     := FLOWS=1024 CELLS=1024
PNR_agt_csr_flow_bytes := FLOWS=1024
PNR_agt_csr_apb        := FLOWS=1024 TIERS=4
PNR_agt_csr_cfg        :=
PNR_agt_csr_flush      :=

PNR_TARGETS := agt_ingress agt_admit agt_flowq agt_egress agt_rank agt_tiers agt_pifo \
               $(PNR_SPLIT_cellbuf) $(PNR_SPLIT_pace) $(PNR_SPLIT_csr)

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
$(foreach u,$(PNR_TARGETS),$(eval $(call PNR_RULE,$(u))))

# make gate UNIT=<unit> simulates the unit's synthesized netlist in Icarus,
# from X, through reset (dv/gate/tb_gate_<unit>.sv). The netlist is that of
# its make pnr run, or of make synth at the same parameters, which writes the
# same folder; GATE_NET names another.
GATE_TAG   = $(call syn_tag,$(UNIT),$(PNR_$(UNIT)))
GATE_NET   = $(BUILD)/syn/$(GATE_TAG)/results/asap7/$(GATE_TAG)/base/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MACROS = $(wildcard dv/macros/*.sv)

.PHONY: gate
gate: syn-check
	@test -f $(GATE_NET) || { echo "FAIL gate: no netlist $(GATE_NET), run make pnr first"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 -I dv/gate -o $(BUILD)/gate/$(UNIT).vvp -s tb_gate_$(subst agt_,,$(UNIT)) \
	  dv/gate/tb_gate_$(subst agt_,,$(UNIT)).sv $(GATE_NET) $(GATE_CELLS) $(GATE_MACROS) \
	  > $(BUILD)/gate/$(UNIT).build.log 2>&1
	vvp -n $(BUILD)/gate/$(UNIT).vvp | tee $(BUILD)/gate/$(UNIT).log
	@grep -q "^PASS" $(BUILD)/gate/$(UNIT).log

# make gate-top UNIT=agt_egress TEST=smoke runs one test of dv/tb/tests.list,
# at its size, cycle limit and checks, in the top-level testbench with the
# unit replaced by GATE_NET. The RTL files of modules the netlist defines are
# left out of the file list, and so are the unit's cover points and every
# cover file bound into a module the netlist defines (agt_pace_cover for a
# split agt_pace_wheel layout), whose internal nets are gone. The platform
# flop models are replaced by dv/gate/asap7_seq_cells.sv, whose header gives
# the reason. GATE_NAME names the build folder, so that a changed copy of a
# netlist can be built beside the original. A unit with make pnr parameters
# is synthesized at the reduced size and runs only in the reduced build,
# where agt_top passes it the parameters the netlist was made with. Its
# netlist has no parameters left, so PINNOTFOUND is made a warning, and the
# build fails on any such warning but a parameter override. Verilation is
# never skipped, so that the warnings are always in the log. TEST_SIZE runs
# a test in the other build, as for smoke, which the test selection knows at
# the default size only, with a reduced netlist.
TEST       ?= smoke
SEED       ?= 1
TEST_SIZE  ?=
GATE_NAME  ?= $(UNIT)
GATE_JOB    = $(shell awk '$$1 == "$(TEST)" { print $$2, $$3; exit }' dv/tb/tests.list)
GATE_SIZE   = $(or $(TEST_SIZE),$(word 1,$(GATE_JOB)))
GATE_LIMIT  = $(word 2,$(GATE_JOB))
GATE_DIR    = $(BUILD)/gate/top-$(GATE_NAME)
GATE_MODS   = $(shell sed -n 's/^module \([A-Za-z_][A-Za-z0-9_]*\)[^A-Za-z0-9_].*/\1/p' $(GATE_NET) 2>/dev/null)
GATE_RTL    = $(filter-out $(foreach m,$(GATE_MODS),%/$(m).sv),$(RTL_SRCS))
GATE_VCELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_seq_cells.sv
GATE_COVER  = dv/cover/$(UNIT)_cover.sv $(if $(strip $(GATE_MODS)),$(shell grep -l -E \
              '^bind ($(subst $(syn_space),|,$(strip $(GATE_MODS))))[^A-Za-z0-9_]' dv/cover/*.sv))

.PHONY: gate-top FORCE
gate-top: $(GATE_DIR)/$(GATE_SIZE)/sim
	@mkdir -p $(GATE_DIR)/results
	@bash dv/tb/run_top.sh run $< $(GATE_DIR)/results $(TEST) $(GATE_LIMIT) $(SEED) "$(SIM_RUN)"
	@test -f $(GATE_DIR)/results/top-$(TEST).seed$(SEED).ok

# The list is rewritten only when it changes, so a new netlist rebuilds. Runs
# of one build may share it.
$(GATE_DIR)/tb.f: FORCE
	@test -n "$(GATE_JOB)" || { echo "FAIL gate-top: no test $(TEST) in dv/tb/tests.list"; exit 1; }
	@test "$(GATE_SIZE)" = full -o "$(GATE_SIZE)" = reduced || \
	  { echo "FAIL gate-top: TEST_SIZE $(GATE_SIZE) is neither full nor reduced"; exit 1; }
	@test -f $(GATE_NET) || { echo "FAIL gate-top: no netlist $(GATE_NET)"; exit 1; }
	@test -z "$(PNR_$(UNIT))" -o "$(GATE_SIZE)" = reduced || \
	  { echo "FAIL gate-top: $(TEST) runs at $(GATE_SIZE) size, the $(UNIT) netlist is reduced"; exit 1; }
	@test -n "$(filter $(UNIT),$(GATE_MODS))" || { echo "FAIL gate-top: $(GATE_NET) has no module $(UNIT)"; exit 1; }
	@mkdir -p $(@D)
	@{ printf '%s\n' $(GATE_RTL) $(abspath $(GATE_NET)) $(GATE_VCELLS) $(GATE_MACROS); \
	   grep -v -x -F -e '-f rtl/agt.f' $(addprefix -e ,$(sort $(GATE_COVER))) dv/tb/tb.f; } > $@.$$$$ && \
	{ cmp -s $@.$$$$ $@ && rm $@.$$$$ || mv $@.$$$$ $@; }

FORCE:

$(GATE_DIR)/full/sim $(GATE_DIR)/reduced/sim: $(GATE_DIR)/%/sim: $(GATE_DIR)/tb.f $(wildcard $(GATE_NET)) dv/gate/asap7_seq_cells.sv $(TOP_SRCS)
	$(call sim_build,$(GATE_DIR)/$*,tb_top,--timescale 1ns/1ps --no-skip-identical -Wwarn-PINNOTFOUND -f $(GATE_DIR)/tb.f $(TOP_SIZE_$*))
	@! grep '%Warning-PINNOTFOUND' $(GATE_DIR)/$*/verilate.log | grep -v 'Parameter not found' || \
	  { rm -f $@; echo "FAIL gate-top: port not found, see $(GATE_DIR)/$*/verilate.log"; exit 1; }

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
# Proofs and covers of agt_pifo (8 entries), a bounded check of its order
# under class table changes, the cell buffer free list (16 cells, and 8 cells
# with a 4-entry prefetch for the refill limit), and a random run of the same
# properties in Verilator. Jobs run four at a time, the longest first.
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  := dv/formal/pifo/agt_pifo.sby:class_change \
                dv/formal/pifo/agt_pifo.sby:cover \
                dv/formal/pifo/agt_pifo.sby:bmc \
                dv/formal/pifo/agt_pifo.sby:prove_source \
                dv/formal/pifo/agt_pifo.sby:prove_place \
                dv/formal/pifo/agt_pifo.sby:prove_next_replace \
                dv/formal/pifo/agt_pifo.sby:prove_order \
                dv/formal/pifo/agt_pifo.sby:prove_next_ahead \
                dv/formal/pifo/agt_pifo.sby:prove_next_push \
                dv/formal/pifo/agt_pifo.sby:prove_next_pop \
                dv/formal/pifo/agt_pifo.sby:prove_next_subst \
                dv/formal/pifo/agt_pifo.sby:prove_next_hold \
                dv/formal/pifo/agt_pifo.sby:prove_le \
                dv/formal/pifo/agt_pifo.sby:prove_output \
                dv/formal/pifo/agt_pifo.sby:prove_shape \
                dv/formal/pifo/agt_pifo.sby:prove_pipe \
                dv/formal/freelist/agt_cellbuf_freelist.sby:prove \
                dv/formal/freelist/agt_cellbuf_freelist.sby:refill \
                dv/formal/freelist/agt_cellbuf_freelist.sby:bmc \
                dv/formal/freelist/agt_cellbuf_freelist.sby:cover \
                sim:tb_pifo_fv:dv/formal/sim/pifo.f \
                sim:tb_cellbuf_freelist_fv:dv/formal/sim/freelist.f

.PHONY: formal

formal:
	@bash dv/formal/run.sh $(FORMAL_BUILD) $(VERILATOR) $(FORMAL_JOBS)

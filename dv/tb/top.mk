# =============================================================================
# top.mk : build and run the top-level testbench
# =============================================================================

BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SIM_FLAGS   ?= --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -CFLAGS -O1
SIM_RUN     ?= +verilator+rand+reset+2

TOP_DIR     := $(BUILD)/top
RESULTS     := $(BUILD)/results
TB_SRCS     := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/model/*.sv dv/model/*.svh dv/model/sched/*.sv dv/model/sched/*.svh dv/cover/*.sv)
RTL_SRCS    := $(shell cat rtl/agt.f)
TB_FLAGS    := --timescale 1ns/1ps -f dv/tb/tb.f --top-module tb_top -o sim

# -----------------------------------------------------------------------------
# Builds: default size and reduced size
# -----------------------------------------------------------------------------
SIM_FULL    := $(TOP_DIR)/full/sim
SIM_REDUCED := $(TOP_DIR)/reduced/sim
REDUCED     := -GFLOWS=1024 -GCELLS=1024 -GTIERS=4

.PHONY: top top-build

top: top-build
	@mkdir -p $(RESULTS)
	@bash dv/tb/run_top.sh $(TOP_DIR) $(RESULTS) "$(SIM_RUN)" $(JOBS)

top-build:
	@$(MAKE) --no-print-directory -f dv/tb/top.mk -j2 BUILD=$(BUILD) JOBS=$(JOBS) \
	  SIM_FLAGS="$(SIM_FLAGS)" $(SIM_FULL) $(SIM_REDUCED)

$(SIM_FULL): $(TB_SRCS) $(RTL_SRCS) rtl/agt.f
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) $(TB_FLAGS) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

$(SIM_REDUCED): $(TB_SRCS) $(RTL_SRCS) rtl/agt.f
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) $(TB_FLAGS) $(REDUCED) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

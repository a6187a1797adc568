# Gate-level top-level test

GATE_OUT      ?= build/gate
GATE_CFG_FILE := dv/gate/mvr_gate_cfg.svh
GATE_TEST     ?= smoke
GATE_SEED     ?= 1
GATE_THREADS  ?= 2
GATE_TIMEOUT  ?= 7200
GATE_MAX_CYCLES ?= 400000
GATE_MEMORY_LIMIT ?= 16384

KIT_CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
KIT_SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GATE_RTL := $(shell sed -e 's/\#.*//' rtl/mvr_top.f rtl/common.f | grep '^rtl/.*\.sv$$' | grep -v '^rtl/models/')

.PHONY: gate-test gate-synth gate-rtl

# Synthesize mvr_top at the configuration of GATE_CFG_FILE
# The SystemVerilog value of GATE_CFG is read from that file and given to synthesis as the
# top parameter, so the netlist and the testbench are built from one definition. The
# bitmap lookup's line buffer is a flop array of 4,384 bits, over the default limit of
# 4,096 for memories built from flops.
$(GATE_OUT)/netlist.v: $(GATE_RTL) $(GATE_CFG_FILE) $(SYNTH_SCRIPT) $(SYNTH_SDC)
	@test -n "$(PDK_ROOT)" || { echo "gate: PDK_ROOT must be set"; exit 1; }
	@rm -f $@; mkdir -p $(GATE_OUT)
	@cfg=$$(tr '\n' ' ' < $(GATE_CFG_FILE) | sed -n 's/.*GATE_CFG = \([^;]*\);.*/\1/p' | tr -s ' '); \
	test -n "$$cfg" || { echo "gate: no GATE_CFG value in $(GATE_CFG_FILE)"; exit 1; }; \
	echo "gate: synthesizing mvr_top with CFG $$cfg, $(GATE_THREADS) threads"; \
	start=$$(date +%s); \
	if SYNTH_THREADS=$(GATE_THREADS) SYNTH_MEMORY_LIMITS=gate=$(GATE_MEMORY_LIMIT) \
	    SYNTH_KEEP_MODULES='$(SYNTH_KEEP_MODULES)' \
	    $(SYNTH_TOOL) $(SYNTH_SCRIPT) gate mvr_top $(GATE_OUT)/synth $(SYNTH_SDC) \
	    rtl/mvr_top.f "{CFG=$$cfg}" "" > $(GATE_OUT)/synth.log 2>&1; then :; else \
	  grep -h "ERROR" $(GATE_OUT)/synth.log | head -n 5; \
	  echo "gate: synthesis FAILED, see $(GATE_OUT)/synth.log"; exit 1; \
	fi; \
	test -s $(GATE_OUT)/synth/netlist.v || { echo "gate: synthesis wrote no netlist"; exit 1; }; \
	echo "gate: synthesis took $$(( $$(date +%s) - start )) s wall," \
	  "$$(sed -n 's/^cells=//p' $(GATE_OUT)/synth/record.txt) cells," \
	  "$$(sed -n 's/^registers=//p' $(GATE_OUT)/synth/record.txt) registers," \
	  "$$(sed -n 's/^macros=//p' $(GATE_OUT)/synth/record.txt) macros"; \
	cp $(GATE_OUT)/synth/netlist.v $@

gate-synth: $(GATE_OUT)/netlist.v

# File list of the netlist run: the package for the testbench, the netlist, the kit's cell
# models and the models of the macros that the netlist holds
define gate_files_sh
{ echo rtl/mvr_pkg.sv; echo $(GATE_OUT)/netlist.v; \
  echo "-v $(KIT_CELL_MODELS)/sg13g2_udp.v"; echo "-v $(KIT_CELL_MODELS)/sg13g2_stdcell.v"; \
  for core in $(KIT_SRAM_MODELS)/RM_IHPSG13_*_core_*.v; do echo "-v $$core"; done; \
  for macro in $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(GATE_OUT)/netlist.v | sort -u); do \
    test -s $(KIT_SRAM_MODELS)/$$macro.v || { echo "gate: no kit model for $$macro" >&2; exit 1; }; \
    echo "-v $(KIT_SRAM_MODELS)/$$macro.v"; \
  done; \
  echo "-f dv/gate/bench.f"; } > $(GATE_OUT)/netlist.f; \
test -s $(KIT_CELL_MODELS)/sg13g2_stdcell.v || { echo "gate: no kit cell models"; exit 1; }
endef

# Run one test on a file list, from unknown values: no register or memory is initialized,
# and the kit's timing blocks are left out (-nospecify), so the netlist runs with zero delay.
# Only exit status 0 with the pass line, the line of known control outputs and the cycle
# count passes.
define gate_run_sh
start=$$(date +%s); \
echo "gate: $(1) run of $(GATE_TEST), seed $(GATE_SEED), $(GATE_THREADS) threads, limit $(GATE_TIMEOUT) s"; \
timeout --kill-after=30 $(GATE_TIMEOUT) poppy sim --threads $(GATE_THREADS) \
  --build-threads $(GATE_THREADS) --timescale 1ns/1ps -nospecify $(2) -f $(3) --top tb_gate \
  --seed $(GATE_SEED) +seed=$(GATE_SEED) +TEST=$(GATE_TEST) +max_cycles=$(GATE_MAX_CYCLES) 2>&1 \
  | tee $(GATE_OUT)/$(1).log | grep --line-buffered -E '^\[|rror|TEST PASSED|atal'; \
status=$${PIPESTATUS[0]}; wall=$$(( $$(date +%s) - start )); \
test $$status -ne 124 && test $$status -ne 137 || { echo "gate: $(1) run TIMED OUT after $$wall s"; exit 1; }; \
test $$status -eq 0 || { echo "gate: $(1) run FAILED with status $$status after $$wall s"; exit 1; }; \
grep -q '^TEST PASSED' $(GATE_OUT)/$(1).log || { echo "gate: $(1) run has no pass line"; exit 1; }; \
grep -q '] control outputs: [1-9][0-9]* samples since reset release, 0 unknown$$' $(GATE_OUT)/$(1).log \
  || { echo "gate: $(1) run has no line of known control outputs"; exit 1; }; \
cycles=$$(sed -n 's/.* [0-9]* checked, \([0-9]*\) cycles$$/\1/p' $(GATE_OUT)/$(1).log | tail -n 1); \
test -n "$$cycles" || { echo "gate: $(1) run has no cycle count"; exit 1; }; \
echo "gate: $(1) run PASSED, $$cycles cycles in $$wall s wall"
endef

# Run the test on the netlist
gate-test: SHELL := /bin/bash
gate-test: $(GATE_OUT)/netlist.v
	@$(gate_files_sh)
	@$(call gate_run_sh,netlist,+define+MVR_GATE_NETLIST,$(GATE_OUT)/netlist.f)

# The same testbench and configuration on the RTL, for comparison
gate-rtl: SHELL := /bin/bash
gate-rtl:
	@mkdir -p $(GATE_OUT)
	@$(call gate_run_sh,rtl,,dv/gate/rtl.f)

# Mildura-VR build and check targets

include tools/tools.mk
include tools/synth.mk
include syn/top.mk

BUILD     := build
JOBS      ?= $(shell nproc)
FILTER    ?=
FORMAL_FILTER ?=
PYTHON    ?= python3

# Shipped builds: top module and its file list
LINT_BUILDS ?= $(shell awk '!/^ *#/ && NF >= 2 {print $$1 ":" $$2}' rtl/builds.txt)

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --error-limit=50 -Werror

.PHONY: all ci lint test times elab perf regress clean versions synth synth-top pnr pnr-summary equiv mutants coverage formal

all: lint test elab

# The test command with its targets side by side. They share JOBS cores through make's
# job server, and the lines of different targets interleave, each kept whole.
CI_TARGETS ?= lint test elab mutants formal coverage

ci:
	+@$(MAKE) --no-print-directory --output-sync=line -j$(JOBS) $(CI_TARGETS)

# Builds side by side, one make target each, unless an outer make already runs in parallel
LINT_TOPS := $(foreach build,$(LINT_BUILDS),$(firstword $(subst :, ,$(build))))
list_of = $(word 2,$(subst :, ,$(filter $(1):%,$(LINT_BUILDS))))
SUB_MAKE = $(MAKE) --no-print-directory --output-sync=target \
  $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

lint:
	+@$(SUB_MAKE) $(addprefix lint-,$(LINT_TOPS))
	@echo "lint: clean"

lint-%:
	@echo "lint: $* (Verilator)"
	@$(VERILATOR_LINT) -f $(call list_of,$*) -f rtl/models.f --top-module $*
	@echo "lint: $* (slang)"
	@$(SLANG_LINT) -f $(call list_of,$*) -f rtl/models.f --top $* -q

test:
	+@$(PYTHON) dv/run_tests.py --template '$(SIM_TEMPLATE)' --jobs $(JOBS) \
	  --out $(BUILD)/test --timeout 1800 --filter '$(FILTER)' --cover-line '$(SIM_COVER_LINE)'

# Random regression on more seeds, outside CI
SEEDS ?= 20
regress:
	+@$(PYTHON) dv/run_tests.py --template '$(SIM_TEMPLATE)' --jobs $(JOBS) \
	  --out $(BUILD)/regress --manifest dv/tests/manifest_regress.txt --timeout 1800 \
	  --filter '^top/' --seeds $(SEEDS)

# Typical test times for a fresh checkout's order, from the last full make test
times:
	@$(PYTHON) dv/run_tests.py --save-times --out $(BUILD)/test

# Long top-level measurements, outside CI
perf:
	@$(PYTHON) dv/run_tests.py --template '$(SIM_TEMPLATE)' --jobs $(JOBS) \
	  --out $(BUILD)/perf --manifest dv/tests/manifest_long.txt --timeout 14400 \
	  --filter '^top/'

# Port-only declarations of the SRAM macros for the elaboration check
$(BUILD)/blackbox.sv: $(wildcard rtl/models/RM_*.sv)
	@mkdir -p $(BUILD)
	@awk '/^module/,/^\);/ { print } /^\);/ { print "endmodule" }' $^ > $@

elab: $(BUILD)/blackbox.sv
	+@$(SUB_MAKE) $(addprefix elab-,$(LINT_TOPS))
	@echo "elab: clean"

elab-%: $(BUILD)/blackbox.sv
	@echo "elab: $*"
	@$(call elab_cmd,$*,$(BUILD)/blackbox.sv,$(call list_of,$*)) > $(BUILD)/elab_$*.log 2>&1 \
	  || { cat $(BUILD)/elab_$*.log; exit 1; }
	@tail -n 3 $(BUILD)/elab_$*.log

# Line and branch coverage of the listed runs against the 90% target, with the cover points
coverage:
	+@$(PYTHON) dv/coverage.py --jobs $(JOBS) --out $(BUILD)/coverage

# Every formal/*/*.sby task; fails on a failed, undecided or broken proof
formal:
	+@$(PYTHON) formal/run.py --jobs $(JOBS) --out $(BUILD)/formal --timeout 2700 --filter '$(FORMAL_FILTER)'

# Units whose mutants run, added when their own tests first pass
MUTANT_UNITS ?= regs ras axi_shared frontend warp traverse vfetch interp slicebuf composite illum fifo skid rr_arb \
  mul div div_pipe sqrt crc32 secded ram

mutants:
	+@$(PYTHON) dv/mutants/run.py --template '$(SIM_TEMPLATE)' --jobs $(JOBS) \
	  --build-template '$(SIM_BUILD_TEMPLATE)' --units '$(MUTANT_UNITS)'

# Unit synthesis and timing at the slow corner
synth:
	@$(synth_all)

# Whole-design synthesis and timing of mvr_top, summarized in build/synth/top/summary.txt
synth-top:
	@$(synth_top)

# Layout of PNR_UNITS with the stock flow, outside CI
pnr:
	@$(pnr_all)
	@$(MAKE) --no-print-directory pnr-summary

# Table of the layout reports of PNR_UNITS
PNR_REPORTS = $(PNR_OUT)/reports/ihp-sg13g2/mildura_vr
PNR_LOGS    = $(PNR_OUT)/logs/ihp-sg13g2/mildura_vr

pnr-summary:
	@$(PYTHON) syn/layout_summary.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --out $(PNR_OUT)/summary.txt $(PNR_UNITS)

# Equivalence of synthesized and routed netlists to the RTL, outside CI
equiv:
	@$(equiv_all)

versions:
	@$(tool_versions)

clean:
	rm -rf $(BUILD)

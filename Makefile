# Mildura-VR build and check targets

include tools/tools.mk
include tools/synth.mk
include syn/top.mk

BUILD     := build
JOBS      ?= $(shell nproc)
FILTER    ?=
PYTHON    ?= python3

# Shipped builds: top module and its file list
LINT_BUILDS ?= $(shell awk '!/^ *#/ && NF >= 2 {print $$1 ":" $$2}' rtl/builds.txt)

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --error-limit=50 -Werror

.PHONY: all lint test elab perf clean versions synth synth-top pnr pnr-summary equiv mutants coverage formal

all: lint test elab

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint: $$top (Verilator)"; \
	  $(VERILATOR_LINT) -f $$list -f rtl/models.f --top-module $$top; \
	  echo "lint: $$top (slang)"; \
	  $(SLANG_LINT) -f $$list -f rtl/models.f --top $$top -q; \
	done; echo "lint: clean"

test:
	@$(PYTHON) dv/run_tests.py --template '$(SIM_TEMPLATE)' --jobs $(JOBS) \
	  --out $(BUILD)/test --timeout 1800 --filter '$(FILTER)'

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
	@set -e; for build in $(LINT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "elab: $$top"; \
	  $(call elab_cmd,$$top,$(BUILD)/blackbox.sv,$$list) > $(BUILD)/elab_$$top.log 2>&1 \
	    || { cat $(BUILD)/elab_$$top.log; exit 1; }; \
	  tail -n 3 $(BUILD)/elab_$$top.log; \
	done; echo "elab: clean"

# Line and branch coverage of the unit tests against the 90% target
coverage:
	@$(PYTHON) dv/coverage.py --jobs $(JOBS) --out $(BUILD)/coverage

# Every formal/*/*.sby task; fails on a failed, undecided or broken proof
formal:
	@$(PYTHON) formal/run.py --jobs 4 --out $(BUILD)/formal

# Units whose mutants run, added when their own tests first pass
MUTANT_UNITS ?= regs ras axi_shared frontend warp traverse vfetch interp slicebuf composite illum fifo skid rr_arb \
  mul div div_pipe sqrt crc32 secded ram

mutants:
	@$(PYTHON) dv/mutants/run.py --template '$(SIM_TEMPLATE)' \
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

# Synthesis, layout and equivalence commands

SYNTH_TOOL   := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
LAYOUT_EXE   ?= $(shell command -v laypnr)
EQUIV_TOOL   := eqcheck

SYNTH_UNITS ?= syn/units.txt
SYNTH_SDC   ?= syn/constraints.sdc
SYNTH_OUT   ?= build/synth
SYNTH_JOBS  ?= 2
SYNTH_FILTER ?=
SYNTH_STAGES ?= 0
SYNTH_TOP   ?= top
SYNTH_MARGIN ?= 0.5

# Units whose flop arrays are larger than the default memory limit, as unit=bits
# The fetch's limit fits the bitmap lookup's line buffer of 32 SECDED words of 137 bits.
export SYNTH_MEMORY_LIMITS ?= vfetch=4384 top=16384

PNR_CONFIG ?= syn/config.mk
PNR_OUT    ?= build/pnr
PNR_CORES  ?= $(SYNTH_JOBS)
PNR_UNITS  ?= rr_arb_8 skid fifo div_32_16 ram_sp_4096x36 mul_12x12 ram_dp_1024x32 \
  mul_s17x12 regs div_pipe_32_16 sqrt_40 mul_24x24 ram_sp_512x256 mul_s32x32 crc32 \
  axi_shared ras ram_sp_64x32 ram_dp_32x64 gradient_lane traverse frontend warp \
  classify interp
PNR_UNITS  += illum_p4
EQUIV_UNITS ?= $(PNR_UNITS)

KIT_CELLS  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
KIT_MACROS = $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))

# Synthesize one unit: name, top, sources and parameters come as words of a units line
define synth_one_sh
name=$$1; top=$$2; shift 2; sources=; parameters=; \
for word in "$$@"; do \
  case $$word in *=*) parameters="$$parameters $$word" ;; *) sources="$$sources $$word" ;; esac; \
done; \
out=$(SYNTH_OUT)/$$name; rm -rf $$out; mkdir -p $$out; \
echo "synth: $$name ($$top) started"; \
stages=; if [ "$${SYNTH_STAGES:-$(SYNTH_STAGES)}" = 1 ]; then stages=$$out/equiv/stages; mkdir -p $$out/equiv; fi; \
if $(SYNTH_TOOL) $(SYNTH_SCRIPT) $$name $$top $$out $(SYNTH_SDC) "$$sources" "$$parameters" $$stages \
    > $$out/synth.log 2>&1; then \
  sed -n -e "s/.*FLOW-040.* met with \([0-9.]*\) ns to spare.*/estimate_slack=\1/p" \
    -e "s/.*FLOW-040.* missed by \([0-9.]*\) ns.*/estimate_slack=-\1/p" \
    -e "s/.*FLOW-042.*/out_of_reach=yes/p" \
    -e "s/.*FLOW-046.* runs from \([^ ]*\) to \([^ ;,]*\).*/estimate_path=\1 -> \2/p" \
    $$out/synth.log >> $$out/record.txt; \
  echo "synth: $$name finished, worst slack $$(sed -n "s/^slack=//p" $$out/record.txt) ns"; \
else \
  { echo "unit=$$name"; echo "top=$$top"; echo "status=failed"; \
    grep -m 1 -h "ERROR" $$out/synth.log | sed "s/^/error=/"; } > $$out/record.txt; \
  echo "synth: $$name FAILED, see $$out/synth.log"; \
fi
endef

# Table of every unit record, then the worst paths and failing endpoints of each unit
# The whole design has a summary of its own, so its record is left out even when
# make synth-top has run in the same folder.
define synth_summary_sh
records=; for unit in $$(sed -e 's/#.*//' -e '/^ *$$/d' $(SYNTH_UNITS) | \
    awk -v top=$(SYNTH_TOP) '$$1 != top { print $$1 }'); do \
  if [ -s $(SYNTH_OUT)/$$unit/record.txt ]; then records="$$records $(SYNTH_OUT)/$$unit/record.txt"; fi; \
done; \
{ echo "Synthesis at the slow corner (1.08 V, 125 C), clock 10.417 ns"; echo; \
  printf '%-16s %-15s %8s %7s %10s %10s %7s %7s %5s  %s\n' \
    unit top cells regs area_um2 macro_um2 wns_ns est_ns depth macros; \
  for record in $$records; do \
    awk -F= '{ v[$$1] = substr($$0, length($$1) + 2) } END { \
      if (v["status"] == "failed") { printf "%-16s %-15s FAILED: %s\n", v["unit"], v["top"], v["error"]; exit } \
      printf "%-16s %-15s %8s %7s %10.0f %10.0f %7s %7s %5s  %s\n", v["unit"], v["top"], v["cells"], \
        v["registers"], v["area"], v["macro_area"], v["slack"], v["estimate_slack"], v["depth"], \
        v["macros"] }' $$record; \
  done; \
  echo; echo "Units whose clock is out of reach, so other paths may miss by as much as the worst:" \
    $$(grep -l '^out_of_reach=yes' $$records /dev/null | xargs -r -n 1 dirname | xargs -r -n 1 basename); \
  echo; echo "Worst path of each unit (timing report, then layout estimate)"; \
  for record in $$records; do \
    awk -F= '{ v[$$1] = substr($$0, length($$1) + 2) } END { if (v["status"] != "failed") \
      printf "%s %s\n  report:   %s -> %s\n  estimate: %s\n", v["unit"], v["parameters"], \
        v["start"], v["end"], v["estimate_path"] }' $$record; \
  done; \
  echo; echo "Failing registers in the timing report: worst slack (ns), endpoints, end <- start"; \
  for record in $$records; do \
    dir=$$(dirname $$record); \
    if [ -s $$dir/failing_groups.txt ]; then \
      echo "$$(basename $$dir):"; head -n 12 $$dir/failing_groups.txt; \
    fi; \
  done; \
} > $(SYNTH_OUT)/summary.txt
endef

# Run every unit of the list but the whole design, and print the table
# The target fails when a unit does not build or keeps less than SYNTH_MARGIN ns of setup
# slack by the layout estimate.
define synth_all
mkdir -p $(SYNTH_OUT); \
units=$$(sed -e 's/#.*//' -e '/^ *$$/d' $(SYNTH_UNITS) | awk -v unit=$(SYNTH_TOP) '$$1 != unit' | \
  grep -E -- '$(if $(SYNTH_FILTER),$(SYNTH_FILTER),.)'); \
test -n "$$units" || { echo "synth: no unit of $(SYNTH_UNITS) matches"; exit 1; }; \
echo "$$units" | xargs -P $(SYNTH_JOBS) -L 1 sh -c '$(synth_one_sh)' synth; \
$(synth_summary_sh); \
cat $(SYNTH_OUT)/summary.txt; \
failed=$$(cat $$records /dev/null | grep -c '^status=failed'); \
missed=$$(cat $$records /dev/null | grep -c '^estimate_slack=-'); \
tight=$$(cat $$records /dev/null | grep -c '^slack=-'); \
negative=$$(awk -F= '/^unit=/ { unit = $$2 } /^slack=-/ { printf "%s (%s ns) ", unit, $$2 }' \
  $$records /dev/null); \
short=$$(awk -F= -v margin=$(SYNTH_MARGIN) ' \
  function close_unit() { if (file != "" && !seen && !failed) printf "%s ", unit } \
  FNR == 1 { close_unit(); file = FILENAME; seen = 0; failed = 0 } \
  /^unit=/ { unit = $$2 } /^status=failed/ { failed = 1 } \
  /^estimate_slack=/ { seen = 1; if ($$2 + 0 < margin + 0) printf "%s ", unit } \
  END { close_unit() }' $$records /dev/null); \
echo "synth: units under the $(SYNTH_MARGIN) ns margin or without a layout estimate: $${short:-none}"; \
echo "synth: units with negative slack in the timing report: $${negative:-none}"; \
echo "synth: $$failed units failed, $$missed miss the clock by the layout estimate," \
  "$$tight have negative slack in the timing report"; \
test $$failed -eq 0 && test $$missed -eq 0 && test -z "$$short"
endef

# Synthesize the whole design, the line SYNTH_TOP of the unit list, and summarize it
# The summary fails on a missing report or record field and when the layout estimate
# misses the clock.
define synth_top
mkdir -p $(SYNTH_OUT); \
line=$$(sed -e 's/#.*//' -e '/^ *$$/d' $(SYNTH_UNITS) | awk -v unit=$(SYNTH_TOP) '$$1 == unit'); \
test -n "$$line" || { echo "synth: $(SYNTH_TOP) is not in $(SYNTH_UNITS)"; exit 1; }; \
echo "$$line" | SYNTH_KEEP_MODULES='$(SYNTH_KEEP_MODULES)' xargs -L 1 sh -c '$(synth_one_sh)' synth; \
$(PYTHON) syn/summary.py $(SYNTH_OUT)/$(SYNTH_TOP)
endef

# Place and route one synthesized unit with the stock flow: name, top
pnr_one = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) DESIGN_NAME=$(2) FLOW_VARIANT=$(1) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_OUT)/$(1)/netlist.v \
  WORK_HOME=$(CURDIR)/$(PNR_OUT) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES)

define pnr_all
set -e; test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; }; \
mkdir -p $(PNR_OUT); for unit in $(PNR_UNITS); do \
  top=$$(awk -v unit=$$unit '$$1 == unit { print $$2 }' $(SYNTH_UNITS)); \
  test -n "$$top" || { echo "pnr: $$unit is not in $(SYNTH_UNITS)"; exit 1; }; \
  test -s $(SYNTH_OUT)/$$unit/netlist.v || { echo "pnr: run synthesis of $$unit first"; exit 1; }; \
  echo "pnr: $$unit ($$top)"; \
  $(call pnr_one,$$unit,$$top) > $(PNR_OUT)/$$unit.log 2>&1 \
    || { tail -n 30 $(PNR_OUT)/$$unit.log; exit 1; }; \
  report=$(PNR_OUT)/reports/ihp-sg13g2/mildura_vr/$$unit; \
  echo "pnr: $$unit routed," \
    "worst setup slack $$(sed -n 's/^worst slack max //p' $$report/6_finish.rpt) ns," \
    "$$(sed -n 's/^setup violation count //p' $$report/6_finish.rpt) setup and" \
    "$$(sed -n 's/^hold violation count //p' $$report/6_finish.rpt) hold violations," \
    "$$(grep -c . $$report/5_route_drc.rpt) router DRC lines"; \
done
endef

# Prove a unit's synthesized netlist equal to the RTL, then its routed netlist equal to the
# synthesized one register by register
# The routed netlist goes through the chain because its buffers and resized cells hide the
# synthesis stages that guide the checker, and the CRC's routed netlist was still undecided
# against the RTL after 600 s, where the same pair of netlists took 3 s. The checker refuses
# inputs in its working folder, so it runs in the unit's folder and reads everything from
# equiv/ below it.
define equiv_one_sh
name=$$1; top=$$2; shift 2; parameters=; \
for word in "$$@"; do case $$word in *=*) parameters="$$parameters -G $$word" ;; esac; done; \
out=$(SYNTH_OUT)/$$name; mkdir -p $$out/equiv; \
$(SYNTH_TOOL) ref --top $$top $(foreach lib,$(KIT_CELLS) $(KIT_MACROS),--lib $(lib)) $$parameters \
  -o $$out/equiv/ref.v --findings $$out/equiv/ref.findings -f $$out/sources.f \
  > $$out/equiv/ref.log 2>&1 || { echo "equiv: $$name reference FAILED"; exit 1; }; \
cp $$out/netlist.v $$out/equiv/synth.v; \
libraries="[$(subst $(space),$(comma) ,$(strip $(KIT_CELLS) $(KIT_MACROS)))]"; \
if grep -q "^x " $$out/equiv/ref.findings; then \
  echo "equiv: $$name reference holds x ($$(grep -m 1 "^x " $$out/equiv/ref.findings | cut -c3-)), held free"; \
fi; \
{ echo "input_paths:"; \
  echo "  - [equiv/ref.v, equiv/ref.v.boxes]"; \
  echo "  - [equiv/synth.v, equiv/ref.v.boxes]"; \
  echo "verilog_design1_top: $$top"; \
  echo "verilog_design2_top: $$top"; \
  echo "liberty_files: $$libraries"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: [clk_i]"; \
  echo "hints: [equiv/stages]"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "report_json: equiv/synth.json"; } > $$out/equiv/synth.yaml; \
synth_proved=no; \
if (cd $$out && $(EQUIV_TOOL) --config equiv/synth.yaml > equiv/synth.log 2>&1); then \
  synth_proved=yes; echo "equiv: $$name synth netlist equal to the RTL"; \
else \
  echo "equiv: $$name synth netlist NOT PROVED, see $$out/equiv/synth.log"; \
fi; \
results=$(PNR_OUT)/results/ihp-sg13g2/mildura_vr/$$name; \
if [ ! -s $$results/6_final.v ]; then \
  if echo " $(PNR_UNITS) " | grep -q " $$name "; then \
    echo "equiv: $$name has no routed netlist, run make pnr first"; exit 1; \
  fi; \
  test $$synth_proved = yes; exit $$?; \
fi; \
cmp -s $$results/1_2_yosys.v $$out/netlist.v || \
  { echo "equiv: $$name was laid out from another netlist, run make pnr again"; exit 1; }; \
cp $$results/6_final.v $$out/equiv/routed.v; \
{ echo "input_paths:"; \
  echo "  - equiv/synth.v"; \
  echo "  - equiv/routed.v"; \
  echo "verilog_design1_top: $$top"; \
  echo "verilog_design2_top: $$top"; \
  echo "liberty_files: $$libraries"; \
  echo "registers: paired"; \
  echo "clock: [clk_i]"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "report_json: equiv/routed.json"; } > $$out/equiv/routed.yaml; \
if (cd $$out && $(EQUIV_TOOL) --config equiv/routed.yaml > equiv/routed.log 2>&1); then \
  echo "equiv: $$name routed netlist equal to the synth netlist, register by register"; \
else \
  echo "equiv: $$name routed netlist NOT PROVED against the synth netlist, see $$out/equiv/routed.log"; \
  exit 1; \
fi; \
if [ $$synth_proved = yes ]; then echo "equiv: $$name routed netlist equal to the RTL"; else exit 1; fi
endef

comma := ,
empty :=
space := $(empty) $(empty)
EQUIV_BUDGET ?= 900
EQUIV_THREADS ?= $(SYNTH_JOBS)

# Synthesize the units again with the stages that guide the checker, then prove them
define equiv_all
set -e; for unit in $(EQUIV_UNITS); do \
  grep -q "^$$unit " $(SYNTH_UNITS) || { echo "equiv: $$unit is not in $(SYNTH_UNITS)"; exit 1; }; \
done; \
pattern=$$(echo $(EQUIV_UNITS) | sed -e 's/ /|/g' -e 's/^/^(/' -e 's/$$/) /'); \
sed -e 's/#.*//' -e '/^ *$$/d' $(SYNTH_UNITS) | grep -E -- "$$pattern" | \
  SYNTH_STAGES=1 xargs -P $(SYNTH_JOBS) -L 1 sh -c '$(synth_one_sh)' synth; \
sed -e 's/#.*//' -e '/^ *$$/d' $(SYNTH_UNITS) | grep -E -- "$$pattern" | \
  xargs -L 1 sh -c '$(equiv_one_sh)' equiv
endef

include tools/gate.mk

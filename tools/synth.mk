# Synthesis (gatesyn), layout (laypnr under the stock OpenROAD-flow-scripts
# Makefile), equivalence (eqcheck) and gate-level simulation (poppy).
# Included from tools.mk; TOP, RTL_F, PNR_PARAMS and BUILD come from the
# Makefile.

.PHONY: synth pnr pnr-synth layout eqcheck gls gls-reset gls-test

NUM_CORES ?= $(shell nproc)
comma := ,
empty :=
space := $(empty) $(empty)
SYNTH_MEMORY_MAX_BITS ?= 4096
EQCHECK_WALL_S ?= 3600

SYNTH_SDC := syn/constraints.sdc
PNR_CONFIG := syn/config.mk
RTL_SRCS := $(shell sed -e 's@//.*@@' $(RTL_F))

# Slow-corner RVT cells first (they set the time unit), then every macro
# the wrapper can pick.
ASAP7_LIB_DIR = $(ASAP7)/lib/NLDM
CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 \
  fakeregfile_32x46
MACRO_LIBS = $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)
CELL_LEFS = $(ASAP7)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef
DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call run_synth,DIR,PARAMS,FILELIST[,TOP]): one synthesis into DIR
define run_synth
rm -rf $(1)/stages $(1)/*.rpt $(1)/*.log $(1)/$(or $(4),$(TOP)).v && mkdir -p $(1)
$(GATESYN) tools/synth.tcl top $(or $(4),$(TOP)) filelist $(3) params "$(2)" \
  libs "$(CELL_LIBS) $(MACRO_LIBS)" lefs "$(CELL_LEFS)" rc $(ASAP7)/setRC.tcl \
  sdc $(SYNTH_SDC) out $(1) threads $(NUM_CORES) dont_use "$(DONT_USE)" \
  tie_hi "TIEHIx1_ASAP7_75t_R H" tie_lo "TIELOx1_ASAP7_75t_R L" \
  buffer "BUFx2_ASAP7_75t_R A Y" mem_max_bits $(SYNTH_MEMORY_MAX_BITS) \
  > $(1)/synth.log 2>&1 || { tail -n 30 $(1)/synth.log; \
  echo "synthesis failed, see $(1)/synth.log"; rm -f $(1)/$(or $(4),$(TOP)).v; exit 1; }
endef

# $(call inputs_stamp,FILE,TEXT): FILE holds TEXT and is touched only when
# TEXT changes, so a build reruns when its sources or settings change.
define inputs_stamp
@mkdir -p $(dir $(1)); echo '$(2)' | cmp -s - $(1) || echo '$(2)' > $(1)
endef

SYNTH_INPUTS = $(RTL_SRCS) $(CELL_LIBS) $(MACRO_LIBS) $(DONT_USE) $(SYNTH_MEMORY_MAX_BITS)

.PHONY: FORCE
FORCE:

# $(call synth_summary,DIR[,TOP])
define synth_summary
awk '$$1 == "cells" { print "cells:", $$2 } \
  $$1 == "registers" { print "registers:", $$2 } \
  $$1 == "area" { print "area (um2, macros included):", $$2 }' $(1)/results.rpt
awk '/^Endpoint/ { sub(/,.*/, "", $$2); print "worst setup slack (ps):", $$NF, "at", $$2; exit }' $(1)/timing.rpt
sed -n 's/.*\[FLOW-040\] /layout estimate: /p' $(1)/synth.log
python3 tools/synth_units.py $(1) $(or $(2),$(TOP)) > $(1)/units.rpt && echo "per unit: $(1)/units.rpt"
endef

# Full-size synthesis at the slow corner. SYNTH_AGENTS=64 takes the
# 64-agent build instead, into $(BUILD)/synth64.

SYNTH_AGENTS ?= 16
ifeq ($(SYNTH_AGENTS),64)
SYNTH_PARAMS := AGENTS=64
SYNTH_DIR := $(BUILD)/synth64
else
SYNTH_PARAMS :=
SYNTH_DIR := $(BUILD)/synth
endif
SYNTH_NET := $(SYNTH_DIR)/$(TOP).v

$(SYNTH_DIR)/inputs.txt: FORCE
	$(call inputs_stamp,$@,$(SYNTH_INPUTS) $(SYNTH_PARAMS))

$(SYNTH_NET): $(SYNTH_DIR)/inputs.txt $(RTL_SRCS) $(RTL_F) $(SYNTH_SDC) tools/synth.tcl
	$(call run_synth,$(SYNTH_DIR),$(SYNTH_PARAMS),$(RTL_F))

synth: $(SYNTH_NET)
	@echo "synthesis of $(TOP), full size, $(SYNTH_AGENTS) agents ($(SYNTH_DIR))"
	@$(call synth_summary,$(SYNTH_DIR))

# One unit at full size as its own top, into $(BUILD)/synth_<unit>, for a
# quick look at that unit's paths. Its ports take the constraints' port
# delays, which a unit's ports do not see inside the design, so paths that
# start or end at a port read differently from the full synthesis.
# UNIT_PARAMS sets the unit's parameters as name=value words (AGENTS=64
# for the 64-agent build), into $(BUILD)/synth_<unit>_<words>.
UNIT ?= pvh_tt
UNIT_PARAMS ?=
UNIT_SYNTH_DIR := $(BUILD)/synth_$(UNIT)$(subst $(space),,$(foreach p,$(UNIT_PARAMS),_$(subst =,,$(p))))

.PHONY: synth-unit
synth-unit:
	$(call run_synth,$(UNIT_SYNTH_DIR),$(UNIT_PARAMS),$(RTL_F),$(UNIT))
	@echo "synthesis of $(UNIT), full size $(UNIT_PARAMS) ($(UNIT_SYNTH_DIR))"
	@$(call synth_summary,$(UNIT_SYNTH_DIR),$(UNIT))

# Reduced build: synthesis, layout, reports and equivalence. PNR_SIZE=full
# takes the full-size build through the same steps, settings and
# constraints into $(BUILD)/pnr_full, and PNR_TOP=<unit> with it one unit
# at full size as its own top into $(BUILD)/pnr_full_<unit>.

PNR_SIZE ?= reduced
PNR_TOP ?= $(TOP)
ifeq ($(PNR_SIZE),full)
LAYOUT_PARAMS :=
PNR_DIR := $(BUILD)/pnr_full$(if $(filter-out $(TOP),$(PNR_TOP)),_$(PNR_TOP))
else
LAYOUT_PARAMS := $(PNR_PARAMS)
PNR_DIR := $(BUILD)/pnr
endif
PNR_NET := $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_WORK := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_FINAL := $(PNR_RESULTS)/6_final.v

$(PNR_DIR)/synth/inputs.txt: FORCE
	$(call inputs_stamp,$@,$(SYNTH_INPUTS) $(LAYOUT_PARAMS))

# The reduced build reads a copy of the sources, so the netlist, the
# equivalence reference and the gate-level test see the same RTL while
# the sources are being edited. The reference is written here too.
PNR_SRC := $(PNR_DIR)/src
PNR_SRC_F := $(PNR_SRC)/files.f
PNR_REF := $(PNR_DIR)/synth/ref.v

$(PNR_NET) $(PNR_REF) $(PNR_SRC_F) &: $(PNR_DIR)/synth/inputs.txt $(RTL_SRCS) $(RTL_F) \
  $(SYNTH_SDC) tools/synth.tcl
	rm -rf $(PNR_SRC) $(PNR_REF) && mkdir -p $(PNR_SRC)
	cp --parents $(RTL_SRCS) $(PNR_SRC)
	printf '$(PNR_SRC)/%s\n' $(RTL_SRCS) > $(PNR_SRC_F)
	$(call run_synth,$(PNR_DIR)/synth,$(patsubst -G%,%,$(LAYOUT_PARAMS)),$(PNR_SRC_F),$(PNR_TOP))
	$(GATESYN) ref --top $(PNR_TOP) $(foreach l,$(MACRO_LIBS),--lib $(l)) \
	  --findings $(PNR_REF).found -o $(PNR_REF) -f $(PNR_SRC_F) $(LAYOUT_PARAMS) \
	  > $(PNR_DIR)/synth/ref.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth/ref.log; \
	  rm -f $(PNR_NET); exit 1; }

pnr-synth: $(PNR_NET)
	@echo "synthesis of $(PNR_TOP), $(PNR_SIZE) build ($(PNR_DIR)/synth)"
	@$(call synth_summary,$(PNR_DIR)/synth,$(PNR_TOP))

# The stock flow copies the netlist in place of its own synthesis. It runs
# in a make of its own, so this make's variables stay out of it. The hook
# has the virtual clock of the port delays follow the clock tree.
$(PNR_FINAL): $(PNR_NET) $(PNR_CONFIG) $(wildcard syn/*.tcl) $(SYNTH_SDC) \
  tools/pnr_clocks.tcl
	rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	  $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_WORK)) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
	  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_clocks.tcl) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NET)) NUM_CORES=$(NUM_CORES) \
	  PNR_SIZE=$(PNR_SIZE) PNR_TOP=$(PNR_TOP) finish > $(PNR_DIR)/layout.log 2>&1 || { tail -n 40 $(PNR_DIR)/layout.log; \
	  echo "layout failed, see $(PNR_DIR)/layout.log"; exit 1; }

layout: $(PNR_FINAL)

# Equivalence of the routed netlist with the RTL of the reduced build. The
# checker wants its inputs one folder below the folder it runs in. Where
# the reference holds x (undriven or unknown values), an x of the RTL may
# take any value. The exit code goes to result.txt; only 0 passes.
EQ_DIR := $(PNR_DIR)/eq
EQ_RESULT := $(EQ_DIR)/result.txt

$(EQ_RESULT): $(PNR_NET) $(PNR_REF) $(PNR_FINAL)
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp $(PNR_REF) $(PNR_REF).boxes $(EQ_DIR)/in/
	cp $(PNR_REF).found $(EQ_DIR)/in/ref.found
	cp $(PNR_FINAL) $(EQ_DIR)/in/final.v
	cp -r $(PNR_DIR)/synth/stages $(EQ_DIR)/in/stages
	@if grep -q -E '^(x|z|undriven|full_case|parallel_case)[[:space:]]' $(EQ_DIR)/in/ref.found; \
	  then x=dont_care; else x=free; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/final.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach l,$(CELL_LIBS) $(MACRO_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(NUM_CORES)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck_detail.log'"; } > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && { $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; echo $$? > result.txt; }

eqcheck: $(EQ_RESULT)
	@sed -n 's/.*Verdict/Verdict/p' $(EQ_DIR)/eqcheck.log
	@[ "$$(cat $(EQ_RESULT))" = 0 ] || { tail -n 20 $(EQ_DIR)/eqcheck.log; \
	  echo "equivalence check failed (exit $$(cat $(EQ_RESULT)))"; exit 1; }

# Sign-off summary: router violations, unrouted nets, slack at both
# corners and the equivalence verdict. Any failure fails the target, once
# every figure has been printed.
pnr: $(PNR_FINAL) $(EQ_RESULT)
	@echo "$(PNR_SIZE) build of $(PNR_TOP): synthesis ($(PNR_DIR)/synth)"
	@$(call synth_summary,$(PNR_DIR)/synth,$(PNR_TOP))
	@echo "layout ($(PNR_WORK))"
	@sed -n 's/^Design area/design area/p' $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base/6_report.log | tail -n 1
	@fail=0; \
	if [ -f $(PNR_REPORTS)/5_route_drc.rpt ]; then \
	  drc=$$(grep -c -i 'violation type' $(PNR_REPORTS)/5_route_drc.rpt); \
	  echo "router DRC violations: $$drc"; [ "$$drc" -eq 0 ] || fail=1; \
	else echo "router DRC report missing"; fail=1; fi; \
	if [ -f $(PNR_REPORTS)/6_corners.rpt ]; then \
	  cat $(PNR_REPORTS)/6_corners.rpt; \
	  grep -q '^unrouted_nets 0$$' $(PNR_REPORTS)/6_corners.rpt || fail=1; \
	  awk '/worst_slack/ && $$4 < 0 { bad = 1 } END { exit bad }' $(PNR_REPORTS)/6_corners.rpt || fail=1; \
	else echo "corner report missing"; fail=1; fi; \
	echo "equivalence:"; sed -n 's/.*Verdict/  Verdict/p' $(EQ_DIR)/eqcheck.log; \
	[ "$$(cat $(EQ_RESULT))" = 0 ] || { echo "  eqcheck exit $$(cat $(EQ_RESULT))"; fail=1; }; \
	if [ $$fail -eq 0 ]; then echo "pnr: PASS"; else echo "pnr: FAIL"; exit 1; fi

# Gate-level simulation of the reduced build's synthesized netlist from
# unknown state: the reset check, then one top-level test
GLS_DIR := $(PNR_DIR)/gls
GLS_CELLS = $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(ASAP7)/verilog/stdcell/empty.v
GLS_PKG = $(filter %/pvh_pkg.sv,$(shell cat $(PNR_SRC_F)))

gls: gls-reset gls-test

gls-reset: $(PNR_NET) $(PNR_SRC_F)
	rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	$(POPPY) sim -nospecify --timescale 1ns/1ps $(PNR_NET) $(GLS_CELLS) \
	  $(MACRO_MODELS) $(GLS_PKG) dv/gls/pvh_gls_tb.sv \
	  --top pvh_gls_tb --seed 1 \
	  > $(GLS_DIR)/gls.log 2>&1; rc=$$?; tail -n 5 $(GLS_DIR)/gls.log; exit $$rc

# The top-level testbench around the netlist, with the C reference model.
# The SVA of the formal proofs binds into units that the flat netlist no
# longer has, so its file list is left out; PVH_GLS turns off the cover
# binds and the testbench's reach into the RAM macros.
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_TEST_DIR := $(PNR_DIR)/gls_test

gls-test: $(PNR_NET) $(PNR_SRC_F)
	rm -rf $(GLS_TEST_DIR) && mkdir -p $(GLS_TEST_DIR)
	grep -v '^-f dv/formal_sva/' $(DV_TB_F) > $(GLS_TEST_DIR)/tb.f
	@start=$$(date +%s); \
	$(POPPY) sim -nospecify --timescale 1ns/1ps -DPVH_REDUCED -DPVH_GLS \
	  $(PNR_NET) $(GLS_CELLS) $(MACRO_MODELS) $(GLS_PKG) -f $(GLS_TEST_DIR)/tb.f \
	  $(abspath $(DV_MODEL_SRCS)) --top tb_top --seed $(GLS_SEED) \
	  +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) > $(GLS_TEST_DIR)/sim.log 2>&1; rc=$$?; \
	tail -n 5 $(GLS_TEST_DIR)/sim.log; \
	echo "gate-level $(GLS_TEST) seed $(GLS_SEED): $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -eq 0 ] && grep -q "^TEST $(GLS_TEST) PASS" $(GLS_TEST_DIR)/sim.log; then \
	  echo "PASS gls-test"; else echo "FAIL gls-test (log: $(GLS_TEST_DIR)/sim.log)"; exit 1; fi

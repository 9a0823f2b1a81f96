# Pavlodar-HN build: lint, elab, test, model, synth, pnr.

BUILD ?= build
TOP := pvh_top
RTL_F := rtl/pvh.f
SIM_F := rtl/pvh_sim.f
PNR_PARAMS := -GAGENTS=4 -GTRACKERS=16 -GSETS=16 -GAXI_READS=16 -GAXI_WRITES=16
# The 64-agent build, with its coarse sharer vector
COARSE_PARAMS := -GAGENTS=64

# Every Verilator test build carries line and branch coverage, and each run
# writes its own coverage file into COV_DATA for `make coverage`. COV=0
# builds without it, as the mutant runs do.
COV ?= 1
COV_DATA := $(BUILD)/cov_data
COV_VFLAGS := $(if $(filter 1,$(COV)),--coverage-line --coverage-user)
cov_file = $(if $(filter 1,$(COV)),+verilator+coverage+file+$(COV_DATA)/$(1).dat)

# Verilator's jobs for a build, 0 for one per core
VL_JOBS ?= 0

# A test binary: Verilator writes the C++ of top module $(2) into folder
# $(1) with the arguments $(3), then make compiles it with the variables
# $(4). Under a parallel make (make test, make check) the compile takes
# its job slots from that make, so the run keeps close to its job count.
# Alone, or under a make without a job server FIFO, it runs VL_JOBS jobs.
# Every build takes Verilator's run-time library from one object cache, and
# with VL_CACHE=all its model files too. Those are then compiled one by
# one, not in groups, so that a changed file leaves the others cached.
VL_CACHE ?= runtime
VL_CACHE_DIR ?= $(abspath $(BUILD))/object_cache
vl_build = verilator --main --exe $(if $(filter all,$(VL_CACHE)),--output-groups 0) $(3) -Mdir $(1) && \
  $(MAKE) --no-print-directory -C $(1) -f V$(2).mk \
  $(if $(findstring jobserver-auth=fifo,$(MAKEFLAGS)),,-j$(if $(filter 0,$(VL_JOBS)),$(shell nproc),$(VL_JOBS))) \
  OBJCACHE="$(CURDIR)/dv/object_cache.sh $(VL_CACHE_DIR) $(VL_CACHE)" $(4)

# Unit runs take seconds, so their C++ compiles without optimization
UNIT_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Build size $$b of a unit bench before its first run: $(1) folder, $(2)
# top module, $(3) Verilator arguments. A run that stops at its first
# failure (STOP_ON_FAIL=1) so builds no size that it does not reach.
unit_build_once = case " $$built " in *" $$b "*) ;; *) built="$$built $$b"; rm -f $(1)/$$b/$(2); \
  { $(call vl_build,$(1)/$$b,$(2),$(3),$(UNIT_CXX_OPT)); } > $(1)/build_$$b.log 2>&1 || \
  { ok=0; echo "build failed, see $(1)/build_$$b.log"; };; esac;

# STOP_ON_FAIL=1 ends a unit test at its first failed build or run
STOP_ON_FAIL ?= 0
stop_on_fail = $(if $(filter 1,$(STOP_ON_FAIL)),$(1))

# Vendor tool commands live in tools/
include tools/tools.mk

# Jobs of the CI stages, and make check
include dv/check.mk

# Unit and top-level test fragments
-include dv/unit/*.mk
-include dv/dv.mk
-include model/model.mk
-include dv/coverage.mk
-include formal/formal.mk

# Top-level tests in the simulator, after the test lists above
include tools/sim.mk

UNIT_TESTS ?=
DV_TESTS ?=
ALL_TESTS = $(UNIT_TESTS) $(DV_TESTS)

.PHONY: all check lint lint-verilator lint-slang elab test model mutants synth pnr clean

all: check

# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a
# copy of the tree and run against its test, one job a row. MUTANTS picks
# rows by id or test.
MUTANTS ?=
MUTANT_ROWS := $(shell awk -F'\t' -v only='$(MUTANTS)' \
  'BEGIN { n = split(only, pick, " "); for (i = 1; i <= n; i++) want[pick[i]] = 1 } \
  /^M[0-9]/ && (n == 0 || ($$1 in want) || ($$NF in want)) { print $$1 }' dv/mutants/mutants.tsv)
mutants_JOBS := $(MUTANT_ROWS)
mutants_BEGIN := rm -f $(MUTANT_ROWS:%=build/mutants/%.result);

.PHONY: $(MUTANT_ROWS:%=job-%) job-mutants
$(MUTANT_ROWS:%=job-%): job-%:
	$(call job,mutants,$*,python3 dv/mutants/run.py --row $*)

job-mutants: $(MUTANT_ROWS:%=job-%)
	$(call job,mutants,mutants,python3 dv/mutants/run.py --report $(MUTANT_ROWS))

mutants:
	@$(call run_stage,mutants)

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/verilator.vlt -f $(SIM_F) --top-module $(TOP)
	verilator --lint-only -Wall lint/verilator.vlt -f $(SIM_F) --top-module $(TOP) $(PNR_PARAMS)
	verilator --lint-only -Wall lint/verilator.vlt -f $(SIM_F) --top-module $(TOP) $(COARSE_PARAMS)

# Waived: package constants and types that one build or the testbench
# alone uses; flip_bit in the macro models, which only the testbench calls;
# the unused_* signals that name input bits a unit ignores on purpose
# (Verilator's -Wall still reports any other unused signal); width casts in
# the RAM wrappers, which are no-ops only at some sizes.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef \
  -Wno-unused-subroutine -Wno-unused-but-set-variable -Wno-useless-cast

lint-slang:
	slang --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(SIM_F) --top $(TOP)
	slang --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(SIM_F) --top $(TOP) $(PNR_PARAMS)
	slang --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(SIM_F) --top $(TOP) $(COARSE_PARAMS)

# The standalone test of the C reference model
UNIT_TESTS += model_c
.PHONY: model_c
model_c:
	$(MAKE) -C dv/model test

# Every unit test, top-level testbench build and top-level test is a job
# of its own. Each top-level build runs with its tests in a make of its
# own, which starts the tests as the build ends; in the stage's make they
# would queue behind every job that was ready before them. A failure to
# build or run counts as a failed test. Tests listed in
# dv/known_failures.txt are reported as known failures and do not fail the
# run. The coverage stamp is kept only for a run that went through the
# whole list, with the time it started.
COV_STAMP := $(COV_DATA)/test.stamp
DV_BUILDS := dv-build-64 dv-build dv-build-reduced
test_FIRST := dv64-list dv-list dvr-list
test_JOBS = $(UNIT_TESTS)
test_BEGIN = rm -f $(addprefix $(JOB_DIR)/,$(addsuffix .rc,dv-model $(DV_BUILDS) $(DV_TESTS))); \
  rm -rf $(COV_DATA); mkdir -p $(COV_DATA); touch $(COV_DATA)/test.started; \
  $(MAKE) --no-print-directory job-dv-model;

.PHONY: test-report job-test job-dv-model $(addprefix job-,$(test_FIRST) $(DV_BUILDS) $(ALL_TESTS))
job-dv-model:
	$(call job,test,dv-model,$(MAKE) --no-print-directory dv-model)

job-dv64-list:
	$(call job,test,dv64-list,$(MAKE) --no-print-directory -k job-dv-build-64 $(call job_order,$(DV_64)))

job-dv-list:
	$(call job,test,dv-list,$(MAKE) --no-print-directory -k job-dv-build $(call job_order,$(DV_FULL)))

job-dvr-list:
	$(call job,test,dvr-list,$(MAKE) --no-print-directory -k job-dv-build-reduced $(call job_order,$(DV_REDUCED)))

$(DV_BUILDS:%=job-%): job-%:
	$(call job,test,$*,$(MAKE) --no-print-directory $*)

$(UNIT_TESTS:%=job-%): job-%:
	$(call job,test,$*,$(MAKE) --no-print-directory $*)

$(DV_FULL:%=job-%): job-%: job-dv-build
	$(call job,test,$*,$(MAKE) --no-print-directory DV_NO_BUILD=1 $*)

$(DV_REDUCED:%=job-%): job-%: job-dv-build-reduced
	$(call job,test,$*,$(MAKE) --no-print-directory DV_NO_BUILD=1 $*)

$(DV_64:%=job-%): job-%: job-dv-build-64
	$(call job,test,$*,$(MAKE) --no-print-directory DV_NO_BUILD=1 $*)

job-test: $(addprefix job-,$(test_FIRST) $(test_JOBS))
	$(call job,test,test,$(MAKE) --no-print-directory test-report)

test:
	@$(call run_stage,test)

test-report:
	@$(if $(filter 1,$(COV)),mv $(COV_DATA)/test.started $(COV_STAMP))
	@for b in dv-model $(DV_BUILDS); do \
	  [ "$$(cat $(JOB_DIR)/$$b.rc 2>/dev/null)" = 0 ] || echo "$$b failed, see $(JOB_DIR)/$$b.log"; \
	done
	@pass=0; fail=0; known=0; \
	for t in $(ALL_TESTS); do \
	  rc=$$(cat $(JOB_DIR)/$$t.rc 2>/dev/null || echo 1); \
	  if [ "$$rc" = 0 ]; then \
	    pass=$$((pass+1)); echo "PASS $$t"; \
	  elif grep -q "^$$t " dv/known_failures.txt; then \
	    known=$$((known+1)); echo "KNOWN FAILURE $$t (log: $(JOB_DIR)/$$t.log)"; \
	  else \
	    fail=$$((fail+1)); echo "FAIL $$t (log: $(JOB_DIR)/$$t.log)"; \
	  fi; \
	done; \
	cat $(ALL_TESTS:%=$(JOB_DIR)/%.log) 2>/dev/null | grep "^METRIC\|^LATENCY" | sort -u; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

clean:
	rm -rf $(BUILD)

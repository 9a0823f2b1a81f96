# Line and branch coverage of the RTL over the top-level and unit tests.
# Every testbench is rebuilt with coverage into a fresh $(BUILD)/cov, so no
# binary of an earlier tree or of `make test` is run, every run
# writes its own coverage file, and the merged file is annotated and
# summarized per RTL file. `make coverage` fails when a build or a run fails,
# when line or branch coverage is below COV_MIN percent, when a cover point
# is missed or none exists, or when a waiver is stale or hit. It reads the
# test lists of dv/dv.mk and dv/unit/*.mk, so it is included after them.

COV_DIR := $(BUILD)/cov
COV_MIN := 90
# The coverage counters can turn a clean -Wall build into one with
# UNOPTFLAT warnings, and lint is not this target's job
COV_VFLAGS := --coverage-line --coverage-user -Wno-fatal
COV_WAIVERS := dv/coverage_waivers.txt

# Four builds of two compile jobs each, then eight runs at a time
COV_BUILD_JOBS := 4
COV_RUN_JOBS := 8

COV_BINS :=
COV_DATS :=

# Builds and runs go through a second make that keeps going past failures
COV_MAKE = $(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST))

# $(1) binary, $(2) Verilator command line, $(3) prerequisites. A -j 0
# from the test's own flags would win over a later -j 2.
define cov_build
COV_BINS += $(1)
$(1): COV_BUILD := verilator $(subst -j 0,-j 2,$(2)) $(COV_VFLAGS) -j 2 -Mdir $(dir $(1)) -o $(notdir $(1))
$(1): $(3)
endef

# $(1) run name, $(2) binary, $(3) plusargs, $(4) pass line, $(5) test name
# as listed in dv/known_failures.txt
define cov_run
COV_DATS += $(COV_DIR)/dat/$(1).dat
$(COV_DIR)/dat/$(1).dat: COV_CMD := $(2) $(3)
$(COV_DIR)/dat/$(1).dat: COV_PASS := $(4)
$(COV_DIR)/dat/$(1).dat: COV_TEST := $(5)
$(COV_DIR)/dat/$(1).dat: $(2)
endef

# Top-level testbench. $(1) target prefix, $(2) build, $(3) test:seed
cov_dv_test = $(firstword $(subst :, ,$(3)))
cov_dv_seed = $(lastword $(subst :, ,$(3)))
cov_dv = $(eval $(call cov_run,$(1)-$(call dv_name,$(3)),$(COV_DIR)/$(2)/Vtb_top,\
  +TEST=$(cov_dv_test) +SEED=$(cov_dv_seed) $(DV_RUN_FLAGS) +verilator+seed+$(cov_dv_seed),\
  TEST $(cov_dv_test) PASS,$(1)-$(call dv_name,$(3))))

COV_MODEL_OBJS := $(patsubst dv/model/%.c,$(COV_DIR)/model/%.o,$(DV_MODEL_SRCS))
COV_DV_DEPS := $(DV_TB_SRCS) $(DV_TB_F) $(DV_RTL_DEPS) $(COV_MODEL_OBJS)
COV_DV_CMD := $(DV_VL_FLAGS) $(DV_RTL) -f $(DV_TB_F) $(abspath $(COV_MODEL_OBJS))

$(COV_DIR)/model/%.o: dv/model/%.c $(DV_MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CC) -O2 -std=gnu11 -c $< -o $@

$(eval $(call cov_build,$(COV_DIR)/dv_full/Vtb_top,$(COV_DV_CMD),$(COV_DV_DEPS)))
$(eval $(call cov_build,$(COV_DIR)/dv_reduced/Vtb_top,$(COV_DV_CMD) -DPVH_REDUCED,$(COV_DV_DEPS)))
$(foreach t,$(DV_LIST),$(call cov_dv,dv,dv_full,$(t)))
$(foreach t,$(DV_LIST_R),$(call cov_dv,dvr,dv_reduced,$(t)))

# Unit testbenches, with the same builds and seeds as their own targets.
# $(1) unit test, $(2) testbench module, $(3) flags and sources, $(4)
# small-size parameters, $(5) runs as size:seed, $(6) plusargs function of
# the seed, $(7) pass line
cov_unit = \
  $(eval $(call cov_build,$(COV_DIR)/$(1)/full/$(2),--top-module $(2) $(3),$(filter %.sv %.c,$(3)))) \
  $(eval $(call cov_build,$(COV_DIR)/$(1)/small/$(2),--top-module $(2) $(3) $(4),$(filter %.sv %.c,$(3)))) \
  $(foreach r,$(5),$(eval $(call cov_run,$(1)-$(subst :,-s,$(r)),\
    $(COV_DIR)/$(1)/$(firstword $(subst :, ,$(r)))/$(2),$(call $(6),$(lastword $(subst :, ,$(r)))),$(7),$(1))))

cov_args_air = +seed=$(1) +verilator+seed+$(1) +verilator+rand+reset+2
cov_args_rt = +verilator+seed+$(1) +verilator+rand+reset+2
cov_args_seed = +seed=$(1)

COV_AIR_RUNS := full:1 full:2 full:3 small:11 small:12
COV_RT_RUNS := $(foreach s,$(UNIT_RT_SEEDS_FULL),full:$(s)) $(foreach s,$(UNIT_RT_SEEDS_PNR),small:$(s))
COV_DFA_DATA := $(UNIT_DATA_SRC)
COV_DFA_FWD := $(UNIT_DFA_COMMON) rtl/pvh_fwd.sv dv/unit/fwd/tb_fwd.sv
COV_DFA_ATOMIC := $(UNIT_DFA_COMMON) rtl/pvh_atomic.sv dv/unit/atomic/tb_atomic.sv
COV_SMALL := -GAGENTS=4 -GTRACKERS=16 -GSETS=16

$(call cov_unit,unit_axim,tb_axim,$(UNIT_AIR_VFLAGS) $(UNIT_AXIM_SRC),$(UNIT_AXIM_SMALL),\
  $(COV_AIR_RUNS),cov_args_air,TB PASS)
$(call cov_unit,unit_iocoh,tb_iocoh,$(UNIT_AIR_VFLAGS) $(UNIT_IOCOH_SRC),$(UNIT_IOCOH_SMALL),\
  $(COV_AIR_RUNS),cov_args_air,TB PASS)
$(call cov_unit,unit_ras,tb_ras,$(UNIT_AIR_VFLAGS) $(UNIT_RAS_SRC),$(UNIT_RAS_SMALL),\
  $(COV_AIR_RUNS),cov_args_air,TB PASS)
$(call cov_unit,unit_req_in,tb_req_in,$(UNIT_RT_VFLAGS) $(UNIT_REQ_IN_SRC),$(UNIT_RT_PNR),\
  $(COV_RT_RUNS),cov_args_rt,PASS tb_req_in)
$(call cov_unit,unit_tt,tb_tt,$(UNIT_RT_VFLAGS) $(UNIT_TT_SRC),$(UNIT_RT_PNR) -GSETS=16,\
  $(COV_RT_RUNS),cov_args_rt,PASS tb_tt)
$(call cov_unit,unit_dcache,tb_dcache,$(UNIT_DCACHE_VFLAGS) $(UNIT_DCACHE_RTL) $(UNIT_DCACHE_TB),\
  $(COV_SMALL),$(UNIT_DCACHE_RUNS),cov_args_seed,TEST unit_dcache PASS)
$(call cov_unit,unit_dmem,tb_dmem,$(UNIT_DMEM_VFLAGS) $(UNIT_DMEM_RTL) $(UNIT_DMEM_TB),\
  $(COV_SMALL),full:1 full:2 full:3 small:4,cov_args_seed,TEST unit_dmem PASS)
$(call cov_unit,unit_proto,tb_proto,$(UNIT_PROTO_VFLAGS) $(UNIT_PROTO_RTL) $(UNIT_PROTO_TB),\
  -GAGENTS=4,full:1 full:2 small:3,cov_args_seed,TEST unit_proto PASS)
$(call cov_unit,unit_data,tb_data,$(UNIT_DFA_VFLAGS) $(COV_DFA_DATA),$(UNIT_DFA_SMALL),\
  $(UNIT_DFA_RUNS),cov_args_seed,RESULT PASS)
$(call cov_unit,unit_fwd,tb_fwd,$(UNIT_DFA_VFLAGS) $(COV_DFA_FWD),$(UNIT_DFA_SMALL),\
  $(UNIT_DFA_RUNS),cov_args_seed,RESULT PASS)
$(call cov_unit,unit_atomic,tb_atomic,$(UNIT_DFA_VFLAGS) $(COV_DFA_ATOMIC),$(UNIT_DFA_SMALL),\
  $(UNIT_DFA_RUNS),cov_args_seed,RESULT PASS)

# A failed build leaves no binary, so its runs fail too
$(COV_BINS):
	@mkdir -p $(@D); echo "BUILD $@"; \
	$(COV_BUILD) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL build $@ (log: $(@D)/build.log)"; rm -f $@; exit 1; }

# A run keeps its coverage file only if it passed
$(COV_DIR)/dat/%.dat:
	@mkdir -p $(@D) $(COV_DIR)/log; rm -f $@; log=$(COV_DIR)/log/$*.log; \
	$(COV_CMD) +verilator+coverage+file+$@ > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "^$(COV_PASS)" $$log; then echo "PASS $*"; \
	elif grep -q "^$(COV_TEST) " dv/known_failures.txt; then \
	  echo "KNOWN FAILURE $* (log: $$log)"; rm -f $@; \
	else echo "FAIL $* (log: $$log)"; rm -f $@; exit 1; fi

.PHONY: coverage
coverage:
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR); status=0; \
	$(COV_MAKE) -j $(COV_BUILD_JOBS) $(COV_BINS) || status=1; \
	$(COV_MAKE) -j $(COV_RUN_JOBS) $(COV_DATS) || status=1; \
	dats=$$(ls $(COV_DIR)/dat/*.dat 2>/dev/null); \
	echo "$$(echo $$dats | wc -w) of $(words $(COV_DATS)) runs passed"; \
	if [ -z "$$dats" ]; then echo "no coverage data"; exit 1; fi; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$dats || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log || exit 1; \
	python3 dv/cov_summary.py --min $(COV_MIN) --waivers $(COV_WAIVERS) --files $(RTL_F) \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/summary.txt || status=1; \
	cat $(COV_DIR)/summary.txt; \
	echo "annotated sources: $(COV_DIR)/annotate"; \
	[ $$status -eq 0 ]

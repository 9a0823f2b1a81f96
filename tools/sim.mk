# Top-level tests in poppy, included after dv/dv.mk for its test lists.

SIM_DIR := $(BUILD)/sim
SIM_FLAGS := --binary $(filter-out --binary,$(subst -j $(VL_JOBS),-j 2,$(DV_VL_FLAGS)))
SIM_MODEL := $(abspath $(DV_MODEL_SRCS))
SIM_BIN := $(SIM_DIR)/full/Vtb_top
SIM_BIN_R := $(SIM_DIR)/reduced/Vtb_top
SIM_TESTS := $(foreach t,$(DV_LIST),sim-dv-$(call dv_name,$(t))) \
  $(foreach t,$(DV_LIST_R),sim-dvr-$(call dv_name,$(t)))

.PHONY: test-sim test-sim-report $(SIM_TESTS)

# poppy verilate builds a binary that runs every test, so each build size
# is compiled once. A failed build leaves no binary and its tests fail.
$(SIM_BIN) $(SIM_BIN_R): $(DV_TB_SRCS) $(DV_TB_F) $(DV_RTL_DEPS) $(DV_MODEL_SRCS) $(DV_MODEL_HDRS)
	@mkdir -p $(@D)
	$(POPPY) verilate $(SIM_FLAGS) $(if $(filter $(SIM_BIN_R),$@),-DPVH_REDUCED) --Mdir $(@D) \
	  $(DV_RTL) -f $(DV_TB_F) $(SIM_MODEL) -o Vtb_top > $(@D)/build.log 2>&1 || \
	  { echo "FAIL build $@ (log: $(@D)/build.log)"; rm -f $@; exit 1; }

# One test: a zero exit and the test's own PASS line
$(SIM_TESTS): sim-%:
	@stem=$*; case $$stem in dvr-*) bin=$(SIM_BIN_R);; *) bin=$(SIM_BIN);; esac; \
	run=$${stem#*-}; test=$${run%-s*}; seed=$${run##*-s}; log=$(SIM_DIR)/logs/$@.log; \
	if [ ! -x $$bin ]; then echo "FAIL $@ (no testbench binary)"; exit 1; fi; \
	$$bin +TEST=$$test +SEED=$$seed $(DV_RUN_FLAGS) +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "^TEST $$test PASS" $$log; then echo "PASS $@"; \
	else echo "FAIL $@ (log: $$log)"; exit 1; fi

# Fresh builds every time, so no binary of an earlier tree is run. Each
# build and each test is a job, and each build runs with its tests in a
# make of its own, as in make test. Tests in dv/known_failures.txt under
# their Verilator name are known failures.
SIM_FULL := $(filter sim-dv-%,$(SIM_TESTS))
SIM_REDUCED := $(filter sim-dvr-%,$(SIM_TESTS))
test-sim_FIRST := sim-list simr-list
test-sim_BEGIN = rm -rf $(SIM_DIR); mkdir -p $(SIM_DIR)/logs; \
  rm -f $(addprefix $(JOB_DIR)/,$(addsuffix .rc,sim-build sim-build-reduced $(SIM_TESTS)));

.PHONY: job-sim-list job-simr-list job-sim-build job-sim-build-reduced job-test-sim $(SIM_TESTS:%=job-%)
job-sim-list:
	$(call job,test-sim,sim-list,$(MAKE) --no-print-directory -k job-sim-build $(call job_order,$(SIM_FULL)))

job-simr-list:
	$(call job,test-sim,simr-list,$(MAKE) --no-print-directory -k job-sim-build-reduced $(call job_order,$(SIM_REDUCED)))

job-sim-build:
	$(call job,test-sim,sim-build,$(MAKE) --no-print-directory $(SIM_BIN))

job-sim-build-reduced:
	$(call job,test-sim,sim-build-reduced,$(MAKE) --no-print-directory $(SIM_BIN_R))

$(SIM_FULL:%=job-%): job-%: job-sim-build
	$(call job,test-sim,$*,$(MAKE) --no-print-directory $*)

$(SIM_REDUCED:%=job-%): job-%: job-sim-build-reduced
	$(call job,test-sim,$*,$(MAKE) --no-print-directory $*)

job-test-sim: $(addprefix job-,$(test-sim_FIRST))
	$(call job,test-sim,test-sim,$(MAKE) --no-print-directory test-sim-report)

test-sim:
	@$(call run_stage,test-sim)

test-sim-report:
	@for b in sim-build sim-build-reduced; do \
	  [ "$$(cat $(JOB_DIR)/$$b.rc 2>/dev/null)" = 0 ] || echo "$$b failed, see $(JOB_DIR)/$$b.log"; \
	done
	@pass=0; fail=0; known=0; \
	for t in $(SIM_TESTS); do \
	  rc=$$(cat $(JOB_DIR)/$$t.rc 2>/dev/null || echo 1); \
	  if [ "$$rc" = 0 ]; then \
	    pass=$$((pass+1)); echo "PASS $$t"; \
	  elif grep -q "^$${t#sim-} " dv/known_failures.txt; then \
	    known=$$((known+1)); echo "KNOWN FAILURE $$t (log: $(SIM_DIR)/logs/$$t.log)"; \
	  else \
	    fail=$$((fail+1)); echo "FAIL $$t (log: $(SIM_DIR)/logs/$$t.log)"; \
	  fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# The same tests in poppy's four-state mode (poppy sim), which compiles the
# testbench again at every run and starts every variable and SRAM row at X.
# One thread a run, so several can share the machine.
SIM4_DIR := $(BUILD)/sim4
SIM4_TESTS := $(foreach t,$(DV_LIST),sim4-dv-$(call dv_name,$(t))) \
  $(foreach t,$(DV_LIST_R),sim4-dvr-$(call dv_name,$(t)))

.PHONY: test-sim4 $(SIM4_TESTS)

$(SIM4_TESTS): sim4-%:
	@stem=$*; case $$stem in dvr-*) def=-DPVH_REDUCED;; *) def=;; esac; \
	run=$${stem#*-}; test=$${run%-s*}; seed=$${run##*-s}; log=$(SIM4_DIR)/logs/$@.log; \
	mkdir -p $(SIM4_DIR)/logs; start=$$(date +%s); \
	$(POPPY) sim --threads 1 $$def $(DV_RTL) -f $(DV_TB_F) $(SIM_MODEL) --top tb_top \
	  --seed $$seed +TEST=$$test +SEED=$$seed > $$log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q "^TEST $$test PASS" $$log; then echo "PASS $@ ($$secs s)"; \
	else echo "FAIL $@ ($$secs s, log: $$log)"; exit 1; fi

# Every test of both lists, JOBS at a time
test-sim4:
	@mkdir -p $(SIM4_DIR)/logs; rm -f $(SIM4_DIR)/logs/*.out
	@printf '%s\n' $(SIM4_TESTS) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} 2>&1 | tee $(SIM4_DIR)/logs/{}.out' ; \
	pass=$$(cat $(SIM4_DIR)/logs/*.out | grep -c '^PASS'); \
	fail=$$(cat $(SIM4_DIR)/logs/*.out | grep -c '^FAIL'); \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

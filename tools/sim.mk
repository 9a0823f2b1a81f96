# Top-level tests in poppy, included after dv/dv.mk for its test lists.

SIM_DIR := $(BUILD)/sim
SIM_FLAGS := --binary $(filter-out --binary,$(subst -j $(VL_JOBS),-j 2,$(DV_VL_FLAGS)))
SIM_MODEL := $(abspath $(DV_MODEL_SRCS))
SIM_BIN := $(SIM_DIR)/full/Vtb_top
SIM_BIN_R := $(SIM_DIR)/reduced/Vtb_top
SIM_TESTS := $(foreach t,$(DV_LIST),sim-dv-$(call dv_name,$(t))) \
  $(foreach t,$(DV_LIST_R),sim-dvr-$(call dv_name,$(t)))

.PHONY: test-sim $(SIM_TESTS)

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

# Fresh builds every time, so no binary of an earlier tree is run. Tests
# in dv/known_failures.txt under their Verilator name are known failures.
test-sim:
	@rm -rf $(SIM_DIR); mkdir -p $(SIM_DIR)/logs
	@$(MAKE) --no-print-directory -j2 $(SIM_BIN) $(SIM_BIN_R) > $(SIM_DIR)/logs/build.log 2>&1 || \
	  echo "simulator build failed, see $(SIM_DIR)/logs/build.log"
	@printf '%s\n' $(SIM_TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} > $(SIM_DIR)/logs/{}.out 2>&1; echo $$? > $(SIM_DIR)/logs/{}.rc'
	@pass=0; fail=0; known=0; \
	for t in $(SIM_TESTS); do \
	  rc=$$(cat $(SIM_DIR)/logs/$$t.rc 2>/dev/null || echo 1); \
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

# Every test of both lists, TEST_JOBS at a time
test-sim4:
	@mkdir -p $(SIM4_DIR)/logs; rm -f $(SIM4_DIR)/logs/*.out
	@printf '%s\n' $(SIM4_TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} 2>&1 | tee $(SIM4_DIR)/logs/{}.out' ; \
	pass=$$(cat $(SIM4_DIR)/logs/*.out | grep -c '^PASS'); \
	fail=$$(cat $(SIM4_DIR)/logs/*.out | grep -c '^FAIL'); \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

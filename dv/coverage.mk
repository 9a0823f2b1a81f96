# Line and branch coverage of the RTL over the top-level and unit tests.
# Every Verilator build of `make test` carries coverage and every run that
# passes leaves its own file in $(COV_DATA), so this target only merges,
# annotates and summarizes per RTL file. When that data is missing or older
# than the tree, it runs `make test` first. `make coverage` fails when a
# run of the lists below left no data (it failed, or its build did), when
# line or branch coverage is below COV_MIN percent, when a cover point is
# missed or none exists, or when a waiver is stale or hit. It reads the
# test lists of dv/dv.mk and dv/unit/*.mk, so it is included after them.

COV_DIR := $(BUILD)/cov
COV_MIN := 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_TREE := Makefile rtl dv tools lint sw

# Every run as name:test, the test as listed in dv/known_failures.txt. The
# unit runs are named test-size-sseed by their recipes.
cov_unit_runs = $(foreach r,$(2),$(1)-$(subst :,-s,$(r)):$(1))

COV_AIR_RUNS := full:1 full:2 full:3 small:11 small:12
COV_RT_RUNS := $(foreach s,$(UNIT_RT_SEEDS_FULL),full:$(s)) $(foreach s,$(UNIT_RT_SEEDS_PNR),pnr:$(s))

COV_RUNS := $(foreach t,$(DV_TESTS),$(t):$(t)) \
  $(foreach t,unit_axim unit_iocoh unit_ras,$(call cov_unit_runs,$(t),$(COV_AIR_RUNS))) \
  $(foreach t,unit_req_in unit_tt,$(call cov_unit_runs,$(t),$(COV_RT_RUNS))) \
  $(call cov_unit_runs,unit_dcache,$(UNIT_DCACHE_RUNS)) \
  $(call cov_unit_runs,unit_dmem,full:1 full:2 full:3 small:4) \
  $(call cov_unit_runs,unit_proto,full:1 full:2 small:3) \
  $(call cov_unit_runs,unit_data,$(UNIT_DATA_RUNS)) \
  $(foreach t,unit_fwd unit_atomic,$(call cov_unit_runs,$(t),$(UNIT_DFA_RUNS)))

.PHONY: coverage
coverage:
	@mkdir -p $(BUILD)/logs; \
	if [ ! -f $(COV_STAMP) ] || [ -n "$$(find $(COV_TREE) -newer $(COV_STAMP) | head -1)" ]; then \
	  echo "coverage data missing or older than the tree, running make test first"; \
	  $(MAKE) --no-print-directory test COV=1 > $(BUILD)/logs/coverage-test.log 2>&1; \
	  tail -n 1 $(BUILD)/logs/coverage-test.log; \
	fi
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR); status=0; dats=""; \
	for run in $(COV_RUNS); do \
	  name=$${run%%:*}; test=$${run##*:}; \
	  if [ -f $(COV_DATA)/$$name.dat ]; then dats="$$dats $(COV_DATA)/$$name.dat"; \
	  elif grep -q "^$$test " dv/known_failures.txt; then echo "KNOWN FAILURE $$name"; \
	  else echo "FAIL $$name (no coverage data, see the log of $$test)"; status=1; fi; \
	done; \
	echo "$$(echo $$dats | wc -w) of $(words $(COV_RUNS)) runs passed"; \
	if [ -z "$$dats" ]; then echo "no coverage data"; exit 1; fi; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$dats || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log || exit 1; \
	python3 dv/cov_summary.py --min $(COV_MIN) --waivers $(COV_WAIVERS) --files $(RTL_F) \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/summary.txt || status=1; \
	cat $(COV_DIR)/summary.txt; \
	echo "annotated sources: $(COV_DIR)/annotate"; \
	[ $$status -eq 0 ]

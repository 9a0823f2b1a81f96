# Jobs of the CI stages, and make check

JOBS ?= $(shell nproc)
JOB_DIR := $(BUILD)/logs
JOB_TIMES := dv/job_times.tsv

# One job: $(1) its stage, $(2) its name, $(3) its command. The output goes
# to $(JOB_DIR)/$(2).log, the exit code to $(2).rc and the start and end
# times to the stage's .times file. The job itself always succeeds, so a
# failed test stops neither the other jobs nor the stage's report.
define job
	+@mkdir -p $(JOB_DIR); start=$$(date +%s); \
	( $(3) ) > $(JOB_DIR)/$(2).log 2>&1; rc=$$?; echo $$rc > $(JOB_DIR)/$(2).rc; \
	printf '%s\t%s\t%s\t%s\n' $(2) $$start $$(date +%s) $$rc >> $(JOB_DIR)/$(1).times
endef

job_order = $(addprefix job-,$(shell python3 dv/job_order.py $(JOB_TIMES) $(1)))

# Every stage names the jobs to start ahead of all others (<stage>_FIRST,
# a testbench build with its tests), its other jobs (<stage>_JOBS) and what
# it clears before a run (<stage>_BEGIN), and has a last job, job-<stage>,
# that gives the stage's result. The jobs of stages $(1) run in one make of
# JOBS slots, which starts its goals in the order given: the first jobs,
# then the others longest first, then the stages' last jobs. Verilator's
# compiles and the mutant rows' makes take their slots from this make, so
# the run keeps close to JOBS processes.
run_jobs = $(MAKE) --no-print-directory -k -j$(JOBS) \
  $(call job_order,$(foreach s,$(1),$($(s)_FIRST))) \
  $(call job_order,$(foreach s,$(1),$($(s)_JOBS))) $(addprefix job-,$(1))

stage_begin = mkdir -p $(JOB_DIR); \
  rm -f $(foreach s,$(1),$(addprefix $(JOB_DIR)/$(s),.times .rc .log) \
    $(addprefix $(JOB_DIR)/,$(addsuffix .rc,$($(s)_FIRST) $($(s)_JOBS)))); \
  $(foreach s,$(1),$($(s)_BEGIN))

# One stage alone, as make test or make formal run it
run_stage = $(call stage_begin,$(1)) $(call run_jobs,$(1)); \
  cat $(JOB_DIR)/$(1).log 2>/dev/null; exit $$(cat $(JOB_DIR)/$(1).rc 2>/dev/null || echo 1)

# Lint, elaboration and coverage are one job each
lint_JOBS := lint
elab_JOBS := elab

.PHONY: job-lint job-elab job-coverage
job-lint:
	$(call job,lint,lint,$(MAKE) --no-print-directory lint)

job-elab:
	$(call job,elab,elab,$(MAKE) --no-print-directory elab)

job-coverage: job-test
	$(call job,coverage,coverage,$(MAKE) --no-print-directory coverage)

# What continuous integration runs. The stages overlap, so each one's time
# runs from its first job's start to its last job's end, and the times add
# up to more than the whole run. A stage's report job is left out of its
# time unless it is the only job, since it may wait for a free slot. Every
# stage runs even after one fails, and the last line counts the stages.
CHECK_STAGES := lint elab test test-sim coverage formal mutants

check:
	@$(call stage_begin,$(CHECK_STAGES)) start=$$(date +%s); \
	$(call run_jobs,$(CHECK_STAGES)) > $(JOB_DIR)/check.log 2>&1; \
	for stage in $(CHECK_STAGES); do cat $(JOB_DIR)/$$stage.log 2>/dev/null; done; \
	pass=0; fail=0; rm -f $(BUILD)/check.txt; \
	for stage in $(CHECK_STAGES); do \
	  secs=$$(awk -v stage=$$stage '$$1 == stage { r = $$3 - $$2; next } \
	    !s || $$2 < s { s = $$2 } $$3 > e { e = $$3 } END { if (s) print e - s; else if (r != "") print r }' \
	    $(JOB_DIR)/$$stage.times 2>/dev/null); \
	  if [ "$$(cat $(JOB_DIR)/$$stage.rc 2>/dev/null)" = 0 ]; then result=PASS; pass=$$((pass+1)); \
	  else result=FAIL; fail=$$((fail+1)); fi; \
	  echo "$$result $$stage ($${secs:-did not run, see $(JOB_DIR)/check.log}$${secs:+ s})" >> $(BUILD)/check.txt; \
	done; \
	cat $(BUILD)/check.txt; \
	echo "all stages: $$(( $$(date +%s) - start )) s with $(JOBS) job slots, job times in $(JOB_DIR)/*.times"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# The times table from the jobs of the last run
.PHONY: job-times
job-times:
	@{ echo "# Seconds each job took in one run of the CI stages, written from its"; \
	  echo "# $(JOB_DIR)/*.times by make job-times. It only orders the jobs, longest"; \
	  echo "# first, and a job that it lacks is taken to last a minute."; \
	  cat $(JOB_DIR)/*.times | awk -F'\t' '{ print $$1 "\t" $$3 - $$2 }' | sort; } > $(JOB_TIMES)

# Formal proofs with SymbiYosys at small sizes. `make formal` runs every
# proof as a job of its own and prints one line a proof and a count; an
# undecided proof (timeout, error) counts as failed.

FORMAL_MK := $(lastword $(MAKEFILE_LIST))
BUILD ?= build
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_PROOFS := fifo data_in axim_order axim_flow axim_cover req_in req_in_cover tt tt_offer tt_cover tt_stash_cover \
  proto proto_cover proto64 proto64_cover tt_done dcache_park dcache_park_cover dcache_decide dcache_decide_cover
formal_JOBS := $(FORMAL_PROOFS:%=formal-%)
formal_BEGIN := mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.result);

.PHONY: formal formal-report job-formal $(FORMAL_PROOFS:%=formal-%) $(FORMAL_PROOFS:%=job-formal-%)

formal:
	@$(call run_stage,formal)

$(FORMAL_PROOFS:%=job-formal-%): job-%:
	$(call job,formal,$*,$(MAKE) --no-print-directory -f $(FORMAL_MK) $*)

job-formal: $(FORMAL_PROOFS:%=job-formal-%)
	$(call job,formal,formal,$(MAKE) --no-print-directory -f $(FORMAL_MK) formal-report)

formal-report:
	@pass=0; fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_BUILD)/$$p.result ]; then line=$$(cat $(FORMAL_BUILD)/$$p.result); \
	  else line="FAIL $$p (did not run, see $(abspath $(BUILD))/logs/formal-$$p.log)"; fi; \
	  echo "$$line"; \
	  case "$$line" in PASS*) pass=$$((pass+1));; *) fail=$$((fail+1));; esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# One proof. The result line gives the mode, the depth of a bounded check,
# the engine and the run time.
$(FORMAL_PROOFS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_BUILD); dir=$(FORMAL_BUILD)/$*; rm -rf $$dir; \
	mode=$$(sed -n 's/^mode //p' formal/$*.sby); \
	depth=$$(sed -n 's/^depth //p' formal/$*.sby); \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' formal/$*.sby); \
	if [ "$$mode" = bmc ]; then what="bmc, depth $$depth, $$engine"; \
	else what="$$mode, $$engine"; fi; \
	start=$$(date +%s); \
	(cd formal && TMPDIR=/tmp sby -f $*.sby -d $$dir) > $(FORMAL_BUILD)/$*.log 2>&1; \
	secs=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	if [ "$$status" = PASS ]; then \
	  echo "PASS $* ($$what, $$secs s)" > $(FORMAL_BUILD)/$*.result; \
	else \
	  first=$$(grep -m1 -o 'failed assertion [^ ]*' $$dir/logfile.txt 2>/dev/null); \
	  echo "FAIL $* ($$what, $$secs s: $${status:-no status}$${first:+, $$first}," \
	    "see $(FORMAL_BUILD)/$*.log)" > $(FORMAL_BUILD)/$*.result; \
	fi

# Planted faults of formal/faults.tsv, each in a copy of rtl/ and formal/
# under the build folder, two at a time. Not part of `make formal` or
# `make check`, because the rows together take far longer than the proofs.
.PHONY: formal-faults
formal-faults:
	python3 formal/faults.py --build $(BUILD)

# Unit tests of pvh_data, pvh_fwd and pvh_atomic. Each testbench is built
# at the full and the reduced sizes and run on fixed seeds, and the data
# buffer and the forward sender also at 64 agents.

UNIT_TESTS += unit_data unit_fwd unit_atomic

UNIT_DFA_COMMON := rtl/pvh_pkg.sv rtl/common/pvh_secded_pkg.sv rtl/common/pvh_secded_enc.sv \
  rtl/common/pvh_secded_dec.sv rtl/common/pvh_fifo.sv rtl/common/pvh_arb_rr.sv
UNIT_DFA_RAM := rtl/ram/models/fakeregfile_32x46.sv rtl/ram/models/fakeregfile_64x64.sv \
  rtl/ram/pvh_ram_1r1w.sv
UNIT_DFA_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-lint -Wno-style $(COV_VFLAGS)
UNIT_DFA_SMALL := -GAGENTS=4 -GTRACKERS=16

UNIT_DFA_COARSE := -GAGENTS=64

# Build and seed of every run. The data buffer's test adds the seeds that
# once overflowed its I/O write queue and the one that found its error-log
# check too strict, and it and the forward sender run the 64-agent build
# too.
UNIT_DFA_RUNS := full:1 full:2 full:3 small:4 small:5
UNIT_DFA_COARSE_RUNS := coarse:6 coarse:7
UNIT_DATA_RUNS := $(UNIT_DFA_RUNS) full:24 full:25 full:33 full:101 $(UNIT_DFA_COARSE_RUNS)

unit_data: TB_TOP := tb_data
UNIT_DATA_SRC := $(UNIT_DFA_COMMON) $(UNIT_DFA_RAM) rtl/pvh_data_in.sv rtl/pvh_data_bank.sv \
  rtl/pvh_data_pipe.sv rtl/pvh_data_send.sv rtl/pvh_data_lw.sv rtl/pvh_data_err.sv rtl/pvh_data.sv \
  dv/unit/data/tb_data.sv
unit_data: TB_SRC := $(UNIT_DATA_SRC)
unit_data: TB_RUNS := $(UNIT_DATA_RUNS)
unit_fwd: TB_TOP := tb_fwd
unit_fwd: TB_SRC := $(UNIT_DFA_COMMON) rtl/pvh_fwd_pick.sv rtl/pvh_fwd.sv dv/unit/fwd/tb_fwd.sv
UNIT_FWD_RUNS := $(UNIT_DFA_RUNS) $(UNIT_DFA_COARSE_RUNS)
unit_fwd: TB_RUNS := $(UNIT_FWD_RUNS)
unit_atomic: TB_TOP := tb_atomic
unit_atomic: TB_SRC := $(UNIT_DFA_COMMON) rtl/pvh_atomic.sv dv/unit/atomic/tb_atomic.sv
unit_atomic: TB_RUNS := $(UNIT_DFA_RUNS)

.PHONY: unit_data unit_fwd unit_atomic
unit_data unit_fwd unit_atomic:
	@dir=$(BUILD)/$@; mkdir -p $$dir $(COV_DATA); ok=1; built=; \
	for run in $(TB_RUNS); do \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  size=$${run%%:*}; seed=$${run##*:}; log=$$dir/run_$${size}_$${seed}.log; b=$$size; \
	  case $$b in small) params="$(UNIT_DFA_SMALL)";; coarse) params="$(UNIT_DFA_COARSE)";; *) params=;; esac; \
	  $(call unit_build_once,$$dir,$(TB_TOP),$(UNIT_DFA_VFLAGS) --top-module $(TB_TOP) $$params \
	    -o $(TB_TOP) $(TB_SRC)) \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  cov=$(COV_DATA)/$@-$$size-s$$seed.dat; rm -f $$cov; rc=1; \
	  if [ -x $$dir/$$size/$(TB_TOP) ]; then \
	    $$dir/$$size/$(TB_TOP) +seed=$$seed $(call cov_file,$@-$$size-s$$seed) > $$log 2>&1; rc=$$?; \
	  else echo "not built" > $$log; fi; \
	  grep -q "^RESULT PASS" $$log || ok=0; \
	  { [ $$rc -eq 0 ] && grep -q "^RESULT PASS" $$log; } || rm -f $$cov; \
	  grep "^RESULT\|^ERROR\|Assertion failed\|^%Error" $$log | head -5 | \
	    sed "s/^/$$size seed $$seed: /"; \
	done; \
	if [ $$ok -eq 1 ]; then echo "TEST $@ PASS"; else echo "TEST $@ FAIL"; exit 1; fi

# Unit tests of pvh_req_in and pvh_tt, built with Verilator at the full
# size, the reduced size and 64 agents, and run on fixed seeds from random
# initial state.

UNIT_TESTS += unit_req_in unit_tt

UNIT_RT_VFLAGS := lint/verilator.vlt dv/unit/unit_rt.vlt --timing --assert -Wall -j $(VL_JOBS) --x-assign unique --x-initial unique \
	$(COV_VFLAGS)
UNIT_RT_PNR := -GAGENTS=4 -GTRACKERS=16
UNIT_RT_SEEDS_FULL := 1 2 3
UNIT_RT_SEEDS_PNR := 11 12 13
UNIT_RT_SEEDS_COARSE := 21 22

UNIT_REQ_IN_SRC := rtl/pvh_pkg.sv rtl/common/pvh_arb_rr.sv rtl/common/pvh_fifo.sv rtl/pvh_req_in_src.sv \
	rtl/pvh_req_in_pool.sv rtl/pvh_req_in_wait.sv rtl/pvh_req_in.sv \
	dv/unit/req_in/tb_req_in.sv
UNIT_TT_SRC := rtl/pvh_pkg.sv rtl/common/pvh_arb_rr.sv rtl/pvh_tt_pkg.sv rtl/pvh_tt_alloc.sv \
	rtl/pvh_tt_pass.sv rtl/pvh_tt_done.sv rtl/pvh_tt_timeout.sv rtl/pvh_tt.sv \
	dv/unit/tt/tb_tt.sv

# The trackers' bench runs every seed a second time with a fifth of the
# data replies sending beat 1 ahead of beat 0
UNIT_TT_PLUSARGS := +overtake=20

# $(1) test name, $(2) testbench module, $(3) sources, $(4) reduced-size
# parameters, $(5) parameters of a coarse 64-agent build if it has one,
# $(6) plusargs of a second run of every seed, if any. Each build and each
# run goes; any failure fails the test.
define unit_rt_recipe
	@dir=$(BUILD)/$(1); mkdir -p $$dir $(COV_DATA); status=0; \
	for size in full pnr $(if $(5),coarse); do \
	  if [ $$size = pnr ]; then params="$(4)"; seeds="$(UNIT_RT_SEEDS_PNR)"; \
	  elif [ $$size = coarse ]; then params="$(5)"; seeds="$(UNIT_RT_SEEDS_COARSE)"; \
	  else params=""; seeds="$(UNIT_RT_SEEDS_FULL)"; fi; \
	  if ! { $(call vl_build,$$dir/$$size,$(2),$(UNIT_RT_VFLAGS) --top-module $(2) $$params $(3),$(UNIT_CXX_OPT)); } \
	      > $$dir/$$size.build.log 2>&1; then \
	    echo "$(1) $$size: build failed, see $$dir/$$size.build.log"; status=1; \
	    $(call stop_on_fail,break;) continue; \
	  fi; \
	  for run in $$(for seed in $$seeds; do echo $$seed $(if $(6),$$seed+); done); do \
	    seed=$${run%+}; args=; tag=; \
	    if [ $$run != $$seed ]; then args="$(6)"; tag=-$$(echo "$(6)" | tr -c 'a-z0-9\n' '_' | sed 's/^_//'); fi; \
	    log=$$dir/$$size.seed$$seed$$tag.log; cov=$(COV_DATA)/$(1)-$$size-s$$seed$$tag.dat; rm -f $$cov; \
	    $$dir/$$size/V$(2) +verilator+seed+$$seed +verilator+rand+reset+2 $$args \
	      $(call cov_file,$(1)-$$size-s$$seed$$tag) > $$log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^PASS $(2)" $$log; then \
	      echo "$(1) $$size seed $$seed$${args:+ $$args}: pass"; \
	    else \
	      echo "$(1) $$size seed $$seed$${args:+ $$args}: FAIL (log $$log)"; grep -m 5 "ERROR\|Assertion" $$log; \
	      status=1; rm -f $$cov; $(call stop_on_fail,break 2;) \
	    fi; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST $(1) PASS"; else echo "TEST $(1) FAIL"; exit 1; fi
endef

.PHONY: unit_req_in unit_tt

unit_req_in:
	$(call unit_rt_recipe,unit_req_in,tb_req_in,$(UNIT_REQ_IN_SRC),$(UNIT_RT_PNR),-GAGENTS=64)

unit_tt:
	$(call unit_rt_recipe,unit_tt,tb_tt,$(UNIT_TT_SRC),$(UNIT_RT_PNR) -GSETS=16,-GAGENTS=64,$(UNIT_TT_PLUSARGS))

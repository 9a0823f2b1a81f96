# Unit tests of pvh_axim, pvh_iocoh and pvh_ras, built with Verilator at two
# sizes and run on fixed seeds from random initial state.

UNIT_TESTS += unit_axim unit_iocoh unit_ras

UNIT_AIR_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-assign unique --x-initial unique $(COV_VFLAGS)
UNIT_AIR_COMMON := rtl/pvh_pkg.sv rtl/common/pvh_arb_rr.sv rtl/common/pvh_fifo.sv

UNIT_AXIM_SRC := $(UNIT_AIR_COMMON) rtl/pvh_axim_first.sv rtl/pvh_axim_rd.sv rtl/pvh_axim_wr.sv \
	rtl/pvh_axim.sv dv/unit/axim/tb_axim.sv
UNIT_IOCOH_SRC := $(UNIT_AIR_COMMON) rtl/pvh_iocoh_resp.sv rtl/pvh_iocoh.sv \
	dv/unit/iocoh/tb_iocoh.sv
UNIT_RAS_SRC := $(UNIT_AIR_COMMON) rtl/pvh_ras_regs.sv rtl/pvh_ras_maint.sv rtl/pvh_ras_scrub.sv \
	rtl/pvh_ras.sv dv/unit/ras/tb_ras.sv dv/unit/ras/hdr_values.c \
	-CFLAGS -I$(CURDIR)/sw

# The small memory-master build has fewer reads and writes in flight than
# trackers, so its limits are reached often.
UNIT_AXIM_SMALL := -GTRACKERS=16 -GAXI_READS=8 -GAXI_WRITES=8
UNIT_IOCOH_SMALL := -GTRACKERS=16
UNIT_RAS_SMALL := -GAGENTS=4 -GSETS=16

# $(1) test name, $(2) testbench module, $(3) sources, $(4) small-size
# parameters. Both builds and every seed run; any failure fails the test.
define unit_air_recipe
	@dir=$(BUILD)/$(1); mkdir -p $$dir $(COV_DATA); status=0; \
	for size in full small; do \
	  if [ $$size = small ]; then params="$(4)"; seeds="11 12"; else params=""; seeds="1 2 3"; fi; \
	  if ! { $(call vl_build,$$dir/$$size,$(2),$(UNIT_AIR_VFLAGS) --top-module $(2) $$params $(3),$(UNIT_CXX_OPT)); } \
	      > $$dir/$$size.build.log 2>&1; then \
	    echo "$(1) $$size: build failed, see $$dir/$$size.build.log"; status=1; \
	    $(call stop_on_fail,break;) continue; \
	  fi; \
	  for seed in $$seeds; do \
	    log=$$dir/$$size.seed$$seed.log; cov=$(COV_DATA)/$(1)-$$size-s$$seed.dat; rm -f $$cov; \
	    $$dir/$$size/V$(2) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call cov_file,$(1)-$$size-s$$seed) > $$log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^TB PASS" $$log; then \
	      echo "$(1) $$size seed $$seed: pass"; \
	    else \
	      echo "$(1) $$size seed $$seed: FAIL (log $$log)"; grep -m 5 "ERROR\|Assertion" $$log; \
	      status=1; rm -f $$cov; $(call stop_on_fail,break 2;) \
	    fi; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST $(1) PASS"; else echo "TEST $(1) FAIL"; exit 1; fi
endef

.PHONY: unit_axim unit_iocoh unit_ras

unit_axim:
	$(call unit_air_recipe,unit_axim,tb_axim,$(UNIT_AXIM_SRC),$(UNIT_AXIM_SMALL))

unit_iocoh:
	$(call unit_air_recipe,unit_iocoh,tb_iocoh,$(UNIT_IOCOH_SRC),$(UNIT_IOCOH_SMALL))

unit_ras:
	$(call unit_air_recipe,unit_ras,tb_ras,$(UNIT_RAS_SRC),$(UNIT_RAS_SMALL))

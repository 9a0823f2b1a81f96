# Unit test of the line writes: pvh_data and pvh_axim together, built with
# Verilator at the full and the reduced sizes and run on fixed seeds from
# random initial state.

UNIT_TESTS += unit_lw

UNIT_LW_SRC := rtl/pvh_pkg.sv rtl/common/pvh_secded_pkg.sv rtl/common/pvh_secded_enc.sv \
  rtl/common/pvh_secded_dec.sv rtl/common/pvh_fifo.sv rtl/common/pvh_arb_rr.sv \
  rtl/ram/models/fakeregfile_32x46.sv rtl/ram/models/fakeregfile_64x64.sv \
  rtl/ram/pvh_ram_1r1w.sv rtl/pvh_data_in.sv \
  rtl/pvh_data_bank.sv rtl/pvh_data_pipe.sv rtl/pvh_data_send.sv rtl/pvh_data_lw.sv \
  rtl/pvh_data_err.sv rtl/pvh_data.sv rtl/pvh_axim_first.sv rtl/pvh_axim_rd.sv \
  rtl/pvh_axim_wr.sv rtl/pvh_axim.sv dv/unit/lw/tb_lw.sv
UNIT_LW_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module tb_lw \
  $(COV_VFLAGS)
UNIT_LW_SMALL := -GAGENTS=4 -GTRACKERS=16 -GAXI_READS=16 -GAXI_WRITES=16

.PHONY: unit_lw
unit_lw:
	@dir=$(BUILD)/unit_lw; mkdir -p $$dir $(COV_DATA); status=0; \
	for size in full small; do \
	  if [ $$size = small ]; then params="$(UNIT_LW_SMALL)"; seeds="11 12"; \
	  else params=""; seeds="1 2 3"; fi; \
	  if ! { $(call vl_build,$$dir/$$size,tb_lw,$(UNIT_LW_VFLAGS) $$params $(UNIT_LW_SRC),$(UNIT_CXX_OPT)); } \
	      > $$dir/$$size.build.log 2>&1; then \
	    echo "unit_lw $$size: build failed, see $$dir/$$size.build.log"; status=1; \
	    $(call stop_on_fail,break;) continue; \
	  fi; \
	  for seed in $$seeds; do \
	    log=$$dir/$$size.seed$$seed.log; cov=$(COV_DATA)/unit_lw-$$size-s$$seed.dat; rm -f $$cov; \
	    $$dir/$$size/Vtb_lw +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call cov_file,unit_lw-$$size-s$$seed) > $$log 2>&1; \
	    rc=$$?; grep -h "^METRIC" $$log | sed "s/^/$$size seed $$seed: /"; \
	    if [ $$rc -eq 0 ] && grep -q "^TB PASS" $$log; then \
	      echo "unit_lw $$size seed $$seed: pass"; \
	    else \
	      echo "unit_lw $$size seed $$seed: FAIL (log $$log)"; grep -m 5 "ERROR\|Assertion" $$log; \
	      status=1; rm -f $$cov; $(call stop_on_fail,break 2;) \
	    fi; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST unit_lw PASS"; else echo "TEST unit_lw FAIL"; exit 1; fi

# pvh_dcache unit test: full build, then the reduced build's sizes

UNIT_TESTS += unit_dcache

UNIT_DCACHE_DIR := $(BUILD)/unit_dcache
UNIT_DCACHE_RTL := rtl/pvh_pkg.sv rtl/common/pvh_secded_pkg.sv rtl/common/pvh_secded_enc.sv \
  rtl/common/pvh_secded_dec.sv rtl/common/pvh_fifo.sv \
  rtl/ram/models/fakeram7_256x256.sv rtl/ram/models/fakeram7_64x256.sv \
  rtl/ram/models/fakeregfile_32x46.sv rtl/ram/models/fakeregfile_64x64.sv \
  rtl/ram/pvh_ram_sp.sv rtl/ram/pvh_ram_1r1w.sv \
  rtl/pvh_dcache_tags.sv rtl/pvh_dcache_state.sv rtl/pvh_dcache_data.sv \
  rtl/pvh_dcache_fill.sv rtl/pvh_dcache_err.sv rtl/pvh_dcache_front.sv rtl/pvh_dcache_check.sv \
  rtl/pvh_dcache_decide.sv \
  rtl/pvh_dcache.sv
UNIT_DCACHE_TB := dv/unit/dcache/tb_dcache.sv
UNIT_DCACHE_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-lint -Wno-style --top-module tb_dcache \
  $(COV_VFLAGS)
UNIT_DCACHE_RUNS := full:1 full:2 full:3 full:4 small:5 small:6 small:7 small:8 small:9 small:10

.PHONY: unit_dcache
unit_dcache:
	@mkdir -p $(UNIT_DCACHE_DIR) $(COV_DATA)
	@ok=1; built=; \
	for run in $(UNIT_DCACHE_RUNS); do \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  b=$${run%%:*}; s=$${run##*:}; log=$(UNIT_DCACHE_DIR)/run_$${b}_$$s.log; \
	  if [ $$b = small ]; then params="-GAGENTS=4 -GTRACKERS=16 -GSETS=16"; else params=; fi; \
	  $(call unit_build_once,$(UNIT_DCACHE_DIR),tb_dcache,$(UNIT_DCACHE_VFLAGS) $$params -o tb_dcache \
	    $(UNIT_DCACHE_RTL) $(UNIT_DCACHE_TB)) \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  cov=$(COV_DATA)/unit_dcache-$$b-s$$s.dat; rm -f $$cov; \
	  $(UNIT_DCACHE_DIR)/$$b/tb_dcache +seed=$$s $(call cov_file,unit_dcache-$$b-s$$s) > $$log 2>&1; \
	  rc=$$?; grep -q "^TEST unit_dcache PASS" $$log || ok=0; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST unit_dcache PASS" $$log; } || rm -f $$cov; \
	  grep "^TEST\|^ERROR" $$log | head -5 | sed "s/^/$$b seed $$s: /"; \
	done; \
	if [ $$ok -eq 1 ]; then echo "TEST unit_dcache PASS"; else echo "TEST unit_dcache FAIL"; exit 1; fi

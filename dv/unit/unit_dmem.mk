# pvh_dmem unit test: full build, then the reduced build's sizes

UNIT_TESTS += unit_dmem

UNIT_DMEM_DIR := $(BUILD)/unit_dmem
UNIT_DMEM_RTL := rtl/pvh_pkg.sv rtl/common/pvh_secded_pkg.sv rtl/common/pvh_secded_enc.sv \
  rtl/common/pvh_secded_dec.sv rtl/common/pvh_fifo.sv rtl/common/pvh_arb_rr.sv \
  rtl/ram/models/fakeregfile_32x46.sv rtl/ram/models/fakeregfile_64x64.sv \
  rtl/ram/pvh_ram_1r1w.sv rtl/pvh_dmem_addr.sv \
  rtl/pvh_dmem_err.sv rtl/pvh_dmem_fill.sv rtl/pvh_dmem_wr.sv rtl/pvh_dmem.sv
UNIT_DMEM_TB := dv/unit/dmem/tb_dmem.sv
UNIT_DMEM_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-lint -Wno-style --top-module tb_dmem \
  $(COV_VFLAGS)

.PHONY: unit_dmem
unit_dmem:
	@mkdir -p $(UNIT_DMEM_DIR) $(COV_DATA)
	@ok=1; built=; \
	for run in full:1 full:2 full:3 small:4; do \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  b=$${run%%:*}; s=$${run##*:}; log=$(UNIT_DMEM_DIR)/run_$${b}_$$s.log; \
	  if [ $$b = small ]; then params="-GAGENTS=4 -GTRACKERS=16 -GSETS=16"; else params=; fi; \
	  $(call unit_build_once,$(UNIT_DMEM_DIR),tb_dmem,$(UNIT_DMEM_VFLAGS) $$params -o tb_dmem \
	    $(UNIT_DMEM_RTL) $(UNIT_DMEM_TB)) \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  cov=$(COV_DATA)/unit_dmem-$$b-s$$s.dat; rm -f $$cov; \
	  $(UNIT_DMEM_DIR)/$$b/tb_dmem +seed=$$s $(call cov_file,unit_dmem-$$b-s$$s) > $$log 2>&1; \
	  rc=$$?; grep -q "^TEST unit_dmem PASS" $$log || ok=0; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST unit_dmem PASS" $$log; } || rm -f $$cov; \
	  grep "^TEST\|^ERROR" $$log | head -5 | sed "s/^/$$b seed $$s: /"; \
	done; \
	if [ $$ok -eq 1 ]; then echo "TEST unit_dmem PASS"; else echo "TEST unit_dmem FAIL"; exit 1; fi

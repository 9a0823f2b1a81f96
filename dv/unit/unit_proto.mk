# pvh_proto unit test: the transition table against the expected table in
# the testbench, for the full and the reduced agent count and for the
# 64-agent build with its coarse sharer vector

UNIT_TESTS += unit_proto

UNIT_PROTO_DIR := $(BUILD)/unit_proto
UNIT_PROTO_RTL := rtl/pvh_pkg.sv rtl/pvh_proto.sv
UNIT_PROTO_TB := dv/unit/proto/tb_proto.sv
UNIT_PROTO_RUNS := full:1 full:2 small:3 coarse:4 coarse:5
UNIT_PROTO_VFLAGS := --timing --assert -j $(VL_JOBS) -Wno-lint -Wno-style --top-module tb_proto \
  $(COV_VFLAGS)

.PHONY: unit_proto
unit_proto:
	@mkdir -p $(UNIT_PROTO_DIR) $(COV_DATA)
	@ok=1; built=; \
	for run in $(UNIT_PROTO_RUNS); do \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  b=$${run%%:*}; s=$${run##*:}; log=$(UNIT_PROTO_DIR)/run_$${b}_$$s.log; \
	  case $$b in small) params=-GAGENTS=4;; coarse) params=-GAGENTS=64;; *) params=;; esac; \
	  $(call unit_build_once,$(UNIT_PROTO_DIR),tb_proto,$(UNIT_PROTO_VFLAGS) $$params -o tb_proto \
	    $(UNIT_PROTO_RTL) $(UNIT_PROTO_TB)) \
	  $(call stop_on_fail,[ $$ok -eq 1 ] || break;) \
	  cov=$(COV_DATA)/unit_proto-$$b-s$$s.dat; rm -f $$cov; \
	  $(UNIT_PROTO_DIR)/$$b/tb_proto +seed=$$s $(call cov_file,unit_proto-$$b-s$$s) > $$log 2>&1; \
	  rc=$$?; grep -q "^TEST unit_proto PASS" $$log || ok=0; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST unit_proto PASS" $$log; } || rm -f $$cov; \
	  grep "^TEST\|^ERROR\|%Error" $$log | head -5 | sed "s/^/$$b seed $$s: /"; \
	done; \
	if [ $$ok -eq 1 ]; then echo "TEST unit_proto PASS"; else echo "TEST unit_proto FAIL"; exit 1; fi

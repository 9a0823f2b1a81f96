# Top-level testbench: build with Verilator and run the named tests.
# Each test target is dv-<test>-s<seed> (full build), dvr-<test>-s<seed>
# (reduced build) or dv64-<test>-s<seed> (64-agent build with the coarse
# sharer vector); `make dv` runs the whole list.

BUILD ?= build
DV_TB_F := dv/tb/tb.f
DV_TB_SRCS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh dv/formal_sva/*.sv dv/formal_sva/*.f)
DV_MODEL_SRCS := $(filter-out dv/model/test_%,$(wildcard dv/model/*.c))
DV_MODEL_HDRS := $(wildcard dv/model/*.h)

# Simulation file list of the design, falling back while it is written
DV_RTL_F := $(firstword $(wildcard rtl/pvh_sim.f rtl/pvh.f))
DV_RTL := $(if $(DV_RTL_F),-f $(DV_RTL_F),rtl/pvh_pkg.sv rtl/pvh_top.sv)
DV_RTL_DEPS := $(if $(DV_RTL_F),$(DV_RTL_F) $(shell sed -n 's/^\(rtl\/[^ ]*\.sv\)$$/\1/p' rtl/*.f 2>/dev/null),rtl/pvh_pkg.sv rtl/pvh_top.sv)

DV_VL_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module tb_top -j $(VL_JOBS)
DV_RUN_FLAGS := +verilator+rand+reset+2

# Builds without coverage go to folders of their own, so a change of COV
# rebuilds instead of reusing a binary of the other kind
DV_COV_SUFFIX := $(if $(filter 1,$(COV)),,_nocov)
DV_BUILD := $(BUILD)/dv_vl$(DV_COV_SUFFIX)
DV_BUILD_R := $(BUILD)/dv_vl_reduced$(DV_COV_SUFFIX)
DV_BUILD_64 := $(BUILD)/dv_vl_agents64$(DV_COV_SUFFIX)
DV_BIN := $(DV_BUILD)/Vtb_top
DV_BIN_R := $(DV_BUILD_R)/Vtb_top
DV_BIN_64 := $(DV_BUILD_64)/Vtb_top
DV_LOG := $(BUILD)/dv

# test:seed, full build
DV_LIST := smoke:1 latency:1 table_i:1 table_s:1 table_p:1 table_wb:1 table_err:1 putx_fwd_getx:1 \
  putx_fwd_gets:1 upgrade_lost:1 ps_late_reply:1 atomic:1 io:1 random:1 random:2 random:3 \
  random_amo_io:1 random_amo_io:2 random_amo_io:8 random_wstall:1 set_conflict:1 retry:1 \
  reset_mid:1 throughput:1 throughput_large:1 read_bw_warm:1 read_bw_cold:1 ecc_single:1 \
  ecc_double:1 ecc_neighbour:1 poison:1 scrub:1 flush:1 irq:1 timeout:1 grant_before_retry:1 \
  grant_before_retry:2 atomic_retry:1 atomic_retry:2 eject_then_remote_write:1 \
  eject_then_remote_write:2 park_on_installed_fill:1 park_on_installed_fill:2 posted_write_stall:1 \
  posted_write_stall:2 saturation:1 saturation:2 fill_behind_writeback:1 fill_behind_writeback:2 \
  read_bw_evict_clean:1 read_bw_evict_dirty:1 atomic_recovery:1 io_recovery:1 io_recovery_dirty:1 \
  err_count:1 maint_hash:1 timeout_phase:1 resolve_error:1 cover_io:1 cover_split:1 \
  cover_recovery:1 cover_reset:1 cover_saturation:1 clean_between_beats:1 recall_ack_after_data:1 \
  bad_addr_chain:1 clean_with_first_beat:1 recall_ack_before_data:1 stash:1 stash_target_pending:1 \
  stash_sharer_target:1 stash_chained_request:1 stash_dropped_then_read:1 stash_wstall:1 \
  stash_wstall:2 stash_partial_bad_read:1 stash_recovery:1 stash_reset_mid:1 random_stash:1 \
  random_stash:2 random_stash:3 stash_bench:1 beat_before_clean_reply:1 beat_with_clean_reply:1 \
  beat_after_clean_reply:1 atomic_poison_dirty:1 stray_operand:1 wb_data_wrong_source:1 \
  reset_outputs:1 read_bw_one_class_warm:1 read_bw_one_class_cold:1 read_bw_one_class_cold:2 \
  read_bw_one_class_cold:3 read_bw_one_class_cold:4 read_bw_one_class_cold:5 \
  read_bw_one_class_cold:6 read_bw_one_class_cold:7 read_bw_one_class_cold:8 read_bw_walk:1 \
  read_bw_walk:2 read_bw_walk:3 read_bw_walk:4 read_bw_walk:5 read_bw_walk:6 read_bw_walk:7 \
  read_bw_walk:8 read_bw_walk_all:1 read_bw_walk_all:2 read_bw_walk_all:3 read_bw_walk_all:4 \
  read_bw_walk_all:5 read_bw_walk_all:6 read_bw_walk_all:7 read_bw_walk_all:8 \
  read_bw_warm_random:1 read_bw_warm_random:2 granted_without_grant:1 granted_other_source:1 \
  granted_other_source_atomic:1 granted_other_source_slow_memory:1 recall_ack_with_beat:1 \
  flush_ack_with_beat:1 ahead_owner:1 ahead_owner:2 ahead_cold_getx_s:1 ahead_cold_getx_s:2 \
  ahead_poison:1 ahead_poison:2 ahead_recovery:1 ahead_recovery:2 ahead_behind_write:1 \
  ahead_behind_write:2 ahead_reset:1 ahead_reset:2 model_ahead_error:1 model_ahead_error:2 \
  model_ahead_park_way:1 model_ahead_park_way:2 storm_burst:1 storm_burst:2 storm_mix:1 \
  storm_mix:2 storm_evict_dirty:1 storm_evict_dirty:2 review_ahead_owner_race:1 \
  review_ahead_owner_race:2 review_ahead_evict_cross:1 review_ahead_evict_cross:2 \
  review_ahead_error:1 review_ahead_error:2 review_ahead_io_write:1 review_ahead_io_write:2 \
  review_ahead_io_chained:1 review_ahead_io_chained:2 review_ahead_decerr:1 review_ahead_decerr:2 \
  review_ahead_neighbour_recovery:1 review_ahead_neighbour_recovery:2 review_chain_burst:1 \
  review_chain_burst:2 review_hot_set_wait:1 review_hot_set_wait:2 review_victim_after_hit:1 \
  review_victim_after_hit:2 sink_held:1 sink_held:2 sink_held_io_r:1 sink_held_io_r:2 beat_order:1 \
  beat_order:2
# test:seed, reduced build
DV_LIST_R := smoke:1 table_p:1 putx_fwd_getx:1 random:1 random_amo_io:1 set_conflict:1 retry:1 \
  reset_mid:1 ecc_single:1 ecc_double:1 ecc_neighbour:1 grant_before_retry:1 atomic_retry:1 \
  eject_then_remote_write:1 park_on_installed_fill:1 posted_write_stall:1 fill_behind_writeback:1 \
  random_wstall:15 clean_between_beats:1 bad_addr_chain:1 clean_with_first_beat:1 stash:1 \
  stash_target_pending:1 stash_sharer_target:1 stash_wstall:1 random_stash:1 stash_bench:1 \
  beat_before_clean_reply:1 beat_with_clean_reply:1 beat_after_clean_reply:1 stray_operand:1 \
  wb_data_wrong_source:1 reset_outputs:1 io_ras_wait:1 granted_without_grant:1 \
  reserve_in_traffic:1 granted_other_source:1 granted_other_source_atomic:1 \
  granted_other_source_slow_memory:1 recall_ack_with_beat:1 flush_ack_with_beat:1 ahead_owner:1 \
  ahead_owner:2 ahead_cold_getx_s:1 ahead_poison:1 ahead_recovery:1 ahead_behind_write:1 \
  ahead_reset:1 model_ahead_error:1 model_ahead_error:2 model_ahead_park_way:1 \
  model_ahead_park_way:2 storm_burst:1 storm_burst:2 storm_mix:1 storm_mix:2 \
  review_ahead_owner_race:1 review_ahead_owner_race:2 review_ahead_evict_cross:1 \
  review_ahead_evict_cross:2 review_ahead_error:1 review_ahead_error:2 review_ahead_io_write:1 \
  review_ahead_io_write:2 review_ahead_io_chained:1 review_ahead_io_chained:2 \
  review_ahead_decerr:1 review_ahead_decerr:2 review_ahead_neighbour_recovery:1 \
  review_ahead_neighbour_recovery:2 review_chain_burst:1 review_chain_burst:2 \
  review_hot_set_wait:1 review_hot_set_wait:2 review_victim_after_hit:1 review_victim_after_hit:2 \
  sink_held:1 sink_held:2 sink_held_io_r:1 sink_held_io_r:2 beat_order:1 beat_order:2
# test:seed, 64-agent build
DV_LIST_64 := latency:1 coarse_random:1 coarse_upgrade_regrouped:1 coarse_atomic_sharer:1 \
  coarse_gets_then_readers:1 coarse_getx_all_groups:1 coarse_flush_all_groups:1 coarse_recovery:1 \
  coarse_stash_63:1 coarse_saturation:1 coarse_inv_after_eject:1 coarse_upgrade_regained_group:1 \
  coarse_random:2 coarse_random:3 random_amo_io:1 reset_mid:1 ecc_double:1 timeout:1 \
  stray_operand:1 wb_data_wrong_source:1 reset_outputs:1 granted_without_grant:1 \
  granted_other_source:1 granted_other_source_atomic:1 granted_other_source_slow_memory:1 \
  recall_ack_with_beat:1 flush_ack_with_beat:1 ahead_owner:1 ahead_cold_getx_s:1 ahead_recovery:1 \
  storm_burst:1 storm_burst:2 storm_mix:1 storm_mix:2 review_ahead_owner_race:1 \
  review_ahead_owner_race:2 review_ahead_evict_cross:1 review_ahead_evict_cross:2 \
  review_ahead_error:1 review_ahead_error:2 review_ahead_neighbour_recovery:1 \
  review_ahead_neighbour_recovery:2 review_chain_burst:1 review_chain_burst:2 \
  review_victim_after_hit:1 review_victim_after_hit:2 beat_order:1 beat_order:2

dv_name = $(firstword $(subst :, ,$(1)))-s$(lastword $(subst :, ,$(1)))
DV_FULL := $(foreach t,$(DV_LIST),dv-$(call dv_name,$(t)))
DV_REDUCED := $(foreach t,$(DV_LIST_R),dvr-$(call dv_name,$(t)))
DV_64 := $(foreach t,$(DV_LIST_64),dv64-$(call dv_name,$(t)))
DV_TESTS += $(DV_FULL) $(DV_REDUCED) $(DV_64)

.PHONY: dv dv-build dv-build-reduced dv-build-64 $(DV_FULL) $(DV_REDUCED) $(DV_64)

# C reference model, compiled once for the three builds
DV_MODEL_DIR := $(BUILD)/dv_model
DV_MODEL_OBJS := $(patsubst dv/model/%.c,$(DV_MODEL_DIR)/%.o,$(DV_MODEL_SRCS))

$(DV_MODEL_DIR)/%.o: dv/model/%.c $(DV_MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CC) -O2 -std=gnu11 -c $< -o $@

# A failed build leaves no binary behind, so no test runs an old one. The
# binary is removed first because Verilator relinks only for its own
# sources, and a changed model object would otherwise not reach it.
$(DV_BIN): $(DV_TB_SRCS) $(DV_TB_F) $(DV_RTL_DEPS) $(DV_MODEL_OBJS)
	rm -f $@; { $(call vl_build,$(DV_BUILD),tb_top,$(DV_VL_FLAGS) $(COV_VFLAGS) $(DV_RTL) -f $(DV_TB_F) \
	  $(abspath $(DV_MODEL_OBJS)) -o Vtb_top); } || { rm -f $@; exit 1; }

$(DV_BIN_R): $(DV_TB_SRCS) $(DV_TB_F) $(DV_RTL_DEPS) $(DV_MODEL_OBJS)
	rm -f $@; { $(call vl_build,$(DV_BUILD_R),tb_top,$(DV_VL_FLAGS) $(COV_VFLAGS) -DPVH_REDUCED $(DV_RTL) -f $(DV_TB_F) \
	  $(abspath $(DV_MODEL_OBJS)) -o Vtb_top); } || { rm -f $@; exit 1; }

$(DV_BIN_64): $(DV_TB_SRCS) $(DV_TB_F) $(DV_RTL_DEPS) $(DV_MODEL_OBJS)
	rm -f $@; { $(call vl_build,$(DV_BUILD_64),tb_top,$(DV_VL_FLAGS) $(COV_VFLAGS) -DPVH_AGENTS64 $(DV_RTL) -f $(DV_TB_F) \
	  $(abspath $(DV_MODEL_OBJS)) -o Vtb_top); } || { rm -f $@; exit 1; }

.PHONY: dv-model
dv-model: $(DV_MODEL_OBJS)
dv-build: $(DV_BIN)
dv-build-reduced: $(DV_BIN_R)
dv-build-64: $(DV_BIN_64)

# One test: PASS only with a zero exit and the test's own PASS line. The
# build is attempted first, unless DV_NO_BUILD=1 says that the caller has
# built it (make test does, so that a failed build is not tried again for
# every test); a build that fails makes the test fail. A run that fails
# keeps no coverage file.
DV_NO_BUILD ?= 0

define dv_run
	@mkdir -p $(DV_LOG) $(COV_DATA); rm -f $(COV_DATA)/$@.dat; \
	$(if $(filter 1,$(DV_NO_BUILD)),,$(MAKE) --no-print-directory $(1) > $(DV_LOG)/$(notdir $(2)).log 2>&1 || true;) \
	stem=$*; test=$${stem%-s*}; seed=$${stem##*-s}; \
	log=$(DV_LOG)/$@.log; \
	if [ ! -x $(1) ]; then echo "FAIL $@ (no testbench binary, see $(if $(filter 1,$(DV_NO_BUILD)),$(BUILD)/logs/$(3).log,$(DV_LOG)/$(notdir $(2)).log))"; exit 1; fi; \
	$(1) +TEST=$$test +SEED=$$seed $(DV_RUN_FLAGS) +verilator+seed+$$seed $(call cov_file,$@) \
	  > $$log 2>&1; rc=$$?; \
	grep -h "^METRIC\|^LATENCY" $$log || true; \
	if [ $$rc -eq 0 ] && grep -q "^TEST $$test PASS" $$log; then echo "PASS $@"; \
	else echo "FAIL $@ (log: $$log)"; rm -f $(COV_DATA)/$@.dat; exit 1; fi
endef

$(DV_FULL): dv-%:
	$(call dv_run,$(DV_BIN),build_full,dv-build)

$(DV_REDUCED): dvr-%:
	$(call dv_run,$(DV_BIN_R),build_reduced,dv-build-reduced)

$(DV_64): dv64-%:
	$(call dv_run,$(DV_BIN_64),build_agents64,dv-build-64)

# The whole list, one line a test and a count at the end
dv:
	@pass=0; fail=0; \
	for t in $(DV_FULL) $(DV_REDUCED) $(DV_64); do \
	  if $(MAKE) --no-print-directory $$t 2>/dev/null; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

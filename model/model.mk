# Murphi models of the message protocol and the home pipeline (outside CI)

MODEL_SRC := model
MODEL_OUT := $(or $(BUILD),build)/model
MODEL_CFLAGS := -O2 -mcx16
# 0 lets rumur take every core
MODEL_THREADS ?= 0
MODEL_RUNS := msg msg_one_line msg_stash msg_coarse msg_coarse_one_line \
              msg_coarse_upgrade pipe pipe_wp pipe_wp3 pipe_wp_noclaims \
              pipe_wp_nolatewake

.PHONY: model
model: $(MODEL_RUNS:%=$(MODEL_OUT)/%.log)

$(MODEL_OUT):
	mkdir -p $@

$(MODEL_OUT)/msg.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	cp $< $@

# one line and three agents without the two-line run's cuts
$(MODEL_OUT)/msg_one_line.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	sed -e 's/^  NL: 2;/  NL: 1;/' \
	    -e 's/^  MAX_ACTIVE: 2;/  MAX_ACTIVE: 3;/' \
	    -e 's/^  SILENT_DROP: false;/  SILENT_DROP: true;/' \
	    -e 's/^  FLUSH: false;/  FLUSH: true;/' $< > $@

# one line and three agents with the stashing I/O writer and flush
$(MODEL_OUT)/msg_stash.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	sed -e 's/^  NL: 2;/  NL: 1;/' \
	    -e 's/^  FLUSH: false;/  FLUSH: true;/' \
	    -e 's/^  STASH: false;/  STASH: true;/' $< > $@

# coarse sharer vector, groups {0, 1} and {2}, two lines without atomics
$(MODEL_OUT)/msg_coarse.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	sed -e 's/^  COARSE: false;/  COARSE: true;/' \
	    -e 's/^  INSTR: false;/  INSTR: true;/' \
	    -e 's/^  ATOMICS: true;/  ATOMICS: false;/' $< > $@

# coarse, one line with atomics, flush and silent drops
$(MODEL_OUT)/msg_coarse_one_line.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	sed -e 's/^  NL: 2;/  NL: 1;/' \
	    -e 's/^  COARSE: false;/  COARSE: true;/' \
	    -e 's/^  INSTR: false;/  INSTR: true;/' \
	    -e 's/^  SILENT_DROP: false;/  SILENT_DROP: true;/' \
	    -e 's/^  FLUSH: false;/  FLUSH: true;/' $< > $@

# coarse, one line, with the precise UPGRADE rule, which must fail
$(MODEL_OUT)/msg_coarse_upgrade.m: $(MODEL_SRC)/pvh_msg.m | $(MODEL_OUT)
	sed -e 's/^  NL: 2;/  NL: 1;/' \
	    -e 's/^  COARSE: false;/  COARSE: true;/' \
	    -e 's/^  INSTR: false;/  INSTR: true;/' \
	    -e 's/^  SILENT_DROP: false;/  SILENT_DROP: true;/' \
	    -e 's/^  UPG_PRECISE: false;/  UPG_PRECISE: true;/' $< > $@

$(MODEL_OUT)/pipe.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	cp $< $@

# way partitioning: one set of 2 ways, 3 blocks, no posted writes, and
# read-only lookups on the last block alone
PIPE_WP_SED := -e 's/^  WAYPART: false;/  WAYPART: true;/' \
               -e 's/^  NSET: 2;/  NSET: 1;/' \
               -e 's/^  NB: 4;/  NB: 3;/' \
               -e 's/^  POSTED: true;/  POSTED: false;/' \
               -e 's/^  READ_ANY: true;/  READ_ANY: false;/'

$(MODEL_OUT)/pipe_wp.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	sed $(PIPE_WP_SED) $< > $@

# three trackers, up to two masks set to way 0 alone before the first
# tracker starts, lookups that write, and no entry ages
$(MODEL_OUT)/pipe_wp3.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	sed $(PIPE_WP_SED) -e 's/^  NC: 2;/  NC: 3;/' \
	    -e 's/^  NMASK: 3;/  NMASK: 1;/' \
	    -e 's/^  WRITE_IDLE: false;/  WRITE_IDLE: true;/' \
	    -e 's/^  READS: true;/  READS: false;/' \
	    -e 's/^  AGES: true;/  AGES: false;/' $< > $@

# without claims, which must fail
$(MODEL_OUT)/pipe_wp_noclaims.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	sed $(PIPE_WP_SED) -e 's/^  CLAIMS: true;/  CLAIMS: false;/' $< > $@

# with a mask write's wake sent at once, which must fail
$(MODEL_OUT)/pipe_wp_nolatewake.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	sed $(PIPE_WP_SED) -e 's/^  LATEWAKE: true;/  LATEWAKE: false;/' $< > $@

# one thread, so the trace is a shortest one
MODEL_FAIL_RUNS := msg_coarse_upgrade pipe_wp_noclaims pipe_wp_nolatewake

$(MODEL_FAIL_RUNS:%=$(MODEL_OUT)/%.c): $(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m
	rumur --threads 1 --output $@ $<

$(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m
	rumur --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error or counterexample
$(MODEL_OUT)/%.log: $(MODEL_OUT)/%.bin
	./$< > $@.tmp 2>&1 || { tail -n 80 $@.tmp; exit 1; }
	mv $@.tmp $@
	@echo "$*: $$(grep -A2 'State Space Explored' $@ | tail -n 1)"

# passes only when the verifier stops on the expected counterexample
$(MODEL_OUT)/msg_coarse_upgrade.log: $(MODEL_OUT)/msg_coarse_upgrade.bin
	! ./$< > $@.tmp 2>&1 || { tail -n 20 $@.tmp; echo "no counterexample"; exit 1; }
	grep -A2 'error trace for the error' $@.tmp | grep -q 'unexpected UPG_ACK' \
	  || { tail -n 80 $@.tmp; exit 1; }
	mv $@.tmp $@
	@echo "msg_coarse_upgrade: counterexample found, \
	$$(grep -A2 'State Space Explored' $@ | tail -n 1 | tr -d '\t')"

# these pass only when the verifier stops on the named invariant
$(MODEL_OUT)/pipe_wp_noclaims.log: MODEL_EXPECT := no pass takes a way owed to another
$(MODEL_OUT)/pipe_wp_nolatewake.log: MODEL_EXPECT := no pass parks on something that already happened

$(MODEL_OUT)/pipe_wp_noclaims.log $(MODEL_OUT)/pipe_wp_nolatewake.log: \
  $(MODEL_OUT)/%.log: $(MODEL_OUT)/%.bin
	! ./$< > $@.tmp 2>&1 || { tail -n 20 $@.tmp; echo "no counterexample"; exit 1; }
	grep -A2 'error trace for the error' $@.tmp \
	  | grep -q 'invariant "$(MODEL_EXPECT)" failed' \
	  || { tail -n 80 $@.tmp; exit 1; }
	mv $@.tmp $@
	@echo "$*: counterexample found, \
	$$(grep -A2 'State Space Explored' $@ | tail -n 1 | tr -d '\t')"

.SECONDARY: $(MODEL_RUNS:%=$(MODEL_OUT)/%.m) $(MODEL_RUNS:%=$(MODEL_OUT)/%.c) \
            $(MODEL_RUNS:%=$(MODEL_OUT)/%.bin)

# Murphi models of the message protocol and the home pipeline (outside CI)

MODEL_SRC := model
MODEL_OUT := $(or $(BUILD),build)/model
MODEL_CFLAGS := -O2 -mcx16
MODEL_RUNS := msg msg_one_line msg_stash pipe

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

$(MODEL_OUT)/pipe.m: $(MODEL_SRC)/pvh_pipe.m | $(MODEL_OUT)
	cp $< $@

$(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m
	rumur --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error or counterexample
$(MODEL_OUT)/%.log: $(MODEL_OUT)/%.bin
	./$< > $@.tmp 2>&1 || { tail -n 80 $@.tmp; exit 1; }
	mv $@.tmp $@
	@echo "$*: $$(grep -A2 'State Space Explored' $@ | tail -n 1)"

.SECONDARY: $(MODEL_RUNS:%=$(MODEL_OUT)/%.m) $(MODEL_RUNS:%=$(MODEL_OUT)/%.c) \
            $(MODEL_RUNS:%=$(MODEL_OUT)/%.bin)

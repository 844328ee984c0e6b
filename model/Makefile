# make -C model, from the top-level make model
BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
RUMUR_FLAGS ?= --pack-state off

# each protocol model is its constants followed by the shared protocol
MODELS := msg_level msg_level_reset msg_level_replay_home msg_level_replay_fwd compose_abstract \
          compose_abstract_reset compose_detail bank_pipe remote_fill remote_fill_progress

.PHONY: all clean
.SECONDARY:
all: $(addprefix $(BUILD)/,$(addsuffix .log,$(MODELS)))

$(BUILD):
	mkdir -p $@

$(BUILD)/msg_level_replay_home.m: msg_level.m protocol.m | $(BUILD)
	sed -e 's/REPLAY_BUDGET: 0;/REPLAY_BUDGET: 1;/' -e 's/REPLAY_FORWARDS: true;/REPLAY_FORWARDS: false;/' \
	    -e 's/CHECK_PROGRESS: true;/CHECK_PROGRESS: false;/' msg_level.m | cat - protocol.m > $@

$(BUILD)/msg_level_replay_fwd.m: msg_level.m protocol.m | $(BUILD)
	sed -e 's/REPLAY_BUDGET: 0;/REPLAY_BUDGET: 1;/' -e 's/REPLAY_TO_HOME: true;/REPLAY_TO_HOME: false;/' \
	    -e 's/CHECK_PROGRESS: true;/CHECK_PROGRESS: false;/' msg_level.m | cat - protocol.m > $@

$(BUILD)/msg_level_reset.m: msg_level.m protocol.m | $(BUILD)
	sed -e 's/RESET_BUDGET: 0;/RESET_BUDGET: 1;/' msg_level.m | cat - protocol.m > $@

$(BUILD)/compose_abstract_reset.m: compose_abstract.m protocol.m | $(BUILD)
	sed -e 's/RESET_BUDGET: 0;/RESET_BUDGET: 1;/' -e 's/CHECK_PROGRESS: true;/CHECK_PROGRESS: false;/' \
	    compose_abstract.m | cat - protocol.m > $@

$(BUILD)/%.m: %.m protocol.m | $(BUILD)
	cat $< protocol.m > $@

$(BUILD)/bank_pipe.m: bank_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/remote_fill.m: remote_fill.m | $(BUILD)
	cp $< $@

$(BUILD)/remote_fill_progress.m: remote_fill.m | $(BUILD)
	sed -e 's/CORE1_REQUESTS: 1;/CORE1_REQUESTS: 0;/' -e 's/CHECK_PROGRESS: false;/CHECK_PROGRESS: true;/' \
	    -e '/^-- cases the model must reach/,$$d' $< > $@

# the request budget ends every run in an idle state, which the deadlock check would report
$(BUILD)/remote_fill.c $(BUILD)/remote_fill_progress.c: override RUMUR_FLAGS += --deadlock-detection off

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# the checker exits non-zero when it finds an error, which fails the target
$(BUILD)/%.log: $(BUILD)/%
	@echo "checking $*"
	@start=$$(date +%s); $< > $@.tmp 2>&1; status=$$?; \
	  echo "run time $$(( $$(date +%s) - start )) s" >> $@.tmp; \
	  grep -v "states explored in\|liveness constraints proved" $@.tmp | tail -7; \
	  if [ $$status -ne 0 ]; then echo "$* failed, trace in $@.tmp"; exit 1; fi; mv $@.tmp $@

clean:
	rm -rf $(BUILD)

RUMUR ?= rumur
CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
BUILD ?= ../build/model

MSG_SWITCHES := STRICT_POISON
PIPE_SWITCHES := WAIT_FROM_LOOKUP_Q WAIT_SKIPS_RD_EVENT PRED_SKIPS_WR_EVENT \
                 FREE_SEES_LOOKUP EXPORT_FROM_NEXT S1B_SKIPS_OWN_PICK
VARIANTS := $(MSG_SWITCHES:%=msg_%) $(PIPE_SWITCHES:%=pipe_%)

.PHONY: model counterexamples clean
.SECONDARY:

# MODELS THAT MUST PASS
model: $(BUILD)/qdc_order_msg.log $(BUILD)/qdc_order_msg_two.log $(BUILD)/qdc_order_pipe.log \
       $(BUILD)/qdc_order_pipe_ue.log

# two lines at two reads, two writes and two entries
$(BUILD)/qdc_order_msg_two.m: qdc_order_msg.m | $(BUILD)
	sed -e 's/^  NUM_LINE: 1;/  NUM_LINE: 2;/' -e 's/^  NUM_READ: 3;/  NUM_READ: 2;/' \
	    -e 's/^  NUM_WRITE: 3;/  NUM_WRITE: 2;/' -e 's/^  NUM_ENTRY: 3;/  NUM_ENTRY: 2;/' \
	    -e 's/^  NUM_SUBSET: 64;/  NUM_SUBSET: 16;/' $< > $@
	grep -q '^  NUM_SUBSET: 16;' $@

$(BUILD)/qdc_order_msg_two.c: $(BUILD)/qdc_order_msg_two.m
	$(RUMUR) --deadlock-detection stuck --output $@ $<

# uncorrectable fills in the cycle model, at two writes
$(BUILD)/qdc_order_pipe_ue.m: qdc_order_pipe.m | $(BUILD)
	sed -e 's/^  NUM_WRITE: 3;/  NUM_WRITE: 2;/' -e 's/^  NUM_SUBSET: 64;/  NUM_SUBSET: 16;/' \
	    -e 's/^  MAX_INJECTED_UE: 0;/  MAX_INJECTED_UE: 1;/' $< > $@
	grep -q '^  MAX_INJECTED_UE: 1;' $@

$(BUILD)/qdc_order_pipe_ue.c: $(BUILD)/qdc_order_pipe_ue.m
	$(RUMUR) --deadlock-detection stuttering --output $@ $<

$(BUILD)/qdc_order_%.log: $(BUILD)/qdc_order_%.bin
	$< > $@.tmp 2>&1 || { tail -n 40 $@.tmp; exit 1; }
	mv $@.tmp $@
	grep 'states,' $@

# EACH SAFEGUARD SWITCHED OFF MUST GIVE A COUNTEREXAMPLE
counterexamples: $(VARIANTS:%=$(BUILD)/%.log)

$(BUILD)/msg_%.m: qdc_order_msg.m | $(BUILD)
	sed 's/^  $*: false;/  $*: true;/' $< > $@
	grep -q '^  $*: true;' $@

$(BUILD)/pipe_%.m: qdc_order_pipe.m | $(BUILD)
	sed 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(VARIANTS:%=$(BUILD)/%.log): $(BUILD)/%.log: $(BUILD)/%.bin
	! $< > $@.tmp 2>&1
	mv $@.tmp $@
	grep -A2 'error trace for' $@ | tail -n 1

# BUILD THE VERIFIERS
# The message model has no cycle but its final state, so a state without an enabled
# rule is a deadlock. The cycle model idles, so it also catches states that only stutter.
$(BUILD)/qdc_order_msg.c $(MSG_SWITCHES:%=$(BUILD)/msg_%.c): DEADLOCK := stuck
$(BUILD)/qdc_order_pipe.c $(PIPE_SWITCHES:%=$(BUILD)/pipe_%.c): DEADLOCK := stuttering

$(BUILD)/qdc_order_%.c: qdc_order_%.m | $(BUILD)
	$(RUMUR) --deadlock-detection $(DEADLOCK) --output $@ $<

$(VARIANTS:%=$(BUILD)/%.c): $(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection $(DEADLOCK) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

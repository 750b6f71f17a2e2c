# generate, compile and run the rumur models; any error, violated property or deadlock fails the target
MODEL_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(MODEL_DIR)/../build/model)
THREADS ?= 4
RUMUR ?= rumur
CC ?= cc
RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection stuttering
CFLAGS_MODEL := -O2 -mcx16

RUNS := link_h link_d pipeline_two_ways pipeline_one_way pipeline_flip

.PHONY: all clean $(RUNS)
.SECONDARY:

all: $(RUNS)

$(BUILD):
	mkdir -p $@

$(BUILD)/link_h.m: $(MODEL_DIR)link.m | $(BUILD)
	sed 's/^  DEVICE_MEMORY: .*;/  DEVICE_MEMORY: false;/' $< > $@

$(BUILD)/link_d.m: $(MODEL_DIR)link.m | $(BUILD)
	sed 's/^  DEVICE_MEMORY: .*;/  DEVICE_MEMORY: true;/; s/^  SLOTS: .*;/  SLOTS: 1;/' $< > $@

$(BUILD)/pipeline_two_ways.m: $(MODEL_DIR)pipeline.m | $(BUILD)
	sed 's/^  WAYS: .*;/  WAYS: 2;/' $< > $@

$(BUILD)/pipeline_one_way.m: $(MODEL_DIR)pipeline.m | $(BUILD)
	sed 's/^  WAYS: .*;/  WAYS: 1;/' $< > $@

$(BUILD)/pipeline_flip.m: $(MODEL_DIR)pipeline.m | $(BUILD)
	sed 's/^  WAYS: .*;/  WAYS: 1;/; s/^  MSHRS: .*;/  MSHRS: 1;/; s/^  FLIPS: .*;/  FLIPS: true;/' $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS_MODEL) -o $@ $< -lpthread

# the verifier exits nonzero on an error; the grep also fails a run that did not report success
$(RUNS): %: $(BUILD)/%.bin
	$(BUILD)/$*.bin > $(BUILD)/$*.log 2>&1; status=$$?; tail -n 4 $(BUILD)/$*.log; \
	  test $$status -eq 0 && grep -q 'No error found' $(BUILD)/$*.log

clean:
	rm -rf $(BUILD)

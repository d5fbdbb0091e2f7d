BUILD ?= ../build/model
MODELS := replay pipeline
RUMUR_FLAGS := --deadlock-detection stuttering
CFLAGS := -O2 -mcx16

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS): %: %.m
	@mkdir -p $(BUILD)
	rumur $(RUMUR_FLAGS) --output $(BUILD)/$*.c $<
	cc $(CFLAGS) -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout 300 $(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	  tail -n 12 $(BUILD)/$*.log; \
	  grep -q "No error found" $(BUILD)/$*.log && [ $$status -eq 0 ]

MODELS := $(basename $(wildcard *.m))
BUILD := ../../build/murphi
CC ?= cc
TIME_LIMIT := 300

.PHONY: all
all: $(addprefix run-,$(MODELS))

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

run-%: $(BUILD)/%
	timeout $(TIME_LIMIT) $< 

BUILD ?= build
RESULTS ?= $(BUILD)/results
SBY ?= sby
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_TIME_LIMIT ?= 300

.PHONY: formal formal-clean

# every proof leaves one verdict line, and the target fails unless every verdict is PASS
formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .verdict,$(FORMAL_PROOFS)))
	@mkdir -p $(RESULTS)
	@cat $^ > $(RESULTS)/formal.txt
	@cat $(RESULTS)/formal.txt
	@! grep -qv '^PASS ' $(RESULTS)/formal.txt

# sby takes its file paths from the current directory, so it runs from dv/formal
$(FORMAL_BUILD)/%.verdict: $(FORMAL_DIR)/%.sby formal-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	@cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIME_LIMIT) $(SBY) -f -d $(FORMAL_BUILD)/$* $*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; \
	  status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	  failed=$$(grep -o 'failed assertion .*' $(FORMAL_BUILD)/$*/logfile.txt 2>/dev/null | head -n 1); \
	  if [ $$rc -eq 124 ]; then echo "FAIL formal_$*: no verdict within $(FORMAL_TIME_LIMIT) s" > $@; \
	  elif [ "$$status" = PASS ]; then echo "PASS formal_$*" > $@; \
	  elif [ "$$status" = FAIL ]; then echo "FAIL formal_$*: $${failed:-assertion failed}" > $@; \
	  elif [ "$$status" = UNKNOWN ]; then echo "FAIL formal_$*: undecided" > $@; \
	  else echo "FAIL formal_$*: did not run, see $(FORMAL_BUILD)/$*.log" > $@; fi
	@cat $@

formal-clean:
	rm -rf $(FORMAL_BUILD) $(RESULTS)/formal.txt

.PHONY: formal-force
formal-force:

# the same properties as concurrent assertions, bound into the unit testbenches and run in the simulator
SIM_VERILATE ?= verilator
FORMAL_SIM_UNITS := wr_tracker flush
FORMAL_SIM_SEED ?= 1
JOBS ?= 4

.PHONY: formal-sim

formal-sim: $(addprefix $(FORMAL_BUILD)/sim_,$(addsuffix .verdict,$(FORMAL_SIM_UNITS)))
	@mkdir -p $(RESULTS)
	@cat $^ > $(RESULTS)/formal_sim.txt
	@! grep -qv '^PASS ' $(RESULTS)/formal_sim.txt

$(FORMAL_BUILD)/sim_%.verdict: formal-force
	@mkdir -p $(FORMAL_BUILD)/sim_$*
	@rm -f $@
	@$(SIM_VERILATE) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -F rtl/gdv.f -F dv/checkers/checkers.f -F dv/unit/$*/files.f -I$(FORMAL_DIR) \
	  $(FORMAL_DIR)/gdv_$*_prop.sv --top-module tb_gdv_$* -j $(JOBS) -Mdir $(FORMAL_BUILD)/sim_$* -o tb \
	  > $(FORMAL_BUILD)/sim_$*/build.log 2>&1 \
	  || echo "FAIL formal_sim_$*: build, see $(FORMAL_BUILD)/sim_$*/build.log" > $@
	@[ -f $@ ] || { timeout 300 $(FORMAL_BUILD)/sim_$*/tb +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SIM_SEED) \
	  +seed=$(FORMAL_SIM_SEED) > $(FORMAL_BUILD)/sim_$*/run.log 2>&1 \
	  && grep '^TEST' $(FORMAL_BUILD)/sim_$*/run.log | tail -n 1 | grep -q '^TEST PASSED' \
	  && echo "PASS formal_sim_$*" > $@ \
	  || echo "FAIL formal_sim_$*: $$(grep -E 'Assertion failed|^TEST' $(FORMAL_BUILD)/sim_$*/run.log | head -n 1)" > $@; }
	@cat $@

BUILD ?= build
RESULTS ?= $(BUILD)/results
SBY ?= sby
SIM_VERILATE ?= verilator
JOBS ?= 4
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_SIM_UNITS := wr_tracker flush drain mirror_join mirror_hazard
FORMAL_TOP_TESTS := $(sort $(filter drain_%,$(shell sed 's/\#.*//' dv/tests/cases/regression.list)))
FORMAL_SIM_SEED ?= 1
FORMAL_TIME_LIMIT ?= 420
FORMAL_JOBS ?= $(JOBS)
FORMAL_SIM_VERDICTS := $(addprefix $(FORMAL_BUILD)/sim_,$(addsuffix .verdict,$(FORMAL_SIM_UNITS) top))
FORMAL_VERDICTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .verdict,$(FORMAL_PROOFS))) $(FORMAL_SIM_VERDICTS)

.PHONY: formal formal-run formal-sim formal-clean formal-force

# the proofs and their concurrent twins run side by side, and the target fails unless every verdict is PASS
formal:
	@mkdir -p $(RESULTS) $(FORMAL_BUILD)
	@rm -f $(FORMAL_VERDICTS)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) formal-run BUILD=$(BUILD) > /dev/null || true
	@for verdict in $(FORMAL_VERDICTS); do \
	  if [ -s $$verdict ]; then cat $$verdict; \
	  else echo "FAIL formal_$$(basename $$verdict .verdict): no verdict"; fi; \
	done > $(RESULTS)/formal.txt
	@cat $(RESULTS)/formal.txt
	@! grep -qv '^PASS ' $(RESULTS)/formal.txt

# the top-level proof, the tracker proofs, the mirroring completion proofs and the tracker testbench take longest,
# so they start first
formal-run: $(filter %/top_quiesce.verdict %/wr_tracker_epochs.verdict %/wr_tracker_idle.verdict \
                     %/wr_tracker_reads.verdict %/mirror_join_order.verdict %/mirror_join_answer.verdict \
                     %/sim_wr_tracker.verdict,$(FORMAL_VERDICTS)) \
            $(FORMAL_VERDICTS)

# sby takes its file paths from the current directory, so it runs from dv/formal. the kind of proof and its
# depth come from the sby file, and the log must confirm them
$(FORMAL_BUILD)/%.verdict: $(FORMAL_DIR)/%.sby formal-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	@cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIME_LIMIT) $(SBY) -f -d $(FORMAL_BUILD)/$* $*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; \
	  log=$(FORMAL_BUILD)/$*/logfile.txt; \
	  status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log 2>/dev/null | tail -n 1); \
	  kind=$$(awk -f proof_kind.awk $*.sby $$log 2>/dev/null); confirmed=$$?; \
	  failed=$$(grep -o 'failed assertion .*' $$log 2>/dev/null | head -n 1); \
	  trace=$$(grep -o 'counterexample trace.*' $$log 2>/dev/null | head -n 1); \
	  if [ $$rc -eq 124 ]; then echo "FAIL formal_$*: $$kind, no verdict within $(FORMAL_TIME_LIMIT) s"; \
	  elif [ "$$status" = PASS ] && [ $$confirmed -eq 0 ]; then echo "PASS formal_$*: $$kind, $$seconds s"; \
	  elif [ "$$status" = PASS ]; then echo "FAIL formal_$*: $$kind, not confirmed by $$log"; \
	  elif [ "$$status" = FAIL ]; then echo "FAIL formal_$*: $$kind, $${failed:-assertion failed} $$trace"; \
	  elif [ "$$status" = UNKNOWN ]; then echo "FAIL formal_$*: $$kind, undecided $$trace"; \
	  else echo "FAIL formal_$*: did not run, see $(FORMAL_BUILD)/$*.log"; fi > $@
	@cat $@

formal-clean:
	rm -rf $(FORMAL_BUILD) $(RESULTS)/formal.txt

formal-force:

# the same properties as concurrent assertions, bound into the unit testbenches and the top-level testbench and
# run in the simulator
formal-sim: $(FORMAL_SIM_VERDICTS)
	@mkdir -p $(RESULTS)
	@cat $^ > $(RESULTS)/formal_sim.txt
	@cat $(RESULTS)/formal_sim.txt
	@! grep -qv '^PASS ' $(RESULTS)/formal_sim.txt

$(FORMAL_BUILD)/sim_%.verdict: formal-force
	@mkdir -p $(FORMAL_BUILD)/sim_$*
	@rm -f $@
	@start=$$(date +%s); \
	if ! $(SIM_VERILATE) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -F rtl/gdv.f -F dv/checkers/checkers.f -F dv/unit/$*/files.f -I$(FORMAL_DIR) \
	  $(FORMAL_DIR)/gdv_$*_prop.sv --top-module tb_gdv_$* -j $(JOBS) -Mdir $(FORMAL_BUILD)/sim_$* -o tb \
	  > $(FORMAL_BUILD)/sim_$*/build.log 2>&1; then \
	  echo "FAIL formal_sim_$*: build, see $(FORMAL_BUILD)/sim_$*/build.log"; \
	elif timeout 300 $(FORMAL_BUILD)/sim_$*/tb +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SIM_SEED) \
	  +seed=$(FORMAL_SIM_SEED) > $(FORMAL_BUILD)/sim_$*/run.log 2>&1 \
	  && grep '^TEST' $(FORMAL_BUILD)/sim_$*/run.log | tail -n 1 | grep -q '^TEST PASSED'; then \
	  echo "PASS formal_sim_$*: seed $(FORMAL_SIM_SEED), $$(( $$(date +%s) - start )) s"; \
	else \
	  reason=$$(grep -E 'Assertion failed|^TEST' $(FORMAL_BUILD)/sim_$*/run.log | head -n 1); \
	  echo "FAIL formal_sim_$*: $${reason:-no result, see $(FORMAL_BUILD)/sim_$*/run.log}"; \
	fi > $@
	@cat $@

# the top-level checker list binds gdv_top_prop, so the top-level testbench runs it in every test. Here it runs the
# drain tests, every one of which must pass, four at a time because they are the longest step of the target.
$(TOP_OBJ)/Vgdv_tb_top.mk: $(FORMAL_DIR)/gdv_top_prop.sv $(FORMAL_DIR)/gdv_prop_defs.svh

$(FORMAL_BUILD)/sim_top.verdict: formal-force
	@mkdir -p $(FORMAL_BUILD)/sim_top
	@rm -f $@
	@start=$$(date +%s); \
	if [ -z "$(FORMAL_TOP_TESTS)" ]; then \
	  echo "FAIL formal_sim_top: no drain test in dv/tests/cases/regression.list"; \
	elif ! $(MAKE) --no-print-directory top-build > $(FORMAL_BUILD)/sim_top/build.log 2>&1; then \
	  echo "FAIL formal_sim_top: build, see $(FORMAL_BUILD)/sim_top/build.log"; \
	elif python3 dv/tb/run_tests.py --binary $(TOP_BIN) --cases dv/tests/cases/regression.list --jobs 4 \
	  --log-dir $(FORMAL_BUILD)/sim_top/logs --only $(FORMAL_TOP_TESTS) > $(FORMAL_BUILD)/sim_top/run.log 2>&1; then \
	  echo "PASS formal_sim_top: $$(tail -n 1 $(FORMAL_BUILD)/sim_top/run.log), $$(( $$(date +%s) - start )) s"; \
	else \
	  reason=$$(grep -E '^FAIL' $(FORMAL_BUILD)/sim_top/run.log | head -n 1); \
	  echo "FAIL formal_sim_top: $${reason:-no result, see $(FORMAL_BUILD)/sim_top/run.log}"; \
	fi > $@
	@cat $@

include tools/tools.mk
include tools/synth.mk
include tools/equiv.mk
include tools/gate.mk
include tools/pnr.mk

RTL_LIST := rtl/gdv.f
CHECKER_LIST := dv/checkers/checkers.f
BUILD := build
RESULTS := $(BUILD)/results
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)

UNIT_TESTS := wr_tracker flush mem_sched ram_map mirror_hazard mirror_join mirror_regs mirror
UNIT_SEEDS := 1 2 3

# units whose mutant rows run in make mutants
MUTANT_UNITS ?= ingress tracker flush sched route regs outbound drain mirror

# the sequencer and the mirroring engine, each alone, leave most parameters of the bridge package unused
DRAIN_LINT_WAIVERS := -Wno-UNUSEDPARAM
MIRROR_LINT_WAIVERS := -Wno-UNUSEDPARAM

.PHONY: all lint elab test unit-test model-test top-test model synth coverage clean

all: lint elab test

# lint: the bridge, the drain sequencer and the mirroring engine, each at full size and at the small size used by
# the proofs, and the rtl formatting
lint:
	$(VERILATOR) --lint-only -Wall -F $(RTL_LIST) --top-module gdv_top
	$(VERILATOR) --lint-only -Wall -DGDV_SMALL -F $(RTL_LIST) --top-module gdv_top
	$(SLANG) -q -F $(RTL_LIST) --top gdv_top
	$(SLANG) -q -DGDV_SMALL -F $(RTL_LIST) --top gdv_top
	$(VERILATOR) --lint-only -Wall $(DRAIN_LINT_WAIVERS) -F rtl/common.f -F rtl/drain.f --top-module gdv_drain
	$(VERILATOR) --lint-only -Wall $(DRAIN_LINT_WAIVERS) -DGDV_SMALL -F rtl/common.f -F rtl/drain.f --top-module gdv_drain
	$(SLANG) -q -F rtl/common.f -F rtl/drain.f --top gdv_drain
	$(SLANG) -q -DGDV_SMALL -F rtl/common.f -F rtl/drain.f --top gdv_drain
	$(VERILATOR) --lint-only -Wall $(MIRROR_LINT_WAIVERS) -F rtl/common.f -F rtl/mirror.f --top-module gdv_mirror
	$(VERILATOR) --lint-only -Wall $(MIRROR_LINT_WAIVERS) -DGDV_SMALL -F rtl/common.f -F rtl/mirror.f --top-module gdv_mirror
	$(SLANG) -q -F rtl/common.f -F rtl/mirror.f --top gdv_mirror
	$(SLANG) -q -DGDV_SMALL -F rtl/common.f -F rtl/mirror.f --top gdv_mirror
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; for file in rtl/*.sv rtl/asap7/*.sv; do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format.flags --verify $$file > /dev/null 2>&1 \
	    || { echo "lint: $$file is not formatted"; status=1; }; \
	done; exit $$status

# elab: the bridge, the drain sequencer and the mirroring engine, each as its own top
elab:
	$(call ELAB_CMD,gdv_top)
	$(call ELAB_CMD,gdv_drain)
	$(call ELAB_CMD,gdv_mirror)

# unit testbenches, then the top-level suite; every test leaves one line in $(RESULTS)
test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory unit-test model-test top-test RESULTS=$(abspath $(RESULTS)); status=$$?; \
	  cat $(RESULTS)/*.txt 2>/dev/null | awk -f dv/summary.awk; \
	  summary=$$?; [ $$status -eq 0 ] && [ $$summary -eq 0 ]

unit-test: $(addprefix $(RESULTS)/unit_,$(addsuffix .txt,$(UNIT_TESTS)))

$(RESULTS)/unit_%.txt:
	@mkdir -p $(RESULTS) $(BUILD)/unit/$*
	@$(SIM_VERILATE) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -F $(RTL_LIST) -F $(CHECKER_LIST) -F dv/unit/$*/files.f --top-module tb_gdv_$* \
	  -j $(JOBS) -Mdir $(BUILD)/unit/$* -o tb > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { echo "FAIL unit_$* build: see $(BUILD)/unit/$*/build.log" > $@; exit 0; }
	@for seed in $(UNIT_SEEDS); do \
	  if timeout 300 $(BUILD)/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $(BUILD)/unit/$*/seed$$seed.log 2>&1 && grep '^TEST' $(BUILD)/unit/$*/seed$$seed.log | tail -n 1 | grep -q '^TEST PASSED'; \
	  then echo "PASS unit_$* seed=$$seed"; \
	  else echo "FAIL unit_$* seed=$$seed: $$(grep -E '^TEST|Error|Assert' $(BUILD)/unit/$*/seed$$seed.log | tail -n 1)"; fi; \
	done > $@
	@cat $@

# reference model against hand-worked cases
model-test:
	@mkdir -p $(RESULTS)
	@if $(MAKE) --no-print-directory -C dv/model selftest BUILD=$(abspath $(BUILD)/model) > $(BUILD)/model_selftest.log 2>&1; \
	then echo "PASS model_selftest"; else echo "FAIL model_selftest: see $(BUILD)/model_selftest.log"; fi > $(RESULTS)/model.txt
	@cat $(RESULTS)/model.txt

TOP_VERILATE = $(SIM_VERILATE)
-include dv/dv.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/coverage.mk

model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)

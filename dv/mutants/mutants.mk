ifndef MUTANT_RULES
MUTANT_RULES := 1

# units whose rows run in make mutants
MUTANT_UNITS ?=

MUTANT_TABLE ?= dv/mutants/mutants.rst
MUTANT_TIMEOUT ?= 900
MUTANT_WORK := $(BUILD)/mutants
MUTANT_RUN = python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) --timeout $(MUTANT_TIMEOUT) \
  --jobs $(JOBS)
MUTANT_IDS = $(shell python3 dv/mutants/run.py --table $(MUTANT_TABLE) list $(MUTANT_UNITS))
MUTANT_RESULTS = $(addprefix $(RESULTS)/mutant_,$(addsuffix .txt,$(MUTANT_IDS)))

# the rules are read again by the nested make even when the Makefile does not include them
MUTANT_MAKE := $(MAKE) --no-print-directory -f Makefile -f dv/mutants/mutants.mk

.PHONY: mutants mutant-results mutant-record mutant-unit-build

mutants:
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/mutant_*.txt
	@rm -rf $(MUTANT_WORK)/baseline
	@if [ -z "$(strip $(MUTANT_IDS))" ]; then echo "no mutant of an enabled unit"; exit 0; fi; \
	  $(MUTANT_MAKE) mutant-results MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_TABLE="$(MUTANT_TABLE)"; status=$$?; \
	  cat $(RESULTS)/mutant_*.txt 2>/dev/null | awk -f dv/summary.awk; \
	  summary=$$?; [ $$status -eq 0 ] && [ $$summary -eq 0 ]

mutant-results: $(MUTANT_RESULTS)

$(MUTANT_WORK)/baseline/done:
	@mkdir -p $(MUTANT_WORK)/baseline
	@$(MUTANT_RUN) baseline $(MUTANT_UNITS)
	@touch $@

$(RESULTS)/mutant_%.txt: $(MUTANT_WORK)/baseline/done
	@mkdir -p $(RESULTS)
	@$(MUTANT_RUN) run $* > $@ 2> $(MUTANT_WORK)/$*.err \
	  || echo "FAIL mutant_$*: run script failed, see $(MUTANT_WORK)/$*.err" > $@
	@cat $@

# verdicts into the table, after a run
mutant-record:
	$(MUTANT_RUN) record

# the unit testbench build of the unit-test rule, without its runs
mutant-unit-build:
	@mkdir -p $(BUILD)/unit/$(MUTANT_TB)
	$(SIM_VERILATE) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -F $(RTL_LIST) -F $(CHECKER_LIST) -F dv/unit/$(MUTANT_TB)/files.f --top-module tb_gdv_$(MUTANT_TB) \
	  -j $(JOBS) -Mdir $(BUILD)/unit/$(MUTANT_TB) -o tb

endif

# survivors proved equivalent: the mutated copy is made from the table's own text
MUTANT_EQUIV_DIR := $(BUILD)/mutants/equiv

.PHONY: mutant-equiv
mutant-equiv:
	rm -rf $(MUTANT_EQUIV_DIR) && mkdir -p $(MUTANT_EQUIV_DIR)
	cp rtl/gdv_pkg.sv rtl/gdv_rr_arb.sv rtl/gdv_drr.sv dv/mutants/equiv/mutant_33.eqy $(MUTANT_EQUIV_DIR)/
	sed 's/(deficit_sum\[h\] > deficit_limit_q\[h\])/(deficit_sum[h] >= deficit_limit_q[h])/' rtl/gdv_drr.sv \
	  > $(MUTANT_EQUIV_DIR)/gdv_drr_mutant.sv
	! cmp -s rtl/gdv_drr.sv $(MUTANT_EQUIV_DIR)/gdv_drr_mutant.sv
	cd $(MUTANT_EQUIV_DIR) && TMPDIR=/tmp eqy -f mutant_33.eqy

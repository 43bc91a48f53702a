ifndef MUTANT_RULES
MUTANT_RULES := 1

# units whose rows run in make mutants
MUTANT_UNITS ?=

MUTANT_TABLE ?= dv/mutants/mutants.rst
MUTANT_TIMEOUT ?= 300
MUTANT_WORK := $(BUILD)/mutants

# rows run side by side, each building with a few jobs; the baseline builds with all of them
MUTANT_PARALLEL ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 2

# every copy compiles the same harness, so the objects come from one compiler cache
MUTANT_CACHE := $(MUTANT_WORK)/ccache
MUTANT_RUN = python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) --timeout $(MUTANT_TIMEOUT) \
  --cache $(MUTANT_CACHE)
MUTANT_IDS = $(shell python3 dv/mutants/run.py --table $(MUTANT_TABLE) list $(MUTANT_UNITS))
MUTANT_RESULTS = $(addprefix $(RESULTS)/mutant_,$(addsuffix .txt,$(MUTANT_IDS)))

# the rules are read again by the nested make even when the Makefile does not include them
MUTANT_MAKE := $(MAKE) --no-print-directory -f Makefile -f dv/mutants/mutants.mk

.PHONY: mutants mutant-results mutant-record mutant-unit-build

mutants:
	@command -v ccache > /dev/null || { echo "mutants: ccache not found (Debian package ccache)"; exit 1; }
	@mkdir -p $(RESULTS) $(MUTANT_CACHE)
	@rm -f $(RESULTS)/mutant_*.txt $(MUTANT_WORK)/*/verdict.txt
	@rm -rf $(MUTANT_WORK)/baseline
	@CCACHE_DIR=$(abspath $(MUTANT_CACHE)) ccache --zero-stats > /dev/null
	@if [ -z "$(strip $(MUTANT_IDS))" ]; then echo "no mutant of an enabled unit"; exit 0; fi; \
	  $(MUTANT_MAKE) -j $(MUTANT_PARALLEL) mutant-results MUTANT_UNITS="$(MUTANT_UNITS)" \
	    MUTANT_TABLE="$(MUTANT_TABLE)"; status=$$?; \
	  CCACHE_DIR=$(abspath $(MUTANT_CACHE)) ccache --print-stats \
	    | awk '/^(direct|preprocessed)_cache_hit/ { hit += $$2 } /^cache_miss/ { miss += $$2 } \
	      END { printf "compiler cache: %d hits, %d misses\n", hit, miss }'; \
	  cat $(RESULTS)/mutant_*.txt 2>/dev/null | awk -f dv/summary.awk; \
	  summary=$$?; [ $$status -eq 0 ] && [ $$summary -eq 0 ]

mutant-results: $(MUTANT_RESULTS)

$(MUTANT_WORK)/baseline/done:
	@mkdir -p $(MUTANT_WORK)/baseline
	@$(MUTANT_RUN) --jobs $(JOBS) baseline $(MUTANT_UNITS)
	@touch $@

$(RESULTS)/mutant_%.txt: $(MUTANT_WORK)/baseline/done
	@mkdir -p $(RESULTS)
	@$(MUTANT_RUN) --jobs $(MUTANT_BUILD_JOBS) run $* > $@ 2> $(MUTANT_WORK)/$*.err \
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

# survivors proved equivalent, each by its own eqy file over the files that it names
MUTANT_EQUIV_IDS := 02 30 45 51
MUTANT_EQUIV_FILES_02 := rtl/gdv_pkg.sv rtl/gdv_ingress_pkg.sv rtl/gdv_ingress_lookup.sv
MUTANT_EQUIV_FILES_30 := rtl/gdv_pkg.sv rtl/gdv_fifo.sv rtl/gdv_outbound_pkg.sv rtl/gdv_outbound_port.sv
MUTANT_EQUIV_FILES_45 := rtl/gdv_pkg.sv rtl/gdv_reset_sync.sv rtl/gdv_apb_access.sv $(addprefix rtl/,$(filter %.sv,$(shell cat rtl/drain.f)))
MUTANT_EQUIV_FILES_51 := rtl/gdv_pkg.sv rtl/gdv_rr_arb.sv $(addprefix rtl/,gdv_mirror_pkg.sv gdv_mirror_ring.sv gdv_mirror_join.sv)
MUTANT_EQUIV_DIR := $(BUILD)/mutants/equiv

.PHONY: mutant-equiv
mutant-equiv: $(addprefix mutant-equiv-,$(MUTANT_EQUIV_IDS))

# the mutated file is made from the table's own text
mutant-equiv-%:
	rm -rf $(MUTANT_EQUIV_DIR)/$* && mkdir -p $(MUTANT_EQUIV_DIR)/$*
	cp $(MUTANT_EQUIV_FILES_$*) dv/mutants/equiv/mutant_$*.eqy $(MUTANT_EQUIV_DIR)/$*/
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) apply $* $(MUTANT_EQUIV_DIR)/$*
	cd $(MUTANT_EQUIV_DIR)/$* && TMPDIR=/tmp eqy -j $(JOBS) -f mutant_$*.eqy > eqy.log 2>&1 \
	  || { tail -n 20 $(MUTANT_EQUIV_DIR)/$*/eqy.log; echo "FAIL mutant_$*: not proved equivalent"; exit 1; }
	@echo "PASS mutant_$*: proved equivalent"

endif

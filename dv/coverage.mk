COV_BUILD := $(BUILD)/coverage
COV_DATA := $(COV_BUILD)/data
COV_NICE := nice -n 10

# Split the generated functions to avoid one coverage setup function with every point in it, which the C++
# compiler takes many minutes over even at -O0.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 1000 dv/coverage.vlt

.PHONY: coverage coverage-top coverage-unit coverage-report

# The top-level build and tests take the longest, so they keep their own job counts and the unit builds and
# seeds run beside them at a lower priority.
coverage:
	@rm -rf $(COV_DATA) $(COV_BUILD)/results $(RESULTS)/coverage.txt
	@mkdir -p $(COV_DATA) $(COV_BUILD)/results $(RESULTS)
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j $(JOBS) coverage-top coverage-unit; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report COV_STEPS=$$status; report=$$?; \
	  echo "coverage run time: $$(( $$(date +%s) - start )) s"; \
	  [ -s $(RESULTS)/coverage.txt ] || echo "FAIL coverage: no report, see $(COV_BUILD)" > $(RESULTS)/coverage.txt; \
	  cat $(RESULTS)/coverage.txt; [ $$status -eq 0 ] && [ $$report -eq 0 ]

# top-level harness, with the sources and options of the regression build
$(COV_BUILD)/top/Vgdv_tb_top: $(TOP_RTL) $(TB_SOURCES) $(MODEL_SOURCES) $(TB_HEADERS) dv/coverage.vlt \
  dv/coverage_dump.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(COV_FLAGS) -DGDV_COVERAGE_DATA=\"$(abspath $(COV_DATA))\" dv/coverage_dump.sv \
	  -Mdir $(@D) -o Vgdv_tb_top $(abspath $(TB_SOURCES) $(MODEL_SOURCES)) > $(COV_BUILD)/top_build.log 2>&1
	$(MAKE) -C $(@D) -f Vgdv_tb_top.mk -j $(TOP_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 Vgdv_tb_top \
	  >> $(COV_BUILD)/top_build.log 2>&1

coverage-top: $(COV_BUILD)/top/Vgdv_tb_top
	python3 dv/tb/run_tests.py --binary $< --cases dv/tests/cases/regression.list \
	  --known dv/tests/known_issues.txt --jobs $(TOP_JOBS) --timeout 600 --log-dir $(COV_BUILD)/logs \
	  --results $(COV_BUILD)/results/top.txt > $(COV_BUILD)/top_run.log 2>&1; \
	  status=$$?; tail -n 1 $(COV_BUILD)/top_run.log; exit $$status

# unit testbenches, with the seeds and pass rule of make test, the seeds of a unit at once
coverage-unit: $(addprefix $(COV_BUILD)/results/unit_,$(addsuffix .txt,$(UNIT_TESTS)))
	@! grep -h '^FAIL' $^

# The seeds take seconds, so the unit models are compiled without optimization, which takes a quarter of the time.
$(COV_BUILD)/results/unit_%.txt:
	@mkdir -p $(COV_BUILD)/unit/$*
	@rm -f $(COV_BUILD)/unit/$*/tb $(COV_BUILD)/unit/$*/seed*.result
	@$(COV_NICE) $(VERILATOR) --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  $(COV_FLAGS) -F $(RTL_LIST) -F $(CHECKER_LIST) -F dv/unit/$*/files.f --top-module tb_gdv_$* \
	  -Mdir $(COV_BUILD)/unit/$* -o tb > $(COV_BUILD)/unit/$*/build.log 2>&1 \
	  && $(COV_NICE) $(MAKE) -C $(COV_BUILD)/unit/$* -f Vtb_gdv_$*.mk OPT_FAST=-O0 OPT_SLOW=-O0 tb \
	  >> $(COV_BUILD)/unit/$*/build.log 2>&1 \
	  || { echo "FAIL unit_$* build: see $(COV_BUILD)/unit/$*/build.log" > $@; exit 0; }
	@for seed in $(UNIT_SEEDS); do \
	  log=$(COV_BUILD)/unit/$*/seed$$seed.log; \
	  { if timeout 600 $(COV_NICE) $(COV_BUILD)/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      +verilator+coverage+file+$(COV_DATA)/unit_$*_$$seed.dat > $$log 2>&1 \
	      && grep '^TEST' $$log | tail -n 1 | grep -q '^TEST PASSED'; \
	    then echo "PASS unit_$* seed=$$seed"; \
	    else echo "FAIL unit_$* seed=$$seed: $$(grep -E '^TEST|Error|Assert' $$log | tail -n 1)"; \
	    fi > $(COV_BUILD)/unit/$*/seed$$seed.result; } & \
	done; wait
	@for seed in $(UNIT_SEEDS); do cat $(COV_BUILD)/unit/$*/seed$$seed.result 2>/dev/null \
	  || echo "FAIL unit_$* seed=$$seed: no result"; done > $@
	@cat $@

# merged points, annotated sources, and the figures of rtl/ with the waivers applied
coverage-report:
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	@rm -rf $(COV_BUILD)/annotated
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log 2>&1
	@python3 dv/coverage_report.py $(COV_BUILD) $(RESULTS)/coverage.txt $(COV_STEPS)

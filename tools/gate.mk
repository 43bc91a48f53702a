# keep the default goal of the makefile that includes this one
GATE_DEFAULT_GOAL := $(.DEFAULT_GOAL)

GATE_SIM ?= poppy sim
GATE_VERILATE ?= $(SIM_VERILATE)
GATE_OUT ?= $(BUILD)/gate
GATE_JOBS ?= 4
GATE_TEST ?= flush_record
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600

# the synthesized whole block; without a path it is synthesized here
GATE_NETLIST ?=
GATE_NETLIST_USED = $(if $(GATE_NETLIST),$(GATE_NETLIST),$(GATE_OUT)/synth/gdv_top.v)

# functional cell models without timing, and the macro models
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(wildcard dv/macros/*.sv)

GATE_HARNESS = $(GATE_OUT)/harness/obj
GATE_RESULTS = $(GATE_OUT)/results

.PHONY: gate gate-netlist gate-reset gate-test

gate:
	@rm -rf $(GATE_RESULTS)
	@mkdir -p $(GATE_RESULTS)
	@status=0; \
	$(MAKE) --no-print-directory gate-netlist || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory gate-reset || status=1; \
	  $(MAKE) --no-print-directory gate-test || status=1; \
	fi; \
	cat $(GATE_RESULTS)/*.txt 2>/dev/null; \
	[ $$(cat $(GATE_RESULTS)/*.txt 2>/dev/null | grep -c '^PASS') -eq 2 ] || status=1; \
	exit $$status

gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "gate: missing cell model $$file"; exit 1; }; done
	@test -n "$(GATE_MACROS)" || { echo "gate: no macro models in dv/macros"; exit 1; }
	@if [ -z "$(GATE_NETLIST)" ]; then \
	  echo "gate: synthesizing gdv_top, log in $(GATE_OUT)/synth/synth.log"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=gdv_top SYNTH_OUT=$(GATE_OUT)/synth > $(GATE_OUT)/synth.out 2>&1 \
	    || { tail -n 5 $(GATE_OUT)/synth.out; echo "gate: synthesis failed"; exit 1; }; \
	  echo "gate: synthesis took $$(( $$(date +%s) - start )) s"; \
	else \
	  test -s "$(GATE_NETLIST)" || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }; \
	fi

# four-state run from unknown register values through reset
gate-reset:
	@mkdir -p $(GATE_OUT)/reset $(GATE_RESULTS)
	@echo "gate: reset from unknown values, log in $(GATE_OUT)/reset/sim.log"
	@start=$$(date +%s); \
	timeout -k 30 $(GATE_TIMEOUT) $(GATE_SIM) -nospecify --timescale 1ns/1ps $(GATE_CELLS) $(GATE_MACROS) \
	  rtl/gdv_pkg.sv $(GATE_NETLIST_USED) dv/gate/tb_gdv_gate_reset.sv --top tb_gdv_gate_reset --seed $(GATE_SEED) \
	  --build-threads $(GATE_JOBS) > $(GATE_OUT)/reset/sim.log 2>&1; \
	status=$$?; wall=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE_OUT)/reset/sim.log; then \
	  line="PASS gate_reset wall_s=$$wall"; \
	else \
	  line="FAIL gate_reset wall_s=$$wall: exit $$status, $$(grep -m 1 -E 'unknown at|^TEST|rror' $(GATE_OUT)/reset/sim.log)"; \
	fi; \
	echo "$$line" > $(GATE_RESULTS)/reset.txt; echo "$$line"; \
	case $$line in PASS*) ;; *) exit 1 ;; esac

# the c++ harness around the netlist, which keeps the ports of gdv_top, with the drain sequencer as rtl beside it.
# The netlist comes first, so that its modules stand where a common unit has the same name.
gate-test:
	@mkdir -p $(GATE_HARNESS) $(GATE_RESULTS)
	@echo "FAIL gate_$(GATE_TEST): did not finish" > $(GATE_RESULTS)/test.txt
	@echo "gate: building the harness, log in $(GATE_OUT)/harness/build.log"
	@start=$$(date +%s); \
	{ $(GATE_VERILATE) --cc --exe -j $(GATE_JOBS) --x-initial unique --x-assign unique -Wno-fatal \
	    $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST_USED) -F rtl/common.f -F rtl/drain.f dv/tb/gdv_tb_top.sv \
	    --top-module gdv_tb_top -CFLAGS "-std=c++17 -O1 $(TB_DEFINES) -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	    -Mdir $(GATE_HARNESS) -o Vgdv_tb_top $(abspath $(TB_SOURCES) $(MODEL_SOURCES)) \
	  && $(MAKE) -C $(GATE_HARNESS) -f Vgdv_tb_top.mk -j $(GATE_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 Vgdv_tb_top; \
	} > $(GATE_OUT)/harness/build.log 2>&1 \
	  || { tail -n 5 $(GATE_OUT)/harness/build.log; \
	  echo "FAIL gate_$(GATE_TEST): the harness did not build" > $(GATE_RESULTS)/test.txt; exit 1; }; \
	echo "gate: the harness took $$(( $$(date +%s) - start )) s to build"
	@start=$$(date +%s); \
	python3 dv/tb/run_tests.py --binary $(GATE_HARNESS)/Vgdv_tb_top --cases dv/tests/cases/regression.list \
	  --only $(GATE_TEST) --jobs 1 --timeout $(GATE_TIMEOUT) --log-dir $(GATE_OUT)/harness/logs \
	  --results $(GATE_OUT)/harness/results.txt > $(GATE_OUT)/harness/run.log 2>&1; \
	status=$$?; wall=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^PASS $(GATE_TEST)" $(GATE_OUT)/harness/results.txt; then \
	  line="PASS gate_$(GATE_TEST) wall_s=$$wall"; \
	else \
	  line="FAIL gate_$(GATE_TEST) wall_s=$$wall: $$(grep -m 1 -v '^PASS' $(GATE_OUT)/harness/results.txt 2>/dev/null)"; \
	fi; \
	echo "$$line" > $(GATE_RESULTS)/test.txt; echo "$$line"; \
	case $$line in PASS*) ;; *) exit 1 ;; esac

.DEFAULT_GOAL := $(GATE_DEFAULT_GOAL)

# keep the default goal of the makefile that includes this one
GATE_DEFAULT_GOAL := $(.DEFAULT_GOAL)

GATE_SIM ?= poppy sim
GATE_VERILATE ?= $(SIM_VERILATE)
GATE_OUT ?= $(BUILD)/gate
GATE_JOBS ?= 4
# a bridge test, a drain test that takes the quiesce, the log write and done, and mirrored writes checked in the
# local and partner images
GATE_TESTS ?= flush_record drain_load mirror_smoke
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600

# the synthesized bridge, drain sequencer and mirroring engine; a top without a path is synthesized here
GATE_NETLIST ?=
GATE_DRAIN_NETLIST ?=
GATE_MIRROR_NETLIST ?=
GATE_NETLIST_USED = $(if $(GATE_NETLIST),$(GATE_NETLIST),$(GATE_OUT)/synth/gdv_top/gdv_top.v)
GATE_DRAIN_SOURCE = $(if $(GATE_DRAIN_NETLIST),$(GATE_DRAIN_NETLIST),$(GATE_OUT)/synth/gdv_drain/gdv_drain.v)
GATE_MIRROR_SOURCE = $(if $(GATE_MIRROR_NETLIST),$(GATE_MIRROR_NETLIST),$(GATE_OUT)/synth/gdv_mirror/gdv_mirror.v)
GATE_SYNTH_TOPS = $(if $(GATE_NETLIST),,gdv_top) $(if $(GATE_DRAIN_NETLIST),,gdv_drain) \
  $(if $(GATE_MIRROR_NETLIST),,gdv_mirror)

# copies of the sequencer and engine netlists in which a module that an earlier netlist also holds (such as the
# reset synchronizer) takes a name of its own, because the netlists were synthesized apart and may differ at their
# ports. Synthesis names modules with a $, so the module pattern takes it.
GATE_NETLIST_DIR = $(GATE_OUT)/netlist
GATE_DRAIN_USED = $(GATE_NETLIST_DIR)/gdv_drain.v
GATE_MIRROR_USED = $(GATE_NETLIST_DIR)/gdv_mirror.v
GATE_NETLISTS = $(GATE_NETLIST_USED) $(GATE_DRAIN_USED) $(GATE_MIRROR_USED)
GATE_PACKAGES := rtl/gdv_pkg.sv rtl/gdv_drain_pkg.sv rtl/gdv_mirror_pkg.sv
GATE_MODULES = sed -n 's/^module \([A-Za-z_][A-Za-z0-9_$$]*\).*/\1/p'

# $(1) netlist, $(2) its top, $(3) suffix, $(4) copy, $(5) module list of the netlists before it
define GATE_RENAME
shared=$$($(GATE_MODULES) $(1) | grep -v -x $(2) | grep -x -F -f $(5) || true); \
script=; for module in $$shared; do script="$$script s/\\<$$module\\>/$${module}_$(3)/g;"; done; \
sed -e "$$script" $(1) > $(4); \
echo "gate: renamed in the $(2) netlist:" $${shared:-none}
endef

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
	[ $$(cat $(GATE_RESULTS)/*.txt 2>/dev/null | grep -c '^PASS') -eq $(words reset $(GATE_TESTS)) ] || status=1; \
	exit $$status

gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "gate: missing cell model $$file"; exit 1; }; done
	@test -n "$(GATE_MACROS)" || { echo "gate: no macro models in dv/macros"; exit 1; }
	@mkdir -p $(GATE_OUT)
	@for top in $(GATE_SYNTH_TOPS); do \
	  echo "gate: synthesizing $$top, log in $(GATE_OUT)/synth/$$top/synth.log"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory synth-top SYNTH_TOP=$$top SYNTH_OUT=$(GATE_OUT)/synth/$$top \
	    > $(GATE_OUT)/synth.$$top.out 2>&1 \
	    || { tail -n 5 $(GATE_OUT)/synth.$$top.out; echo "gate: synthesis of $$top failed"; exit 1; }; \
	  echo "gate: synthesis of $$top took $$(( $$(date +%s) - start )) s"; \
	done
	@for file in $(GATE_NETLIST_USED) $(GATE_DRAIN_SOURCE) $(GATE_MIRROR_SOURCE); do \
	  test -s $$file || { echo "gate: no netlist $$file"; exit 1; }; \
	done
	@mkdir -p $(GATE_NETLIST_DIR)
	@$(GATE_MODULES) $(GATE_NETLIST_USED) > $(GATE_NETLIST_DIR)/earlier_modules.txt
	@$(call GATE_RENAME,$(GATE_DRAIN_SOURCE),gdv_drain,drain,$(GATE_DRAIN_USED),$(GATE_NETLIST_DIR)/earlier_modules.txt)
	@$(GATE_MODULES) $(GATE_DRAIN_USED) >> $(GATE_NETLIST_DIR)/earlier_modules.txt
	@$(call GATE_RENAME,$(GATE_MIRROR_SOURCE),gdv_mirror,mirror,$(GATE_MIRROR_USED),$(GATE_NETLIST_DIR)/earlier_modules.txt)
	@twice=$$($(GATE_MODULES) $(GATE_NETLISTS) | sort | uniq -d); \
	  test -z "$$twice" || { echo "gate: modules defined twice:" $$twice; exit 1; }

# four-state run from unknown register values through reset
gate-reset:
	@mkdir -p $(GATE_OUT)/reset $(GATE_RESULTS)
	@echo "gate: reset from unknown values, log in $(GATE_OUT)/reset/sim.log"
	@start=$$(date +%s); \
	timeout -k 30 $(GATE_TIMEOUT) $(GATE_SIM) -nospecify --timescale 1ns/1ps $(GATE_CELLS) $(GATE_MACROS) \
	  $(GATE_PACKAGES) $(GATE_NETLISTS) dv/gate/tb_gdv_gate_reset.sv \
	  --top tb_gdv_gate_reset --seed $(GATE_SEED) \
	  --build-threads $(GATE_JOBS) > $(GATE_OUT)/reset/sim.log 2>&1; \
	status=$$?; wall=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE_OUT)/reset/sim.log; then \
	  line="PASS gate_reset wall_s=$$wall"; \
	else \
	  line="FAIL gate_reset wall_s=$$wall: exit $$status, $$(grep -m 1 -E 'unknown at|^TEST|rror' $(GATE_OUT)/reset/sim.log)"; \
	fi; \
	echo "$$line" > $(GATE_RESULTS)/reset.txt; echo "$$line"; \
	case $$line in PASS*) ;; *) exit 1 ;; esac

# the c++ harness around the three netlists, which keep the ports of gdv_top, gdv_drain and gdv_mirror, so the
# testbench top takes them as it takes the rtl. Only the packages come from rtl/.
gate-test:
	@mkdir -p $(GATE_HARNESS) $(GATE_RESULTS)
	@for test in $(GATE_TESTS); do echo "FAIL gate_$$test: did not finish" > $(GATE_RESULTS)/test_$$test.txt; done
	@echo "gate: building the harness, log in $(GATE_OUT)/harness/build.log"
	@start=$$(date +%s); \
	{ $(GATE_VERILATE) --cc --exe -j $(GATE_JOBS) --x-initial unique --x-assign unique -Wno-fatal \
	    $(GATE_CELLS) $(GATE_MACROS) $(GATE_PACKAGES) $(GATE_NETLISTS) dv/tb/gdv_tb_top.sv \
	    --top-module gdv_tb_top -CFLAGS "-std=c++17 -O1 $(TB_DEFINES) -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	    -Mdir $(GATE_HARNESS) -o Vgdv_tb_top $(abspath $(TB_SOURCES) $(MODEL_SOURCES)) \
	  && $(MAKE) -C $(GATE_HARNESS) -f Vgdv_tb_top.mk -j $(GATE_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 Vgdv_tb_top; \
	} > $(GATE_OUT)/harness/build.log 2>&1 \
	  || { tail -n 5 $(GATE_OUT)/harness/build.log; \
	  for test in $(GATE_TESTS); do echo "FAIL gate_$$test: the harness did not build" > $(GATE_RESULTS)/test_$$test.txt; done; \
	  exit 1; }; \
	echo "gate: the harness took $$(( $$(date +%s) - start )) s to build"
	@status=0; for test in $(GATE_TESTS); do \
	  start=$$(date +%s); \
	  python3 dv/tb/run_tests.py --binary $(GATE_HARNESS)/Vgdv_tb_top --cases dv/tests/cases/regression.list \
	    --only $$test --jobs 1 --timeout $(GATE_TIMEOUT) --log-dir $(GATE_OUT)/harness/logs \
	    --results $(GATE_OUT)/harness/results_$$test.txt > $(GATE_OUT)/harness/run_$$test.log 2>&1; \
	  code=$$?; wall=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$test " $(GATE_OUT)/harness/results_$$test.txt; then \
	    line="PASS gate_$$test wall_s=$$wall"; \
	  else \
	    line="FAIL gate_$$test wall_s=$$wall: $$(grep -m 1 -v '^PASS' $(GATE_OUT)/harness/results_$$test.txt 2>/dev/null)"; \
	    status=1; \
	  fi; \
	  echo "$$line" > $(GATE_RESULTS)/test_$$test.txt; echo "$$line"; \
	done; exit $$status

.DEFAULT_GOAL := $(GATE_DEFAULT_GOAL)

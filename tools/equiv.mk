# keep the default goal of the makefile that includes this one
EQUIV_DEFAULT_GOAL := $(.DEFAULT_GOAL)

EQUIV_TOOL ?= eqcheck
EQUIV_UNITS ?= gdv_host_ingress gdv_wr_tracker gdv_flush gdv_mem_sched gdv_resp_route gdv_outbound gdv_regs gdv_drain \
  gdv_mirror_hazard gdv_mirror_join gdv_mirror_fork gdv_mirror_regs
EQUIV_OUT ?= $(BUILD)/equiv
EQUIV_THREADS ?= 4
# units proved at once
EQUIV_JOBS ?= 2
EQUIV_WALL ?= 3600
# Units that hold a reset synchronizer are proved register by register. With free registers the checker finds
# no partner for the synchronizer register that drives the clears and stops at its control rule. The cells keep
# their state on QN, so either polarity is allowed, and the controls must be plain.
EQUIV_PAIRED_UNITS ?= gdv_drain
EQUIV_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# unit=path pairs of routed netlists, and unit=folder pairs of the stages of their synthesis
PNR_NETLISTS ?=
PNR_STAGES ?=

# Routed netlists are taken only when PNR_NETLISTS comes from the command line, because the layout's
# own makefile also defines it. Otherwise each unit is synthesized here first, named with an empty path.
equiv_routed = $(filter command line environment,$(origin PNR_NETLISTS))
equiv_pairs = $(if $(equiv_routed),$(PNR_NETLISTS),$(addsuffix =,$(EQUIV_UNITS)))
equiv_stages = $(patsubst $(1)=%,%,$(filter $(1)=%,$(PNR_STAGES)))

EQUIV_UNIT ?=
EQUIV_NETLIST ?=
EQUIV_KIND ?= routed
EQUIV_DIR = $(EQUIV_OUT)/$(EQUIV_UNIT)
EQUIV_LIST = $(EQUIV_DIR)/source/syn/$(notdir $(SYNTH_LIST))

.PHONY: equiv equiv-unit

equiv:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(EQUIV_OUT)/results
	@mkdir -p $(EQUIV_OUT)/results
	@status=0; for pair in $(equiv_pairs); do \
	  case $$pair in *=*) ;; *) echo "equiv: $$pair is not a unit=path pair"; status=1 ;; esac; \
	done; \
	printf '%s\n' $(equiv_pairs) | grep = | xargs -P $(EQUIV_JOBS) -I PAIR sh -c \
	  'pair=PAIR; $(MAKE) --no-print-directory equiv-unit EQUIV_UNIT=$${pair%%=*} EQUIV_NETLIST=$${pair#*=}' \
	  || status=1; \
	cat $(EQUIV_OUT)/results/*.txt 2>/dev/null; \
	test -n "$$(cat $(EQUIV_OUT)/results/*.txt 2>/dev/null)" || { echo "equiv: no unit was checked"; status=1; }; \
	exit $$status

equiv-unit:
	@test -n "$(EQUIV_UNIT)" || { echo "equiv: EQUIV_UNIT is not set"; exit 1; }
	@rm -rf $(EQUIV_DIR)/in $(EQUIV_DIR)/job.yaml $(EQUIV_DIR)/equiv.log $(EQUIV_DIR)/report.json
	@mkdir -p $(EQUIV_DIR)/in $(EQUIV_OUT)/results
	@echo "FAIL equiv $(EQUIV_UNIT): did not finish" > $(EQUIV_OUT)/results/$(EQUIV_UNIT).txt

# netlist and reference are both made from one copy of the sources, which may change during a long run
	@rm -rf $(EQUIV_DIR)/source
	@mkdir -p $(EQUIV_DIR)/source/syn
	@cp -r rtl $(EQUIV_DIR)/source/rtl
	@cp $(SYNTH_LIST) $(EQUIV_LIST)
	@if [ -z "$(EQUIV_NETLIST)" ]; then \
	  echo "equiv: synthesizing $(EQUIV_UNIT), log in $(EQUIV_DIR)/synth/synth.log"; \
	  $(MAKE) --no-print-directory synth-top SYNTH_TOP=$(EQUIV_UNIT) SYNTH_LIST=$(EQUIV_LIST) SYNTH_OUT=$(EQUIV_DIR)/synth \
	    SYNTH_STAGES=$(EQUIV_DIR)/synth/stages SYNTH_SAME_POLARITY=1 SYNTH_THREADS=$(EQUIV_THREADS) \
	    > $(EQUIV_DIR)/synth.out 2>&1 || { tail -n 5 $(EQUIV_DIR)/synth.out; \
	    echo "FAIL equiv $(EQUIV_UNIT): synthesis failed" > $(EQUIV_OUT)/results/$(EQUIV_UNIT).txt; exit 1; }; \
	  cp $(EQUIV_DIR)/synth/$(EQUIV_UNIT).v $(EQUIV_DIR)/in/net.v; \
	  cp -rl $(EQUIV_DIR)/synth/stages $(EQUIV_DIR)/in/stages; \
	  echo synthesized > $(EQUIV_DIR)/in/kind; \
	else \
	  test -s "$(EQUIV_NETLIST)" || { echo "FAIL equiv $(EQUIV_UNIT): no netlist $(EQUIV_NETLIST)" \
	    > $(EQUIV_OUT)/results/$(EQUIV_UNIT).txt; exit 1; }; \
	  cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v; \
	  stages="$(call equiv_stages,$(EQUIV_UNIT))"; \
	  if [ -n "$$stages" ]; then cp -rL $$stages $(EQUIV_DIR)/in/stages; fi; \
	  echo $(EQUIV_KIND) > $(EQUIV_DIR)/in/kind; \
	fi

# the reference keeps the macros as boxes, so they are compared at their pins
	@TMPDIR=/tmp $(SYNTH_TOOL) ref --top $(EQUIV_UNIT) $(addprefix --lib ,$(EQUIV_LIBS)) \
	  -o $(EQUIV_DIR)/in/ref.v --findings $(EQUIV_DIR)/in/ref.findings -F $(EQUIV_LIST) \
	  > $(EQUIV_DIR)/ref.log 2>&1 || { tail -n 5 $(EQUIV_DIR)/ref.log; \
	  echo "FAIL equiv $(EQUIV_UNIT): no reference" > $(EQUIV_OUT)/results/$(EQUIV_UNIT).txt; exit 1; }
	@grep -v -E '^(wire|memory|module|file|box) ' $(EQUIV_DIR)/in/ref.findings \
	  | sed 's/^/equiv: $(EQUIV_UNIT) reference finding: /' || true

# the tool refuses inputs in its working folder and paths through links, so they lie one folder below
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQUIV_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQUIV_UNIT)'"; \
	  echo "liberty_files: [$$(for lib in $(EQUIV_LIBS); do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
	  if [ -n "$(filter $(EQUIV_UNIT),$(EQUIV_PAIRED_UNITS))" ]; then \
	    echo "registers: paired"; echo "polarity: either"; echo "controls: plain"; \
	  else \
	    echo "mode: replace"; \
	  fi; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  if [ -d $(EQUIV_DIR)/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "report_json: 'report.json'"; \
	} > $(EQUIV_DIR)/job.yaml

	@kind=$$(cat $(EQUIV_DIR)/in/kind); \
	echo "equiv: $(EQUIV_UNIT), $$kind netlist, log in $(EQUIV_DIR)/equiv.log"; \
	start=$$(date +%s); \
	real=$$(cd $(EQUIV_DIR) && pwd -P); \
	cd $$real && timeout -k 30 $$(( $(EQUIV_WALL) + 300 )) $(EQUIV_TOOL) --config job.yaml > equiv.log 2>&1; \
	status=$$?; wall=$$(( $$(date +%s) - start )); \
	if [ -z "$(EQUIV_NETLIST)" ] && [ -s synth/area.rpt ]; then cells=$$(awk '$$1 == "total" { print $$2 }' synth/area.rpt); \
	else cells=$$(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_[A-Z] ' in/net.v); fi; \
	verdict=$$(grep -o 'Verdict: .*' equiv.log | tail -n 1 | cut -c1-160); \
	if [ $$status -eq 0 ] && grep -q 'Verdict: EQUIVALENT (exit 0)' equiv.log; then \
	  line="PASS equiv $(EQUIV_UNIT) $$kind cells=$$cells wall_s=$$wall"; \
	elif [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  line="FAIL equiv $(EQUIV_UNIT) $$kind cells=$$cells wall_s=$$wall: no answer within the time limit"; \
	else \
	  line="FAIL equiv $(EQUIV_UNIT) $$kind cells=$$cells wall_s=$$wall: exit $$status, $${verdict:-no verdict}"; \
	fi; \
	echo "$$line" > $(abspath $(EQUIV_OUT))/results/$(EQUIV_UNIT).txt; \
	echo "$$line"; \
	case $$line in PASS*) ;; *) exit 1 ;; esac

.DEFAULT_GOAL := $(EQUIV_DEFAULT_GOAL)

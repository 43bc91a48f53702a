# keep the default goal of the makefile that includes this one
PNR_DEFAULT_GOAL := $(.DEFAULT_GOAL)

PNR_TOOL ?= /usr/local/bin/laypnr
PNR_CONFIG := syn/config.mk
PNR_OUT ?= build/pnr
# unit by unit, because the whole block is too slow for the hour each run is given, longest first, then the drain
# sequencer whole and the mirroring engine unit by unit. A release can name just the units whose rtl changed.
PNR_UNITS ?= gdv_resp_route gdv_regs gdv_wr_tracker gdv_outbound gdv_mem_sched gdv_host_ingress gdv_flush gdv_drain \
  gdv_mirror_join gdv_mirror_hazard gdv_mirror_fork gdv_mirror_regs
PNR_CORES ?= 3
PNR_JOBS ?= 3
PNR_LIMIT ?= 3600
PYTHON ?= python3

pnr_results = $(abspath $(PNR_OUT))/$(1)/results/asap7/$(1)/base
PNR_NETLISTS = $(foreach unit,$(PNR_UNITS),$(unit)=$(call pnr_results,$(unit))/6_final.v)
PNR_STAGES = $(foreach unit,$(PNR_UNITS),$(unit)=$(abspath $(PNR_OUT))/$(unit)/synth/stages)

.PHONY: pnr pnr-unit pnr-layout $(addprefix pnr-unit-,$(PNR_UNITS))

# every unit is laid out and reported before the equivalence check and the gate-level test, PNR_JOBS units at a time
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x $(PNR_TOOL) || { echo "pnr: $(PNR_TOOL) not found"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	$(MAKE) --no-print-directory equiv gate PNR_NETLISTS="$(PNR_NETLISTS)" PNR_STAGES="$(PNR_STAGES)" || status=1; \
	exit $$status

$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$*

pnr-unit:
	@$(MAKE) --no-print-directory synth-top SYNTH_TOP=$(PNR_UNIT) SYNTH_OUT=$(PNR_OUT)/$(PNR_UNIT)/synth \
	  SYNTH_STAGES=$(PNR_OUT)/$(PNR_UNIT)/synth/stages SYNTH_SAME_POLARITY=1 SYNTH_THREADS=$(PNR_CORES)
	@$(MAKE) --no-print-directory -f tools/pnr.mk pnr-layout PNR_UNIT=$(PNR_UNIT)

# one call of the flow, so every stage is redone
pnr-layout:
	@rm -rf $(PNR_OUT)/$(PNR_UNIT)/logs $(PNR_OUT)/$(PNR_UNIT)/objects $(PNR_OUT)/$(PNR_UNIT)/reports \
	  $(PNR_OUT)/$(PNR_UNIT)/results
	@echo "pnr: $(PNR_UNIT) on $(PNR_CORES) cores, log in $(PNR_OUT)/$(PNR_UNIT)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_OUT)/$(PNR_UNIT) && MAKEFLAGS= TMPDIR=/tmp timeout -k 60 $(PNR_LIMIT) make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_UNIT) WORK_HOME=. OPENROAD_EXE=$(PNR_TOOL) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_OUT)/$(PNR_UNIT)/synth/$(PNR_UNIT).v) NUM_CORES=$(PNR_CORES) finish \
	  > flow.log 2>&1; status=$$?; \
	echo "wall_s $$(( $$(date +%s) - start )) exit $$status" > wall.txt; \
	[ $$status -eq 0 ] || { tail -n 20 flow.log; echo "pnr: $(PNR_UNIT) stopped with status $$status (124 is the $(PNR_LIMIT) s limit)"; exit 1; }
	@cat $(PNR_OUT)/$(PNR_UNIT)/wall.txt
	@$(PYTHON) tools/pnr_report.py $(PNR_OUT)/$(PNR_UNIT) $(PNR_UNIT)

.DEFAULT_GOAL := $(PNR_DEFAULT_GOAL)

# keep the default goal of the makefile that includes this one
SYNTH_DEFAULT_GOAL := $(.DEFAULT_GOAL)

SYNTH_TOOL ?= gatesyn
# make synth takes every top below, each into its own folder of SYNTH_DIR; synth-top takes SYNTH_TOP alone
SYNTH_TOPS ?= gdv_top gdv_drain gdv_mirror
SYNTH_DIR ?= build/synth
SYNTH_TOP := gdv_top
SYNTH_LIST := syn/asap7.f
SYNTH_SDC := syn/gdv.sdc
SYNTH_OUT := $(SYNTH_DIR)/$(SYNTH_TOP)
SYNTH_THREADS ?= $(shell nproc)

# slow corner, rvt cells, the macros last because the first library sets the time unit
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/, \
  fakeregfile_64x64.lib \
  fakeregfile_128x64.lib \
  fakeram7_256x256.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# the equivalence check wants the inner stages and registers that store the source value
SYNTH_STAGES ?=
SYNTH_SAME_POLARITY ?= 0

# a unit synthesized alone may hold only some of the macros, or none; the engine's link W buffer takes the 64x64 one
SYNTH_CHECK_MACROS ?= $(if $(filter gdv_top,$(SYNTH_TOP)),$(SYNTH_MACRO_LIBS), \
  $(if $(filter gdv_mirror gdv_mirror_fork,$(SYNTH_TOP)),$(SYNTH_LIB_DIR)/fakeregfile_64x64.lib))

SYNTH_REPORTS := slack.rpt paths.rpt endpoints.rpt margin.rpt groups.rpt estimate.rpt area.rpt cells.rpt results.rpt

.PHONY: synth synth-top

synth:
	@status=0; for top in $(SYNTH_TOPS); do \
	  $(MAKE) --no-print-directory synth-top SYNTH_TOP=$$top SYNTH_OUT=$(SYNTH_DIR)/$$top || status=1; \
	done; exit $$status

synth-top:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  test -f $$lib || { echo "synth: missing library $$lib"; exit 1; }; \
	done
	@for f in $$(grep -v -e gdv_ram_1r1w.sv -e gdv_ram_sp.sv rtl/common.f); do \
	  grep -qx "../rtl/$$f" $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) lacks rtl/$$f"; exit 1; }; \
	done
	@grep -v -x -e '-F common.f' rtl/gdv.f | sed -e 's/^-F /-F ..\/rtl\//' -e '/^-F/!s/^/..\/rtl\//' | while read -r line; do \
	  grep -qx -e "$$line" $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) lacks $$line"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_OUT)
	@rm -f $(SYNTH_OUT)/synth.log $(SYNTH_OUT)/$(SYNTH_TOP).v $(addprefix $(SYNTH_OUT)/,$(SYNTH_REPORTS))
	@echo "synth: $(SYNTH_TOP) at the slow corner, log in $(SYNTH_OUT)/synth.log"
	@TMPDIR=/tmp SYNTH_STAGES=$(abspath $(SYNTH_STAGES)) SYNTH_SAME_POLARITY=$(SYNTH_SAME_POLARITY) \
	  $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_OUT) \
	  $(SYNTH_THREADS) "$(SYNTH_DONT_USE)" $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
	  > $(SYNTH_OUT)/synth.log 2>&1 || { tail -n 20 $(SYNTH_OUT)/synth.log; exit 1; }
	@! grep -E '\[SDC-00[23]\]' $(SYNTH_OUT)/synth.log || { echo "synth: the constraints did not apply"; exit 1; }
	@for rpt in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_OUT)/$$rpt || { echo "synth: $(SYNTH_OUT)/$$rpt is missing or empty"; exit 1; }; \
	done
	@grep -qE '^worst slack -?[0-9]' $(SYNTH_OUT)/slack.rpt || { echo "synth: no timed worst slack in slack.rpt"; exit 1; }
	@grep -q 'Startpoint' $(SYNTH_OUT)/paths.rpt || { echo "synth: no timed path in paths.rpt"; exit 1; }
	@grep -q '^total ' $(SYNTH_OUT)/area.rpt || { echo "synth: no unit table in area.rpt"; exit 1; }
	@count=$$(sed -n '1s/^endpoints under 190 ps: \([0-9][0-9]*\)$$/\1/p' $(SYNTH_OUT)/margin.rpt); \
	  test -n "$$count" || { echo "synth: no endpoint count in margin.rpt"; exit 1; }; \
	  test "$$count" -eq $$(grep -c '^Endpoint ' $(SYNTH_OUT)/margin.rpt) || { echo "synth: margin.rpt count and list differ"; exit 1; }
	@for lib in $(SYNTH_CHECK_MACROS); do \
	  macro=$$(basename $$lib .lib); \
	  grep -q "^ *$$macro " $(SYNTH_OUT)/$(SYNTH_TOP).v || { echo "synth: no $$macro in the netlist"; exit 1; }; \
	done
	@cat $(SYNTH_OUT)/slack.rpt $(SYNTH_OUT)/area.rpt
	@head -n 1 $(SYNTH_OUT)/margin.rpt
	@grep -o 'the clock of .* by an estimate of the layout' $(SYNTH_OUT)/synth.log || true

.DEFAULT_GOAL := $(SYNTH_DEFAULT_GOAL)

TOP_BUILD ?= build/harness
TOP_OBJ := $(TOP_BUILD)/obj
TOP_BIN := $(TOP_OBJ)/Vgdv_tb_top
TOP_JOBS ?= $(if $(JOBS),$(JOBS),8)

# the bridge with the drain sequencer and the mirroring engine (rtl/gdv.f takes in rtl/drain.f and rtl/mirror.f)
# and their checkers, joined by the testbench top
TOP_FILE_LISTS ?= rtl/gdv.f dv/checkers/checkers.f

TB_SOURCES := $(wildcard dv/tb/*.cpp)
TOP_MODEL ?= 1
MODEL_SOURCES := $(if $(filter 1,$(TOP_MODEL)),$(wildcard dv/model/*.cpp))
TB_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h)
TOP_RTL := $(wildcard rtl/*.sv rtl/*.f dv/checkers/*.sv dv/checkers/*.f) dv/tb/gdv_tb_top.sv

# the harness links the reference model once it is present
ifeq ($(MODEL_SOURCES),)
TB_DEFINES := -DGDV_NO_MODEL
endif

# Verilate again only when the RTL, its file lists or the list of C++ sources changes. Edits to the harness
# then rebuild just its own objects.
TOP_SOURCE_LIST := $(TOP_OBJ)/sources.txt
TOP_SOURCE_KEY := $(TB_SOURCES) $(MODEL_SOURCES) $(TB_DEFINES) $(TOP_FILE_LISTS)
ifneq ($(filter top-build top-test,$(MAKECMDGOALS)),)
$(shell mkdir -p $(TOP_OBJ) && (echo "$(TOP_SOURCE_KEY)" | cmp -s - $(TOP_SOURCE_LIST) || echo "$(TOP_SOURCE_KEY)" > $(TOP_SOURCE_LIST)))
endif

VERILATOR ?= verilator
TOP_VERILATE ?= $(VERILATOR)
TOP_VFLAGS := --cc --exe -j $(TOP_JOBS) --assert --x-initial unique --x-assign unique -Wno-fatal \
  $(addprefix -F ,$(TOP_FILE_LISTS)) dv/tb/gdv_tb_top.sv --top-module gdv_tb_top \
  -CFLAGS "-std=c++17 -O1 $(TB_DEFINES) -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model"

.PHONY: top-build top-test

top-build: $(TOP_BIN)

$(TOP_OBJ)/Vgdv_tb_top.mk: $(TOP_RTL) $(TOP_SOURCE_LIST)
	$(TOP_VERILATE) $(TOP_VFLAGS) -Mdir $(TOP_OBJ) -o Vgdv_tb_top $(abspath $(TB_SOURCES) $(MODEL_SOURCES))

$(TOP_BIN): $(TOP_OBJ)/Vgdv_tb_top.mk $(TB_SOURCES) $(MODEL_SOURCES) $(TB_HEADERS)
	$(MAKE) -C $(TOP_OBJ) -f Vgdv_tb_top.mk -j $(TOP_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 Vgdv_tb_top

top-test: $(TOP_BIN)
	$(if $(RESULTS),@mkdir -p $(RESULTS))
	python3 dv/tb/run_tests.py --binary $(TOP_BIN) --cases dv/tests/cases/regression.list \
	  --known dv/tests/known_issues.txt --jobs $(TOP_JOBS) --log-dir $(TOP_BUILD)/logs \
	  $(if $(RESULTS),--results $(RESULTS)/top.txt)

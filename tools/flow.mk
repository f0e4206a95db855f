# Flow tool commands: elaboration check, synthesis and layout

MACRO_MODELS := $(wildcard rtl/ram/models/*.sv)
ELAB_OURS := $(foreach model,$(MACRO_MODELS),--ours $(model))
BUILD_PARAMS_full :=
BUILD_PARAMS_noput := -G PUT_EN=0
BUILD_PARAMS_noido := -G IDO_EN=0
BUILD_PARAMS_onetable := -G TABLES=1
ASAP7_PLATFORM := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM
SYN_DIR := build/syn
PNR_DIR := build/pnr

.PHONY: elab synth synth-unit synth-units pnr

# Refuse latches, loops and undriven or multiply driven nets in every build
elab: $(foreach build,$(BUILDS),elab-$(build))

elab-%:
	@echo "elab: build $*"
	gatesyn lint --top ukv_top --rules chip --no-latches $(ELAB_OURS) $(BUILD_PARAMS_$*) -f rtl/ukv.f

# Read the slow-corner cells before the macros, whose Liberty files are in nanoseconds,
# because the first library sets the time unit
ASAP7_VT := RVT
SYN_LIBS := $(foreach group,AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
  SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group))
MACROS := $(basename $(notdir $(MACRO_MODELS)))
MACRO_LIBS := $(foreach macro,$(MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Synthesis settings; the memory limit is the one the layout flow applies
BUILD ?= full
SYN_THREADS ?= $(shell nproc)
SYN_MEM_MAX_BITS ?= 4096
SYN_PATHS ?= 20
SYN_SDC ?= syn/ukv_top.sdc
SYN_ARGS = tools/synth.tcl $(foreach lib,$(SYN_LIBS),-lib $(lib)) $(foreach lib,$(MACRO_LIBS),-macro_lib $(lib)) \
  $(foreach cell,$(SYN_DONT_USE),-dont_use '$(cell)') -sdc $(SYN_SDC) -threads $(SYN_THREADS) \
  -mem_max_bits $(SYN_MEM_MAX_BITS) -paths $(SYN_PATHS)

# Files every unit reads: the full list without the top and the unit lists
UKV_LIST := $(file < rtl/ukv.f)
UNIT_LISTS := $(foreach unit,$(UNITS),rtl/$(unit)/$(unit).f)
UKV_SHARED_SOURCES := $(filter-out -f %.f rtl/ukv_top.sv,$(UKV_LIST))
UKV_SHARED_LISTS := $(filter-out $(UNIT_LISTS),$(filter %.f,$(UKV_LIST)))
UNITS_PRESENT = $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(unit)/$(unit).f),$(unit)))

# Synthesize the full design at the slow corner
synth:
	@mkdir -p $(SYN_DIR)/ukv_top
	@echo "synth: ukv_top, build $(BUILD)"
	set -o pipefail; gatesyn $(SYN_ARGS) -top ukv_top -out $(SYN_DIR)/ukv_top \
	  $(addprefix -param ,$(filter-out -G,$(BUILD_PARAMS_$(BUILD)))) -f rtl/ukv.f \
	  2>&1 | tee $(SYN_DIR)/ukv_top/synth.log
	@grep -h -e FLOW-04 $(SYN_DIR)/ukv_top/synth.log

# Synthesize one unit alone, with its interface ports flattened into plain ports
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT, one of $(UNITS)"; exit 1; }
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "synth-unit: rtl/$(UNIT)/$(UNIT).f is missing"; exit 1; }
	@mkdir -p $(SYN_DIR)/$(UNIT)
	@echo "synth: ukv_$(UNIT)"
	set -o pipefail; gatesyn $(SYN_ARGS) -top ukv_$(UNIT) -out $(SYN_DIR)/$(UNIT) \
	  $(foreach source,$(UKV_SHARED_SOURCES),-source $(source)) \
	  $(foreach list,$(UKV_SHARED_LISTS),-f $(list)) -f rtl/$(UNIT)/$(UNIT).f \
	  2>&1 | tee $(SYN_DIR)/$(UNIT)/synth.log
	@grep -h -e FLOW-04 $(SYN_DIR)/$(UNIT)/synth.log

# Synthesize every unit whose file list exists
synth-units:
	@failed=""; \
	for unit in $(UNITS_PRESENT); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

# Lay out one unit from its netlist with the stock flow at both corners, then check
# that it is routed without violations and meets setup and hold at both
PNR_EXE ?= $(shell command -v laypnr)
PNR_TARGET ?= finish
NUM_CORES ?= $(shell nproc)

pnr:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT, one of $(UNITS)"; exit 1; }
	@test -f $(SYN_DIR)/$(UNIT)/ukv_$(UNIT).v || { echo "pnr: no netlist, run make synth-unit UNIT=$(UNIT)"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@mkdir -p $(PNR_DIR)/$(UNIT)
	@echo "pnr: ukv_$(UNIT)"
	set -o pipefail; $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(UNIT) DESIGN_NAME=ukv_$(UNIT) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYN_DIR)/$(UNIT)/ukv_$(UNIT).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_final.tcl \
	  $(PNR_TARGET) 2>&1 | tee $(PNR_DIR)/$(UNIT)/pnr.log
	@if [ "$(PNR_TARGET)" = finish ]; then tclsh tools/pnr_check.tcl $(PNR_DIR)/$(UNIT) ukv_$(UNIT); fi

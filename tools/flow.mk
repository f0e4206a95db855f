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

# Synthesize the full design at the slow corner, with the inner stages and the
# reference that the equivalence check of the top reads
synth:
	@mkdir -p $(SYN_DIR)/ukv_top
	@rm -rf $(SYN_DIR)/ukv_top/stages
	@echo "synth: ukv_top, build $(BUILD)"
	set -o pipefail; gatesyn $(SYN_ARGS) -top ukv_top -out $(SYN_DIR)/ukv_top -stages $(SYN_DIR)/ukv_top/stages \
	  $(addprefix -param ,$(filter-out -G,$(BUILD_PARAMS_$(BUILD)))) -f rtl/ukv.f \
	  2>&1 | tee $(SYN_DIR)/ukv_top/synth.log
	@echo "synth: writing the reference of ukv_top"
	gatesyn ref --top ukv_top $(REF_BOXES) $(BUILD_PARAMS_$(BUILD)) -o $(SYN_DIR)/ukv_top/ukv_top_ref.v \
	  --findings $(SYN_DIR)/ukv_top/ukv_top_ref.findings $(MACRO_MODELS) -f rtl/ukv.f \
	  > $(SYN_DIR)/ukv_top/ref.log 2>&1 || { cat $(SYN_DIR)/ukv_top/ref.log; exit 1; }
	@echo "$(BUILD)" > $(SYN_DIR)/ukv_top/build.txt
	@grep -h -e FLOW-04 $(SYN_DIR)/ukv_top/synth.log

# Synthesize one unit alone, with its interface ports flattened into plain ports
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT, one of $(UNITS)"; exit 1; }
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "synth-unit: rtl/$(UNIT)/$(UNIT).f is missing"; exit 1; }
	@mkdir -p $(SYN_DIR)/$(UNIT)
	@echo "synth: ukv_$(UNIT)"
	@rm -rf $(SYN_DIR)/$(UNIT)/stages
	set -o pipefail; gatesyn $(SYN_ARGS) -top ukv_$(UNIT) -out $(SYN_DIR)/$(UNIT) \
	  -stages $(SYN_DIR)/$(UNIT)/stages \
	  $(foreach source,$(UKV_SHARED_SOURCES),-source $(source)) \
	  $(foreach list,$(UKV_SHARED_LISTS),-f $(list)) -f rtl/$(UNIT)/$(UNIT).f \
	  2>&1 | tee $(SYN_DIR)/$(UNIT)/synth.log
	@echo "synth: writing the reference of ukv_$(UNIT)"
	gatesyn ref --top ukv_$(UNIT) $(REF_BOXES) -o $(SYN_DIR)/$(UNIT)/ukv_$(UNIT)_ref.v \
	  --findings $(SYN_DIR)/$(UNIT)/ukv_$(UNIT)_ref.findings $(UKV_SHARED_SOURCES) $(MACRO_MODELS) \
	  $(foreach list,$(UKV_SHARED_LISTS),-f $(list)) -f rtl/$(UNIT)/$(UNIT).f > $(SYN_DIR)/$(UNIT)/ref.log 2>&1 \
	  || { cat $(SYN_DIR)/$(UNIT)/ref.log; exit 1; }
	@grep -h -e FLOW-04 $(SYN_DIR)/$(UNIT)/synth.log

# Write the RTL of a unit as the golden design of the equivalence check, with the
# macro models as black boxes so that the macros are compared at their pins
REF_BOXES := $(foreach macro,$(MACROS),--blackbox $(macro))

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
	@rm -rf $(PNR_DIR)/$(UNIT)
	@mkdir -p $(PNR_DIR)/$(UNIT)
	@echo "pnr: ukv_$(UNIT)"
	set -o pipefail; $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(UNIT) DESIGN_NAME=ukv_$(UNIT) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYN_DIR)/$(UNIT)/ukv_$(UNIT).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
	  PLATFORM_TCL=$(CURDIR)/tools/pnr_modes.tcl \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_final.tcl \
	  $(PNR_TARGET) 2>&1 | tee $(PNR_DIR)/$(UNIT)/pnr.log
	@if [ "$(PNR_TARGET)" = finish ]; then tclsh tools/pnr_check.tcl $(PNR_DIR)/$(UNIT) ukv_$(UNIT); fi

# Lay out the whole engine as one block from the netlist of make synth, which is
# made again when it is missing, older than its sources or of another build
PNR_TOP_DIR := $(PNR_DIR)/top
TOP_NETLIST := $(SYN_DIR)/ukv_top/ukv_top.v
TOP_SYNTH_INPUTS := $(shell find rtl -name '*.sv' -o -name '*.f') $(SYN_SDC) tools/synth.tcl
TOP_ROUTED_NETLIST := $(PNR_TOP_DIR)/results/asap7/ukv_top/base/6_final.v

.PHONY: pnr-top pnr-top-figures pnr-top-netlist

pnr-top:
	@if [ ! -f $(TOP_NETLIST) ] || [ "$$(cat $(SYN_DIR)/ukv_top/build.txt 2>/dev/null)" != full ] || \
	  [ -n "$$(find $(TOP_SYNTH_INPUTS) -newer $(TOP_NETLIST) -print -quit)" ]; then \
	  echo "pnr-top: synthesizing the default build first"; \
	  $(MAKE) --no-print-directory synth BUILD=full || exit 1; \
	fi
	@test -x "$(PNR_EXE)" || { echo "pnr-top: the router is not installed"; exit 1; }
	@rm -rf $(PNR_TOP_DIR)
	@mkdir -p $(PNR_TOP_DIR)
	@echo "pnr-top: ukv_top, log in $(PNR_TOP_DIR)/pnr.log"
	@status=0; \
	set -o pipefail; $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_TOP_DIR) DESIGN_NAME=ukv_top \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(TOP_NETLIST) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) PLATFORM_TCL=$(CURDIR)/tools/pnr_modes.tcl \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl POST_GLOBAL_ROUTE_TCL=$(CURDIR)/syn/grt_report.tcl \
	  POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_final.tcl $(PNR_TARGET) 2>&1 \
	  | tee $(PNR_TOP_DIR)/pnr.log | grep --line-buffered -E '^[0-9]_[0-9a-z_]+ +[0-9]+ +[0-9]+ ' \
	  || { tail -20 $(PNR_TOP_DIR)/pnr.log; status=1; }; \
	if [ "$(PNR_TARGET)" = finish ]; then \
	  python3 tools/pnr_figures.py $(PNR_TOP_DIR) ukv_top || status=1; \
	  tclsh tools/pnr_check.tcl $(PNR_TOP_DIR) ukv_top || status=1; \
	fi; \
	exit $$status

# Print the figures of the last layout of the top again
pnr-top-figures:
	python3 tools/pnr_figures.py $(PNR_TOP_DIR) ukv_top

# Write the netlist of one saved stage of the top layout, for the proof and the
# gate-level run of a layout that stopped before its end
PNR_TOP_STAGE ?=
TOP_LAYOUT_NETLIST = $(if $(PNR_TOP_STAGE),$(PNR_TOP_DIR)/results/asap7/ukv_top/base/$(PNR_TOP_STAGE).v,$(TOP_ROUTED_NETLIST))

pnr-top-netlist:
	@test -n "$(PNR_TOP_STAGE)" || { echo "pnr-top-netlist: give PNR_TOP_STAGE, for example 5_1_grt"; exit 1; }
	@test -f $(PNR_TOP_DIR)/results/asap7/ukv_top/base/$(PNR_TOP_STAGE).odb || \
	  { echo "pnr-top-netlist: no $(PNR_TOP_STAGE).odb, run make pnr-top"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top.mk WORK_HOME=$(CURDIR)/$(PNR_TOP_DIR) \
	  DESIGN_NAME=ukv_top OPENROAD_EXE=$(PNR_EXE) PNR_TOP_STAGE=$(PNR_TOP_STAGE) \
	  RUN_SCRIPT=$(CURDIR)/syn/stage_netlist.tcl RUN_LOG_NAME_STEM=netlist_$(PNR_TOP_STAGE) run

# Prove a unit netlist equal to its RTL, the synthesized one or the routed one
EQ_DIR := build/eq
EQ_WALL ?= 3600
EQ_THREADS ?= $(shell nproc)
# The Liberty files of the RAM macros define them for the designs and the stages
EQ_LIBS := $(SYN_LIBS) $(MACRO_LIBS)
PNR_NETLIST = $(PNR_DIR)/$(UNIT)/results/asap7/ukv_$(UNIT)/base/6_final.v

.PHONY: equiv-syn equiv-pnr equiv-syn-top equiv-pnr-top signoff-units signoff-table gates-top gates-reset sva-top

equiv-syn:
	@test -n "$(UNIT)" || { echo "eqcheck: give UNIT, one of $(UNITS)"; exit 1; }
	@test -f $(SYN_DIR)/$(UNIT)/ukv_$(UNIT).v || { echo "eqcheck: no netlist, run make synth-unit UNIT=$(UNIT)"; exit 1; }
	EQ_THREADS=$(EQ_THREADS) tools/equiv.sh ukv_$(UNIT) $(SYN_DIR)/$(UNIT)/ukv_$(UNIT).v $(SYN_DIR)/$(UNIT) $(EQ_DIR)/$(UNIT)/syn $(EQ_WALL) $(EQ_LIBS)

equiv-pnr:
	@test -n "$(UNIT)" || { echo "eqcheck: give UNIT, one of $(UNITS)"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "eqcheck: no routed netlist, run make pnr UNIT=$(UNIT)"; exit 1; }
	EQ_THREADS=$(EQ_THREADS) tools/equiv.sh ukv_$(UNIT) $(PNR_NETLIST) $(SYN_DIR)/$(UNIT) $(EQ_DIR)/$(UNIT)/pnr $(EQ_WALL) $(EQ_LIBS)

# Prove the netlist of the whole engine, synthesized or routed, equal to its RTL
equiv-syn-top:
	@test -f $(TOP_NETLIST) || { echo "eqcheck: no netlist, run make synth"; exit 1; }
	EQ_THREADS=$(EQ_THREADS) tools/equiv.sh ukv_top $(TOP_NETLIST) $(SYN_DIR)/ukv_top $(EQ_DIR)/top/syn $(EQ_WALL) $(EQ_LIBS)

equiv-pnr-top:
	@test -f $(TOP_LAYOUT_NETLIST) || { echo "eqcheck: no netlist $(TOP_LAYOUT_NETLIST), run make pnr-top"; exit 1; }
	EQ_THREADS=$(EQ_THREADS) tools/equiv.sh ukv_top $(TOP_LAYOUT_NETLIST) $(SYN_DIR)/ukv_top $(EQ_DIR)/top/pnr$(PNR_TOP_STAGE) $(EQ_WALL) $(EQ_LIBS)

# Synthesize, lay out and prove every unit in turn, one layout at a time, then
# print the figures of all; a unit's later steps are skipped once one fails
SIGNOFF_UNITS ?= $(UNITS)
SIGNOFF_DIR := build/signoff

signoff-units:
	@mkdir -p $(SIGNOFF_DIR)
	@for unit in $(SIGNOFF_UNITS); do \
	  rm -f $(SIGNOFF_DIR)/$$unit.*; \
	  for step in synth-unit pnr equiv-syn equiv-pnr; do \
	    echo "signoff: $$unit: $$step"; \
	    if $(MAKE) --no-print-directory $$step UNIT=$$unit > $(SIGNOFF_DIR)/$$unit.$$step.log 2>&1; then \
	      echo "$$step pass" >> $(SIGNOFF_DIR)/$$unit.steps; \
	    else \
	      echo "$$step fail" >> $(SIGNOFF_DIR)/$$unit.steps; \
	      tail -5 $(SIGNOFF_DIR)/$$unit.$$step.log; \
	      break; \
	    fi; \
	  done; \
	done
	python3 tools/signoff_table.py --pnr $(PNR_DIR) --steps $(SIGNOFF_DIR) $(SIGNOFF_UNITS)

# Print the table again from the last runs
signoff-table:
	python3 tools/signoff_table.py --pnr $(PNR_DIR) --steps $(SIGNOFF_DIR) $(SIGNOFF_UNITS)

# Gate-level runs of the full netlist, with the cell and macro models; GATES_FROM picks
# the netlist of make synth (syn) or the routed one of make pnr-top (pnr), or with
# PNR_TOP_STAGE that of a saved stage
CELL_MODELS := $(sort $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*_RVT_*.v)) $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
GATES_FROM ?= syn
GATES_NETLIST_syn := $(TOP_NETLIST)
GATES_NETLIST_pnr = $(TOP_LAYOUT_NETLIST)
GATES_NETLIST = $(GATES_NETLIST_$(GATES_FROM))
GATES_MAKER_syn := make synth
GATES_MAKER_pnr := make pnr-top
SIM_DIR := build/sim
# Modules of the top-level tests, so that any of them can be named
# Build the list in two steps, because a line break would put a space into it
TOP_TEST_MODULES := dv.top.tb_mmio,dv.top.tb_paths,dv.top.tb_errors,dv.top.tb_resets,dv.top.tb_ordering,dv.top.tb_targets
TOP_TEST_MODULES := $(TOP_TEST_MODULES),dv.top.tb_builds,dv.top.tb_multiget,dv.top.tb_cache
GATES_TESTS ?= PutThenGet BatchOneBucket CacheHit
GATES_TIMEOUT ?= 7200
GATES_THREADS ?= 2
RESET_X_TIMEOUT ?= 1800

# Seeds of the top-level tests, as the test runner gives them
SEED_GetBasic := 13
SEED_PutThenGet := 15
SEED_BatchOneBucket := 1202
SEED_CacheHit := 701

gates-top:
	@test -n "$(GATES_NETLIST)" || { echo "gates-top: GATES_FROM is syn or pnr"; exit 1; }
	@test -f $(GATES_NETLIST) || { echo "gates-top: no netlist, run $(GATES_MAKER_$(GATES_FROM))"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gates-top: no cell models in $(ASAP7_PLATFORM)"; exit 1; }
	@mkdir -p $(SIM_DIR)/gates_top_$(GATES_FROM)
	@echo "gates-top: $(GATES_NETLIST)"
	@printf '%s\n' rtl/ukv_pkg.sv $(CELL_MODELS) $(MACRO_MODELS) $(GATES_NETLIST) dv/top/ukv_top_tb.sv \
	  > $(SIM_DIR)/gates_top_$(GATES_FROM)/files.f
	@failed=""; \
	$(foreach test,$(GATES_TESTS),python3 tools/poppy_cocotb.py --files $(SIM_DIR)/gates_top_$(GATES_FROM)/files.f --top ukv_top_tb \
	  --module $(TOP_TEST_MODULES) --test $(test) --seed $(or $(SEED_$(test)),1) --out $(SIM_DIR)/gates_top_$(GATES_FROM) \
	  --timeout $(GATES_TIMEOUT) -- -nospecify -DUKV_GATES --threads $(GATES_THREADS) || failed="$$failed $(test)";) \
	test -z "$$failed" || { echo "gates-top: failed:$$failed"; exit 1; }

gates-reset:
	@test -n "$(GATES_NETLIST)" || { echo "gates-reset: GATES_FROM is syn or pnr"; exit 1; }
	@test -f $(GATES_NETLIST) || { echo "gates-reset: no netlist, run $(GATES_MAKER_$(GATES_FROM))"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gates-reset: no cell models in $(ASAP7_PLATFORM)"; exit 1; }
	@mkdir -p $(SIM_DIR)/gates_reset_$(GATES_FROM)
	@printf '%s\n' rtl/ukv_pkg.sv $(CELL_MODELS) $(MACRO_MODELS) $(GATES_NETLIST) dv/gates/ukv_reset_x_tb.sv \
	  > $(SIM_DIR)/gates_reset_$(GATES_FROM)/files.f
	@echo "gates-reset: $(GATES_NETLIST), log in $(SIM_DIR)/gates_reset_$(GATES_FROM)/sim.log"
	set -o pipefail; timeout $(RESET_X_TIMEOUT) poppy sim -f $(SIM_DIR)/gates_reset_$(GATES_FROM)/files.f --top ukv_reset_x_tb \
	  --timescale 1ns/1ps -nospecify $(if $(RESET_CYCLES),-G RESET_CYCLES=$(RESET_CYCLES)) \
	  2>&1 | tee $(SIM_DIR)/gates_reset_$(GATES_FROM)/sim.log
	@grep -q "reset_x: PASS" $(SIM_DIR)/gates_reset_$(GATES_FROM)/sim.log || { echo "gates-reset: no pass line in the log"; exit 1; }

# The concurrent assertions of the bound checkers on RTL top-level tests
SVA_TESTS ?= GetBasic PutThenGet BatchOneBucket CacheHit
SVA_TIMEOUT ?= 1800

sva-top:
	@mkdir -p $(SIM_DIR)/sva_top
	python3 dv/top/sources.py > $(SIM_DIR)/sva_top/files.f
	@echo dv/top/ukv_top_tb.sv >> $(SIM_DIR)/sva_top/files.f
	@failed=""; \
	$(foreach test,$(SVA_TESTS),python3 tools/poppy_cocotb.py --files $(SIM_DIR)/sva_top/files.f --top ukv_top_tb \
	  --module $(TOP_TEST_MODULES) --test $(test) --seed $(or $(SEED_$(test)),1) --out $(SIM_DIR)/sva_top \
	  --timeout $(SVA_TIMEOUT) || failed="$$failed $(test)";) \
	test -z "$$failed" || { echo "sva-top: failed:$$failed"; exit 1; }

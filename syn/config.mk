# Layout settings for ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= ukv_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ukv_top.sdc

# Macros behind the RAM wrappers
UKV_MACROS = fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(UKV_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UKV_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, each with the macro timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Place the RAM macros for pin access after the macro placer, then check them
# against the power grid and block the tracks inside their pin columns
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl

# Route the nets of any violation left by the detailed router again, from
# scratch, before the route is saved
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))route_repair.tcl

# Pins on two layers each way for the lock and receive queue units, which have
# more ports than one layer of their die edge can hold. The other units keep
# one layer, because txq with pins on two layers needed more hold buffers than
# the repair may insert.
ifneq ($(filter ukv_lock ukv_rxq,$(DESIGN_NAME)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
# Repair hold to a margin, because no repair follows the detailed route and its
# extracted wires end some paths a few picoseconds earlier than the estimate
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Layout settings of the whole engine

include $(dir $(DESIGN_CONFIG))config.mk

# Enlarge the core and keep 5 um clear around each macro. At 40% and with the
# units' 2 um halo, the macro placer left 2 um channels between facing pin
# columns, and the global route ended with its overflow around the macros of
# the lower left.
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 6 5

# Keep 5 um between macros when the pin hook moves them off the M5 straps.
# The placer packs rows of macros at its halo, and with a 5 um halo a macro of
# the release 1.1 key RAM had only 0.13 um of room, less than the 0.6 um band
# that the straps close to its pin column.
export MACRO_PIN_GAP = 5

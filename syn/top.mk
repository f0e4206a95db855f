# Layout settings of the whole engine

include $(dir $(DESIGN_CONFIG))config.mk

# Enlarge the core and keep 5 um clear around each macro. At 40% and with the
# units' 2 um halo, the macro placer left 2 um channels between facing pin
# columns, and the global route ended with its overflow around the macros of
# the lower left.
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 5 5

# Layout settings of the whole engine

include $(dir $(DESIGN_CONFIG))config.mk

# Read both corners into one scene. A stage hook then splits it into a mode and
# scene for each corner, because the clock tree of the whole die is some 200 ps
# later at WC than at BC and one port clock latency cannot stand for both.
export CORNERS =
export LIB_FILES = $(WC_LIB_FILES) $(BC_NLDM_LIB_FILES)

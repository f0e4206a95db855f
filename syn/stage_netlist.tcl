# Netlist of one stage of the layout, without physical-only cells

source $::env(SCRIPTS_DIR)/util.tcl
read_db $::env(RESULTS_DIR)/$::env(PNR_TOP_STAGE).odb
write_verilog -remove_cells [find_physical_only_masters] $::env(RESULTS_DIR)/$::env(PNR_TOP_STAGE).v

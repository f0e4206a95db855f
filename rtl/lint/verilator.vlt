`verilator_config

// Completions carry the whole TLP header, and the read engine and lock unit
// use only tag, status, byte count, lower address and length
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ukv_cpl_if.sv" -match "*'hdr'*"

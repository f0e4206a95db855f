`verilator_config

// Completions carry the whole TLP header, and the read engine and lock unit
// use only tag, status, byte count, lower address and length
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ukv_cpl_if.sv" -match "*'hdr'*"

// The FIFO checker and the follower bookkeeping checker mark the cycles before
// the first reset with a flag that starts clear, because a registered reset
// copy and the checker's own state are unknown until then
lint_off -rule PROCASSINIT -file "*rtl/common/ukv_fifo_chk.sv" -match "*'reset_seen'*"
lint_off -rule PROCASSINIT -file "*rtl/ctx/ukv_ctx_share_chk.sv" -match "*'reset_seen'*"

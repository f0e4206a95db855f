`verilator_config

// Completions carry the whole TLP header, and the read engine and lock unit
// use only tag, status, byte count, lower address and length
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ukv_cpl_if.sv" -match "*'hdr'*"

// The FIFO checker, the follower bookkeeping checker, the context checker and
// the lock slot checker mark the cycles before the first reset with a flag that
// starts clear, because a registered reset copy and the checker's own state are
// unknown until then
lint_off -rule PROCASSINIT -file "*rtl/common/ukv_fifo_chk.sv" -match "*'reset_seen'*"
lint_off -rule PROCASSINIT -file "*rtl/ctx/ukv_ctx_share_chk.sv" -match "*'reset_seen'*"
lint_off -rule PROCASSINIT -file "*rtl/ctx/ukv_ctx_chk.sv" -match "*'reset_seen'*"
lint_off -rule PROCASSINIT -file "*rtl/lock/ukv_lock_slot_chk.sv" -match "*'reset_seen'*"

// The receive queue checker starts its after-reset check from the second clock
// edge, which a flag that starts clear marks, because a testbench may clock the
// unit at time zero before it drives rst_n
lint_off -rule PROCASSINIT -file "*rtl/rxq/ukv_rxq_chk.sv" -match "*'clocked'*"

// The context checker reads the writer fields of an event only in the build
// without PUT, where the check that reads them is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctx/ukv_ctx_chk.sv" -match "*'s1_writer_fields'*"

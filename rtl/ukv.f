rtl/ukv_pkg.sv
rtl/if/ukv_admit_if.sv
rtl/if/ukv_bufrd_if.sv
rtl/if/ukv_bufwr_if.sv
rtl/if/ukv_cacheval_if.sv
rtl/if/ukv_cfg_if.sv
rtl/if/ukv_copy_if.sv
rtl/if/ukv_cpl_if.sv
rtl/if/ukv_ctxrd_if.sv
rtl/if/ukv_discard_if.sv
rtl/if/ukv_event_if.sv
rtl/if/ukv_fill_if.sv
rtl/if/ukv_hint_if.sv
rtl/if/ukv_lock_if.sv
rtl/if/ukv_lockrec_if.sv
rtl/if/ukv_mmio_if.sv
rtl/if/ukv_msi_if.sv
rtl/if/ukv_rdcmd_if.sv
rtl/if/ukv_rdval_if.sv
rtl/if/ukv_replay_if.sv
rtl/if/ukv_resp_if.sv
rtl/if/ukv_sent_if.sv
rtl/if/ukv_txreq_if.sv
rtl/if/ukv_verdict_if.sv
rtl/if/ukv_wrcmd_if.sv
rtl/ram/ukv_ram_1p.sv
rtl/ram/ukv_ram_1r1w.sv
-f rtl/common/common.f
-f rtl/rx/rx.f
-f rtl/ctx/ctx.f
-f rtl/val/val.f
-f rtl/lock/lock.f
-f rtl/wr/wr.f
-f rtl/rd/rd.f
-f rtl/txq/txq.f
-f rtl/rxq/rxq.f
-f rtl/tx/tx.f
-f rtl/cache/cache.f
-f rtl/csr/csr.f
rtl/ukv_top.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top ukv_lock_formal ukv_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv ukv_ram_1r1w.sv ukv_fifo.sv ukv_cfg_if.sv ukv_lock_if.sv ukv_txreq_if.sv ukv_sent_if.sv ukv_discard_if.sv ukv_cpl_if.sv ukv_wrcmd_if.sv ukv_lockrec_if.sv ukv_event_if.sv ukv_lock_slot.sv ukv_lock.sv ukv_lock_formal.sv
prep -top ukv_lock_formal

[files]
rtl/ukv_pkg.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_64x64.sv
rtl/ram/models/fakeregfile_32x46.sv
rtl/ram/ukv_ram_1r1w.sv
rtl/common/ukv_fifo.sv
rtl/if/ukv_cfg_if.sv
rtl/if/ukv_lock_if.sv
rtl/if/ukv_txreq_if.sv
rtl/if/ukv_sent_if.sv
rtl/if/ukv_discard_if.sv
rtl/if/ukv_cpl_if.sv
rtl/if/ukv_wrcmd_if.sv
rtl/if/ukv_lockrec_if.sv
rtl/if/ukv_event_if.sv
rtl/lock/ukv_lock_slot.sv
rtl/lock/ukv_lock.sv
formal/lock/ukv_lock_formal.sv

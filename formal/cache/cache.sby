[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top ukv_cache_formal ukv_pkg.sv ukv_cache_pkg.sv ukv_ram_1r1w.sv ukv_fifo.sv ukv_cache_entries.sv ukv_cache_copy.sv ukv_cache_formal.sv
prep -top ukv_cache_formal

[files]
rtl/ukv_pkg.sv
rtl/cache/ukv_cache_pkg.sv
rtl/ram/ukv_ram_1r1w.sv
rtl/common/ukv_fifo.sv
rtl/cache/ukv_cache_entries.sv
rtl/cache/ukv_cache_copy.sv
formal/cache/ukv_cache_formal.sv

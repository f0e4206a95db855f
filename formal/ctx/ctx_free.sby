[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top ukv_ctx_free_formal ukv_pkg.sv ukv_ctx_pick.sv ukv_ctx_free.sv ukv_ctx_free_formal.sv
prep -top ukv_ctx_free_formal

[files]
rtl/ukv_pkg.sv
rtl/ctx/ukv_ctx_pick.sv
rtl/ctx/ukv_ctx_free.sv
formal/ctx/ukv_ctx_free_formal.sv

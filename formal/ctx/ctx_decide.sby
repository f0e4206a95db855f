[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top ukv_ctx_decide_formal ukv_pkg.sv ukv_ctx_pkg.sv ukv_ctx_decide.sv ukv_ctx_decide_formal.sv
prep -top ukv_ctx_decide_formal

[files]
rtl/ukv_pkg.sv
rtl/ctx/ukv_ctx_pkg.sv
rtl/ctx/ukv_ctx_decide.sv
formal/ctx/ukv_ctx_decide_formal.sv

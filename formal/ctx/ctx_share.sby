[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 26

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ukv_ctx_share_formal ukv_ctx_share.sv ukv_ctx_share_formal.sv
prep -top ukv_ctx_share_formal
memory_map

[files]
rtl/ctx/ukv_ctx_share.sv
formal/ctx/ukv_ctx_share_formal.sv

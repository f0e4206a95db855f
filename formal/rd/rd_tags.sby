[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top ukv_rd_tags_formal ukv_pkg.sv ukv_rd_pick.sv ukv_rd_tags.sv ukv_rd_tags_formal.sv
prep -top ukv_rd_tags_formal

[files]
rtl/ukv_pkg.sv
rtl/rd/ukv_rd_pick.sv
rtl/rd/ukv_rd_tags.sv
formal/rd/ukv_rd_tags_formal.sv

rtl/ctx/ukv_ctx_chk.sv
rtl/ctx/ukv_ctx_share_chk.sv

rtl/ctx/ukv_ctx_chk.sv

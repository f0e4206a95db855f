rtl/ctx/ukv_ctx_pkg.sv
rtl/ctx/ukv_ctx_pick.sv
rtl/ctx/ukv_ctx_free.sv
rtl/ctx/ukv_ctx_wheel.sv
rtl/ctx/ukv_ctx_order.sv
rtl/ctx/ukv_ctx_events.sv
rtl/ctx/ukv_ctx_conflict.sv
rtl/ctx/ukv_ctx_share.sv
rtl/ctx/ukv_ctx_decide.sv
rtl/ctx/ukv_ctx.sv

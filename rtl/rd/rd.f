rtl/rd/ukv_rd_pick.sv
rtl/rd/ukv_rd_cmdq.sv
rtl/rd/ukv_rd_tags.sv
rtl/rd/ukv_rd_sweep.sv
rtl/rd/ukv_rd_bound.sv
rtl/rd/ukv_rd_cmdstate.sv
rtl/rd/ukv_rd_issue.sv
rtl/rd/ukv_rd_place.sv
rtl/rd/ukv_rd_buf.sv
rtl/rd/ukv_rd.sv

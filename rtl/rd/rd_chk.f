rtl/rd/ukv_rd_chk.sv

rtl/wr/ukv_wr_chk.sv

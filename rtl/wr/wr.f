rtl/wr/ukv_wr.sv

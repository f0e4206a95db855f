rtl/wr/ukv_wr_image.sv
rtl/wr/ukv_wr.sv

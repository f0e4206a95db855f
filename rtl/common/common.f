rtl/common/ukv_fifo.sv
rtl/common/ukv_sum.sv

rtl/rx/ukv_rx_chk.sv

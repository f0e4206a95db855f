rtl/rx/ukv_rx_crc.sv
rtl/rx/ukv_rx_udp.sv
rtl/rx/ukv_rx_stage.sv
rtl/rx/ukv_rx_check.sv
rtl/rx/ukv_rx.sv

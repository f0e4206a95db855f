rtl/rxq/ukv_rxq_fifo.sv
rtl/rxq/ukv_rxq_host.sv
rtl/rxq/ukv_rxq_cpl.sv
rtl/rxq/ukv_rxq.sv

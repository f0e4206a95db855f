rtl/rxq/ukv_rxq_chk.sv

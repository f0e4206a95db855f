rtl/csr/ukv_csr_stats.sv
rtl/csr/ukv_csr_errlog.sv
rtl/csr/ukv_csr_table.sv
rtl/csr/ukv_csr.sv

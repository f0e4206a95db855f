rtl/csr/ukv_csr_chk.sv

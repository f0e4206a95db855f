rtl/txq/ukv_txq_chk.sv

rtl/txq/ukv_txq_chk.sv
rtl/txq/ukv_txq_seq_chk.sv

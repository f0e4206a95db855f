rtl/txq/ukv_txq_pool.sv
rtl/txq/ukv_txq_ingress.sv
rtl/txq/ukv_txq_dep.sv
rtl/txq/ukv_txq_age.sv
rtl/txq/ukv_txq_credit.sv
rtl/txq/ukv_txq_discard.sv
rtl/txq/ukv_txq_sched.sv
rtl/txq/ukv_txq_pbuf.sv
rtl/txq/ukv_txq_seq.sv
rtl/txq/ukv_txq.sv

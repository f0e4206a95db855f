[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top ukv_txq_formal ukv_pkg.sv ukv_txq_pool.sv ukv_txq_ingress.sv ukv_txq_dep.sv ukv_txq_age.sv ukv_txq_credit.sv ukv_txq_sched.sv ukv_txq_formal.sv
prep -top ukv_txq_formal

[files]
rtl/ukv_pkg.sv
rtl/txq/ukv_txq_pool.sv
rtl/txq/ukv_txq_ingress.sv
rtl/txq/ukv_txq_dep.sv
rtl/txq/ukv_txq_age.sv
rtl/txq/ukv_txq_credit.sv
rtl/txq/ukv_txq_sched.sv
formal/txq/ukv_txq_formal.sv

[tasks]
delivery
progress
cover

[options]
delivery: mode bmc
delivery: depth 14
progress: mode bmc
progress: depth 26
cover: mode cover
cover: depth 10

[engines]
delivery: abc bmc3
progress: abc bmc3
cover: smtbmc yices

[script]
delivery: read_slang --top ukv_txq_flow_formal -G DELIVERY=1 ukv_pkg.sv ukv_ram_1r1w.sv ukv_txq_pool.sv ukv_txq_ingress.sv ukv_txq_dep.sv ukv_txq_age.sv ukv_txq_credit.sv ukv_txq_sched.sv ukv_txq_seq.sv ukv_txq_flow_formal.sv
progress: read_slang --top ukv_txq_flow_formal -G DELIVERY=0 ukv_pkg.sv ukv_ram_1r1w.sv ukv_txq_pool.sv ukv_txq_ingress.sv ukv_txq_dep.sv ukv_txq_age.sv ukv_txq_credit.sv ukv_txq_sched.sv ukv_txq_seq.sv ukv_txq_flow_formal.sv
cover: read_slang --top ukv_txq_flow_formal ukv_pkg.sv ukv_ram_1r1w.sv ukv_txq_pool.sv ukv_txq_ingress.sv ukv_txq_dep.sv ukv_txq_age.sv ukv_txq_credit.sv ukv_txq_sched.sv ukv_txq_seq.sv ukv_txq_flow_formal.sv
prep -top ukv_txq_flow_formal

[files]
rtl/ukv_pkg.sv
rtl/ram/ukv_ram_1r1w.sv
rtl/txq/ukv_txq_pool.sv
rtl/txq/ukv_txq_ingress.sv
rtl/txq/ukv_txq_dep.sv
rtl/txq/ukv_txq_age.sv
rtl/txq/ukv_txq_credit.sv
rtl/txq/ukv_txq_sched.sv
rtl/txq/ukv_txq_seq.sv
formal/txq/ukv_txq_flow_formal.sv

-f rtl/common/common_chk.f
-f rtl/rx/rx_chk.f
-f rtl/ctx/ctx_chk.f
-f rtl/val/val_chk.f
-f rtl/lock/lock_chk.f
-f rtl/wr/wr_chk.f
-f rtl/rd/rd_chk.f
-f rtl/txq/txq_chk.f
-f rtl/rxq/rxq_chk.f
-f rtl/tx/tx_chk.f
-f rtl/cache/cache_chk.f
-f rtl/csr/csr_chk.f

rtl/lock/ukv_lock_chk.sv

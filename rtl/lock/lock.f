rtl/lock/ukv_lock_slot.sv
rtl/lock/ukv_lock.sv

rtl/val/ukv_val_chk.sv

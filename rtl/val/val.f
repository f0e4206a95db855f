rtl/val/ukv_val.sv

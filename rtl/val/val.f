rtl/val/ukv_val_pkg.sv
rtl/val/ukv_val_search.sv
rtl/val/ukv_val_decide.sv
rtl/val/ukv_val_input.sv
rtl/val/ukv_val.sv

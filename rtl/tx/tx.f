rtl/tx/ukv_tx_fetch.sv
rtl/tx/ukv_tx_frame.sv
rtl/tx/ukv_tx.sv

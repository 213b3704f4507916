rtl/lib/akm_handshake_chk.sv
rtl/lib/akm_fifo_chk.sv
rtl/lib/akm_rr_arb_chk.sv
rtl/lib/akm_fault_queue_chk.sv
rtl/lib/akm_ram_sp_chk.sv
rtl/lib/akm_ram_1r1w_chk.sv

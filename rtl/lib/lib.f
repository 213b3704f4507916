rtl/lib/akm_fifo.sv
rtl/lib/akm_rr_arb.sv
rtl/lib/akm_fault_queue.sv
rtl/lib/akm_ram_sp.sv
rtl/lib/akm_ram_1r1w.sv

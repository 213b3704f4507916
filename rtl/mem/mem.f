rtl/mem/akm_mem_id_pool.sv
rtl/mem/akm_mem_ready_lists.sv
rtl/mem/akm_mem_port.sv
rtl/mem/akm_mem_ports.sv

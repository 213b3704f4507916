rtl/mem/akm_mem_id_pool_chk.sv
rtl/mem/akm_mem_ready_lists_chk.sv
rtl/mem/akm_mem_port_chk.sv
rtl/mem/akm_mem_ports_chk.sv
rtl/mem/akm_mem_ids_sva.sv

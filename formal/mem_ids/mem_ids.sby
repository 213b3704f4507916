[tasks]
entries4

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
entries4: read_slang akm_ram_1r1w.sv akm_mem_id_pool.sv akm_mem_ready_lists.sv akm_mem_ids_formal.sv --top akm_mem_ids_formal -G ENTRIES=4 -G LISTS=3
prep -top akm_mem_ids_formal

[files]
../../rtl/lib/akm_ram_1r1w.sv
../../rtl/mem/akm_mem_id_pool.sv
../../rtl/mem/akm_mem_ready_lists.sv
akm_mem_ids_formal.sv

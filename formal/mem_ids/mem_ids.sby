[tasks]
entries4
entries8
entries4_sources7
pool128

[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
entries4: read_slang akm_ram_1r1w.sv akm_mem_id_pool.sv akm_mem_ready_lists.sv akm_mem_ids_formal.sv --top akm_mem_ids_formal -G ENTRIES=4 -G LISTS=3
entries8: read_slang akm_ram_1r1w.sv akm_mem_id_pool.sv akm_mem_ready_lists.sv akm_mem_ids_formal.sv --top akm_mem_ids_formal -G ENTRIES=8 -G LISTS=3
entries4_sources7: read_slang akm_ram_1r1w.sv akm_mem_id_pool.sv akm_mem_ready_lists.sv akm_mem_ids_formal.sv --top akm_mem_ids_formal -G ENTRIES=4 -G LISTS=7
pool128: read_slang akm_ram_1r1w.sv akm_mem_id_pool.sv akm_mem_ready_lists.sv akm_mem_ids_formal.sv --top akm_mem_ids_formal -G ENTRIES=128 -G LISTS=7 -G POOL_ONLY=1
prep -top akm_mem_ids_formal
memory_map

[files]
../../rtl/lib/akm_ram_1r1w.sv
../../rtl/mem/akm_mem_id_pool.sv
../../rtl/mem/akm_mem_ready_lists.sv
akm_mem_ids_formal.sv

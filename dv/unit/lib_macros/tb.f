+define+AKM_ASAP7_MACROS
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/lib/macros.f
dv/unit/lib/tb_lib_fifo_env.sv
dv/unit/lib/tb_lib_arb_env.sv
dv/unit/lib/tb_lib_ram_sp_env.sv
dv/unit/lib/tb_lib_ram_1r1w_env.sv
dv/unit/lib/tb_lib.sv
dv/unit/lib_macros/tb_lib_macros.sv

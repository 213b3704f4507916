-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/mem/mem.f
-f rtl/lib/lib_chk.f
-f rtl/mem/mem_chk.f
dv/unit/mem/tb_mem_pkg.sv
dv/unit/mem/tb_mem_source.sv
dv/unit/mem/tb_mem_axi_slave.sv
dv/unit/mem/tb_mem.sv

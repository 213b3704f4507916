-f rtl/akm.f
-f rtl/akm_chk.f
+incdir+dv/top
dv/top/tb_axi_if.sv
dv/top/tb_host_if.sv
dv/top/tb_apb_if.sv
dv/top/tb_top_pkg.sv
dv/top/tb_axi_chk.sv
dv/top/tb_host_chk.sv
dv/top/tb_top.sv

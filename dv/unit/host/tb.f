-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/host/host.f
-f rtl/host/host_chk.f
dv/unit/host/tb_host.sv

-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/mig/mig.f
-f rtl/mig/mig_chk.f
dv/unit/mig/tb_mig.sv

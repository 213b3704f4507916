-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/ctrl/ctrl.f
-f rtl/lib/lib_chk.f
-f rtl/ctrl/ctrl_chk.f
dv/unit/ctrl/tb_ctrl.sv

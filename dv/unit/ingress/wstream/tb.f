-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/ingress/ingress.f
-f rtl/ingress/ingress_chk.f
-f rtl/xbar/xbar.f
-f rtl/xbar/xbar_chk.f
dv/unit/ingress/tb_ingress_pkg.sv
dv/unit/ingress/tb_ingress_master.sv
dv/unit/ingress/tb_ingress_bank.sv
dv/unit/ingress/tb_ingress_side.sv
dv/unit/ingress/wstream/tb_wstream_delay.sv
dv/unit/ingress/wstream/tb_wstream.sv

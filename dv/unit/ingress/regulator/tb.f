-f rtl/pkg/pkg.f
rtl/ingress/akm_ingress_regulator.sv
rtl/ingress/akm_ingress_regulator_chk.sv
dv/unit/ingress/regulator/tb_regulator.sv

-f rtl/pkg/pkg.f
syn/wrap/akm_pnr_pkg.sv
dv/gates/akm_ingress_regulator_pnr/akm_ingress_regulator.sv
dv/unit/ingress/regulator/tb_regulator.sv

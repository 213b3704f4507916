rtl/ingress/akm_ingress_rob_chk.sv
rtl/ingress/akm_ingress_wtrack_chk.sv
rtl/ingress/akm_ingress_chk.sv
rtl/ingress/akm_wtrack_sva.sv
rtl/ingress/akm_ingress_regulator_chk.sv

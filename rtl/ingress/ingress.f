rtl/ingress/akm_ingress_pick.sv
rtl/ingress/akm_ingress_burst.sv
rtl/ingress/akm_ingress_rob.sv
rtl/ingress/akm_ingress_wtrack.sv
rtl/ingress/akm_ingress.sv
rtl/ingress/akm_ingress_regulator.sv

[tasks]
out2

[options]
mode bmc
depth 12
timeout 1500

[engines]
abc bmc3

[script]
read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_fifo.sv akm_ingress_pick.sv akm_ingress_wtrack.sv akm_wtrack_formal.sv --top akm_wtrack_formal -G FORMAL_IDS=2 -G MAX_BEATS=2 -G MAX_OUTSTANDING=2
prep -top akm_wtrack_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/lib/akm_fifo.sv
../../rtl/ingress/akm_ingress_pick.sv
../../rtl/ingress/akm_ingress_wtrack.sv
akm_wtrack_formal.sv

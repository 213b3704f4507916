[tasks]
out4

[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_fifo.sv akm_ingress_pick.sv akm_ingress_wtrack.sv akm_wtrack_formal.sv --top akm_wtrack_formal -G FORMAL_IDS=4 -G MAX_BEATS=4 -G MAX_IN_FLIGHT=4
prep -top akm_wtrack_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/lib/akm_fifo.sv
../../rtl/ingress/akm_ingress_pick.sv
../../rtl/ingress/akm_ingress_wtrack.sv
akm_wtrack_formal.sv

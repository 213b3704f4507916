[tasks]
n4

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
n4: read_slang akm_rr_arb.sv akm_rr_arb_formal.sv --top akm_rr_arb_formal -G N=4
prep -top akm_rr_arb_formal

[files]
../../rtl/lib/akm_rr_arb.sv
akm_rr_arb_formal.sv

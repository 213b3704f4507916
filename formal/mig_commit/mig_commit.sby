[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 12
bmc: mode bmc
bmc: depth 24
timeout 1500

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_mig_pkg.sv akm_mig_slot.sv akm_mig_lookup.sv akm_mig_commit_formal.sv --top akm_mig_commit_formal
prep -top akm_mig_commit_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/mig/akm_mig_pkg.sv
../../rtl/mig/akm_mig_slot.sv
../../rtl/mig/akm_mig_lookup.sv
akm_mig_commit_formal.sv

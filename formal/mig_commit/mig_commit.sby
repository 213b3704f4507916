[tasks]
bmc

[options]
mode bmc
depth 24
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_mig_pkg.sv akm_mig_slot.sv akm_mig_lookup.sv akm_mig_commit_formal.sv --top akm_mig_commit_formal
prep -top akm_mig_commit_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/mig/akm_mig_pkg.sv
../../rtl/mig/akm_mig_slot.sv
../../rtl/mig/akm_mig_lookup.sv
akm_mig_commit_formal.sv

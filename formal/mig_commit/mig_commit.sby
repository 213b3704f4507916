[tasks]
prove

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_shootdown_if.sv akm_fault_if.sv akm_tier_stat_if.sv akm_mig_pkg.sv akm_mig_slot.sv akm_mig_lookup.sv akm_mig_retire.sv akm_mig_commit_formal.sv --top akm_mig_commit_formal
prep -top akm_mig_commit_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/pkg/akm_shootdown_if.sv
../../rtl/pkg/akm_fault_if.sv
../../rtl/pkg/akm_tier_stat_if.sv
../../rtl/mig/akm_mig_pkg.sv
../../rtl/mig/akm_mig_slot.sv
../../rtl/mig/akm_mig_lookup.sv
../../rtl/mig/akm_mig_retire.sv
akm_mig_commit_formal.sv

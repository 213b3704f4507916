[tasks]
prove
flip

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_bank_pkg.sv akm_mig_pkg.sv akm_ram_1r1w.sv akm_rr_arb.sv akm_plru.sv akm_bank_tags.sv akm_bank_lookup.sv akm_bank_fwd.sv akm_bank_decide_op.sv akm_bank_decide.sv akm_bank_stages.sv akm_mig_flip.sv akm_fence_formal.sv --top akm_fence_formal
flip: read_slang -D AKM_CFG_REDUCED akm_pkg.sv akm_bank_pkg.sv akm_mig_pkg.sv akm_ram_1r1w.sv akm_rr_arb.sv akm_plru.sv akm_bank_tags.sv akm_bank_lookup.sv akm_bank_fwd.sv akm_bank_decide_op.sv akm_bank_decide.sv akm_bank_stages.sv akm_mig_flip.sv akm_fence_formal.sv --top akm_fence_formal -G FROM_FLIP=1
prep -top akm_fence_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/bank/akm_bank_pkg.sv
../../rtl/mig/akm_mig_pkg.sv
../../rtl/lib/akm_ram_1r1w.sv
../../rtl/lib/akm_rr_arb.sv
../../rtl/bank/akm_plru.sv
../../rtl/bank/akm_bank_tags.sv
../../rtl/bank/akm_bank_lookup.sv
../../rtl/bank/akm_bank_fwd.sv
../../rtl/bank/akm_bank_decide_op.sv
../../rtl/bank/akm_bank_decide.sv
../../rtl/bank/akm_bank_stages.sv
../../rtl/mig/akm_mig_flip.sv
akm_fence_formal.sv

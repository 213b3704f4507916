rtl/mig/akm_mig_pkg.sv
rtl/mig/akm_mig_bucket.sv
rtl/mig/akm_mig_lookup.sv
rtl/mig/akm_mig_slot.sv
rtl/mig/akm_mig_copy.sv
rtl/mig/akm_mig_flip.sv
rtl/mig/akm_mig_start.sv
rtl/mig/akm_mig_retire.sv
rtl/mig/akm_mig.sv

rtl/mig/akm_mig_slot_chk.sv
rtl/mig/akm_mig_lookup_chk.sv
rtl/mig/akm_mig_chk.sv
rtl/mig/akm_mig_flip_chk.sv
rtl/mig/akm_mig_retire_chk.sv

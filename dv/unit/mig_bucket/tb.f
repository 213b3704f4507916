-f rtl/pkg/pkg.f
rtl/mig/akm_mig_pkg.sv
rtl/mig/akm_mig_bucket.sv
dv/unit/mig_bucket/tb_mig_bucket.sv

rtl/hot/akm_hot_pkg.sv
rtl/hot/akm_hot_merge.sv
rtl/hot/akm_hot_combine.sv
rtl/hot/akm_hot_sub.sv
rtl/hot/akm_hot_quota.sv
rtl/hot/akm_hot_cand.sv
rtl/hot/akm_hot.sv

rtl/ctrl/akm_ctrl_pkg.sv
rtl/ctrl/akm_ctrl_counters.sv
rtl/ctrl/akm_ctrl_tier_counters.sv
rtl/ctrl/akm_ctrl_flush.sv
rtl/ctrl/akm_ctrl_limits.sv
rtl/ctrl/akm_ctrl.sv

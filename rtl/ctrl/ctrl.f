rtl/ctrl/akm_ctrl_counters.sv
rtl/ctrl/akm_ctrl_faults.sv
rtl/ctrl/akm_ctrl_flush.sv
rtl/ctrl/akm_ctrl.sv

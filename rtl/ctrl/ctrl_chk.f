rtl/ctrl/akm_ctrl_flush_chk.sv
rtl/ctrl/akm_ctrl_chk.sv
rtl/ctrl/akm_ctrl_limits_chk.sv

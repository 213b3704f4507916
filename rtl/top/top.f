rtl/top/akm_top.sv

rtl/hot/akm_hot_sub_chk.sv
rtl/hot/akm_hot_chk.sv

rtl/xbar/akm_req_xbar_chk.sv

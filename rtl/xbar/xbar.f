rtl/xbar/akm_req_xbar.sv

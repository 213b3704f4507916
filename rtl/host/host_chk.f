rtl/host/akm_host_agent_chk.sv
rtl/host/akm_host_req_in_chk.sv
rtl/host/akm_host_grant_out_chk.sv
rtl/host/akm_host_snoop_chk.sv
rtl/host/akm_host_grant_queue_chk.sv
rtl/host/akm_host_fault_queue_chk.sv
rtl/host/akm_host_credit_sva.sv
rtl/host/akm_host_credit_rx_sva.sv

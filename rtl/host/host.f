rtl/host/akm_host_fault_queue.sv
rtl/host/akm_host_grant_queue.sv
rtl/host/akm_host_req_in.sv
rtl/host/akm_host_grant_out.sv
rtl/host/akm_host_snoop.sv
rtl/host/akm_host_agent.sv

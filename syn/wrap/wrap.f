syn/wrap/akm_pnr_pkg.sv
syn/wrap/akm_ingress_pnr.sv
syn/wrap/akm_req_xbar_pnr.sv
syn/wrap/akm_bank_pnr.sv
syn/wrap/akm_host_agent_pnr.sv
syn/wrap/akm_lane_pnr.sv
syn/wrap/akm_remap_pnr.sv
syn/wrap/akm_mem_ports_pnr.sv
syn/wrap/akm_ctrl_pnr.sv
syn/wrap/akm_ingress_regulator_pnr.sv
syn/wrap/akm_hot_pnr.sv
syn/wrap/akm_mig_pnr.sv
syn/wrap/akm_frame_pnr.sv

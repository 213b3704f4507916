rtl/pkg/akm_pkg.sv
rtl/pkg/akm_line_req_if.sv
rtl/pkg/akm_dev_rsp_if.sv
rtl/pkg/akm_host_bank_if.sv
rtl/pkg/akm_lane_if.sv
rtl/pkg/akm_remap_if.sv
rtl/pkg/akm_mig_lookup_if.sv
rtl/pkg/akm_hot_report_if.sv
rtl/pkg/akm_accessed_if.sv
rtl/pkg/akm_mem_if.sv
rtl/pkg/akm_cfg_if.sv
rtl/pkg/akm_fault_if.sv
rtl/pkg/akm_bank_stat_if.sv
rtl/pkg/akm_shootdown_if.sv
rtl/pkg/akm_candidate_if.sv
rtl/pkg/akm_frame_if.sv
rtl/pkg/akm_wbb_query_if.sv
rtl/pkg/akm_bank_hold_if.sv
rtl/pkg/akm_remap_order_if.sv
rtl/pkg/akm_tier_stat_if.sv
rtl/pkg/akm_flip_if.sv
rtl/pkg/akm_flip_ctrl_if.sv

rtl/lane/akm_lane_tlb_chk.sv
rtl/lane/akm_lane_miss_chk.sv
rtl/lane/akm_lane_chk.sv
rtl/lane/akm_lane_track_chk.sv
rtl/lane/akm_remap_sub_chk.sv
rtl/lane/akm_remap_slots_chk.sv
rtl/lane/akm_remap_walker_chk.sv
rtl/lane/akm_remap_chk.sv

rtl/lane/akm_lane_pkg.sv
rtl/lane/akm_lane_tlb.sv
rtl/lane/akm_lane_miss.sv
rtl/lane/akm_lane_park.sv
rtl/lane/akm_lane_track.sv
rtl/lane/akm_lane.sv
rtl/lane/akm_remap_sub.sv
rtl/lane/akm_remap_slots.sv
rtl/lane/akm_remap_walker.sv
rtl/lane/akm_remap.sv

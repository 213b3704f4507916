rtl/frame/akm_frame_mem_chk.sv
rtl/frame/akm_frame_quota_chk.sv
rtl/frame/akm_frame_pool_chk.sv
rtl/frame/akm_frame_bitmap_chk.sv
rtl/frame/akm_frame_hand_chk.sv
rtl/frame/akm_frame_rebuild_chk.sv

rtl/frame/akm_frame_pkg.sv
rtl/frame/akm_frame_mem.sv
rtl/frame/akm_frame_quota.sv
rtl/frame/akm_frame_pool.sv
rtl/frame/akm_frame_report_fifo.sv
rtl/frame/akm_frame_bitmap_line.sv
rtl/frame/akm_frame_bitmap.sv
rtl/frame/akm_frame_hand.sv
rtl/frame/akm_frame_rebuild.sv
rtl/frame/akm_frame.sv

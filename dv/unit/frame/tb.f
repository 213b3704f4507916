-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/frame/frame.f
-f rtl/frame/frame_chk.f
dv/unit/frame/tb_frame_mem.sv
dv/unit/frame/tb_frame.sv

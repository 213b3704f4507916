-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/lane/lane.f
-f rtl/lane/lane_chk.f
dv/unit/remap/tb_mem_pkg.sv
dv/unit/remap/tb_mem_model.sv
dv/unit/lane/tb_lane.sv

-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/hot/hot.f
-f rtl/hot/hot_chk.f
+incdir+dv/unit/hot
dv/unit/hot/tb_hot_model_pkg.sv
dv/unit/hot/tb_hot.sv

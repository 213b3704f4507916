-f rtl/lib/lib_chk.f
-f rtl/ingress/ingress_chk.f
-f rtl/xbar/xbar_chk.f
-f rtl/bank/bank_chk.f
-f rtl/host/host_chk.f
-f rtl/lane/lane_chk.f
-f rtl/mem/mem_chk.f
-f rtl/ctrl/ctrl_chk.f
-f rtl/hot/hot_chk.f
-f rtl/frame/frame_chk.f
-f rtl/mig/mig_chk.f
-f rtl/top/top_chk.f

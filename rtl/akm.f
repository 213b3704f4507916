-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/ingress/ingress.f
-f rtl/xbar/xbar.f
-f rtl/bank/bank.f
-f rtl/host/host.f
-f rtl/lane/lane.f
-f rtl/mem/mem.f
-f rtl/ctrl/ctrl.f
-f rtl/mig/mig.f
-f rtl/top/top.f

-f rtl/pkg/pkg.f
-f rtl/lib/lib.f

-f rtl/lib/lib_chk.f

-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/bank/bank.f
-f rtl/bank/bank_chk.f
dv/unit/bank_smoke/tb_bank_smoke.sv

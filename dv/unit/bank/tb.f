-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/bank/bank.f
-f rtl/bank/bank_chk.f
+incdir+dv/unit/bank
dv/unit/bank/tb_bank_bus_if.sv
dv/unit/bank/tb_bank_pkg.sv
dv/unit/bank/tb_bank.sv

-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/ctrl/ctrl.f
-f rtl/lib/lib_chk.f
-f rtl/ctrl/ctrl_chk.f
rtl/host/akm_host_fault_queue.sv
rtl/host/akm_host_fault_queue_chk.sv
dv/unit/ctrl/tb_ctrl.sv

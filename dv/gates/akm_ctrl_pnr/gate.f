-f rtl/pkg/pkg.f
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
syn/wrap/akm_pnr_pkg.sv
dv/gates/akm_ctrl_pnr/akm_ctrl.sv
rtl/host/akm_host_fault_queue.sv
rtl/host/akm_host_fault_queue_chk.sv
dv/unit/ctrl/tb_ctrl.sv

[tasks]
prove
slots
entries

[options]
prove:
mode prove
depth 8
--
slots:
mode prove
depth 1
--
entries:
mode prove
depth 1
--
timeout 1200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang akm_pkg.sv akm_fifo.sv akm_rr_arb.sv akm_ram_1r1w.sv akm_host_req_in.sv akm_host_grant_out.sv akm_host_snoop.sv akm_host_credit_formal.sv --top akm_host_credit_formal
slots: read_slang akm_pkg.sv akm_fifo.sv akm_rr_arb.sv akm_ram_1r1w.sv akm_host_req_in.sv akm_host_grant_out.sv akm_host_snoop.sv akm_host_credit_formal.sv --top akm_host_credit_formal -G SLOT_CHECKS=1
entries: read_slang akm_pkg.sv akm_fifo.sv akm_rr_arb.sv akm_ram_1r1w.sv akm_host_req_in.sv akm_host_grant_out.sv akm_host_snoop.sv akm_host_credit_formal.sv --top akm_host_credit_formal -G ENTRY_CHECKS=1
prep -top akm_host_credit_formal

[files]
../../rtl/pkg/akm_pkg.sv
../../rtl/lib/akm_fifo.sv
../../rtl/lib/akm_rr_arb.sv
../../rtl/lib/akm_ram_1r1w.sv
../../rtl/host/akm_host_req_in.sv
../../rtl/host/akm_host_grant_out.sv
../../rtl/host/akm_host_snoop.sv
akm_host_credit_formal.sv

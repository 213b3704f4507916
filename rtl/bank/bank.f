rtl/bank/akm_bank_pkg.sv
rtl/bank/akm_plru.sv
rtl/bank/akm_bank_tags.sv
rtl/bank/akm_mshr_file.sv
rtl/bank/akm_wb_buffer.sv
rtl/bank/akm_replay_queue.sv
rtl/bank/akm_bank_park.sv
rtl/bank/akm_bank_fair.sv
rtl/bank/akm_bank_pick.sv
rtl/bank/akm_bank_lookup.sv
rtl/bank/akm_bank_fwd.sv
rtl/bank/akm_bank_stages.sv
rtl/bank/akm_bank_decide_op.sv
rtl/bank/akm_bank_decide.sv
rtl/bank/akm_bank_data.sv
rtl/bank/akm_bank_pipe.sv
rtl/bank/akm_bank.sv

rtl/bank/akm_bank_data_chk.sv
rtl/bank/akm_bank_pipe_chk.sv
rtl/bank/akm_bank_fwd_chk.sv
rtl/bank/akm_wb_buffer_chk.sv
rtl/bank/akm_replay_queue_chk.sv
rtl/bank/akm_bank_park_chk.sv
rtl/bank/akm_bank_chk.sv
rtl/bank/akm_bank_fair_chk.sv
rtl/bank/akm_bank_scrub_chk.sv
rtl/bank/akm_bank_fence_sva.sv

rtl/top/akm_flip_fence_sva.sv

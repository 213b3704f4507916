# M083 resets the pool's take_err register to one instead of zero. The
# migration engine reads take_err only together with take_done, which is
# reset to zero in the same branch, and both are loaded from the same take
# answer on every cycle out of reset. So we compare the two pools as the
# engine sees them (take_err masked by take_done), from the state that one
# reset cycle leaves behind.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/frame/akm_frame_pkg.sv gold/rtl/lib/akm_fifo.sv gold/rtl/frame/akm_frame_pool.sv gold/dv/mutants/equivalent/akm_frame_pool_seen.sv --top akm_frame_pool_seen
hierarchy -top akm_frame_pool_seen
proc
flatten
memory_map
rename -hide w:u_pool.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/frame/akm_frame_pkg.sv gate/rtl/lib/akm_fifo.sv gate/rtl/frame/akm_frame_pool.sv gate/dv/mutants/equivalent/akm_frame_pool_seen.sv --top akm_frame_pool_seen
hierarchy -top akm_frame_pool_seen
proc
flatten
memory_map
rename -hide w:u_pool.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The FIFO's memory is mapped to flops and the wires of slang's unnamed
# blocks are hidden, as in M058, because the partitioner crashes otherwise.
# Keep the raw take_err register inside the partition of the masked output
[match *]
gold-nomatch take_err
gold-nomatch u_pool.take_err

# One partition, so that eqy starts one proof instead of one per output bit
[collect *]
group *

[strategy sby]
use sby
depth 3

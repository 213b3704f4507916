# M091 sets the miss queue's running flag in reset instead of clearing it, so
# alloc_ready can be high in reset and in the first cycle after it. The lane
# raises alloc_valid only from its translate register, which loads only while
# the lane's own running flag is set, so never in those cycles, and it reads
# alloc_ready only together with alloc_valid (akm_lane_miss_seen.sv, around
# the flat wrapper of M058). Everything else is set up as in M058.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/pkg/akm_remap_if.sv gold/rtl/lane/akm_lane_pkg.sv gold/rtl/lib/akm_ram_1r1w.sv gold/rtl/lane/akm_lane_miss.sv gold/dv/mutants/equivalent/akm_lane_miss_flat.sv gold/dv/mutants/equivalent/akm_lane_miss_seen.sv --top akm_lane_miss_seen
hierarchy -top akm_lane_miss_seen
proc
flatten
memory_map
rename -hide w:u_flat.u_miss.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/pkg/akm_remap_if.sv gate/rtl/lane/akm_lane_pkg.sv gate/rtl/lib/akm_ram_1r1w.sv gate/rtl/lane/akm_lane_miss.sv gate/dv/mutants/equivalent/akm_lane_miss_flat.sv gate/dv/mutants/equivalent/akm_lane_miss_seen.sv --top akm_lane_miss_seen
hierarchy -top akm_lane_miss_seen
proc
flatten
memory_map
rename -hide w:u_flat.u_miss.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The running flags of the miss queue and of the wrapper, and the gated
# alloc_valid, stay inside the partitions that read them. One step from any state cannot tie them
# together, so the partitions that sat leaves open go to sby, which starts
# from the state that one reset cycle leaves behind.
[match *]
gold-nomatch u_flat.u_miss.running
gold-nomatch lane_running
gold-nomatch alloc_valid_lane
gold-nomatch u_flat.alloc_valid
gold-nomatch u_flat.u_miss.alloc_valid
gold-nomatch u_flat.u_miss.alloc_ready
gold-nomatch u_flat.alloc_ready
gold-nomatch alloc_ready

[collect *]
group *replay_req*
group *alloc_req*
group *held_data*
group *u_data_ram.rdata*
group *u_data_ram.wdata*
# One group per RAM word (? stands for the brackets), which halves the
# processor time of a single group for the whole array
group *memory?0?*
group *memory?1?*
group *memory?2?*
group *memory?3?*
group *memory?4?*
group *memory?5?*
group *memory?6?*
group *memory?7?*
group *entry*
group *page*
group *remap*
group *busy*

# Every other register is matched, so one step of induction decides the rest
[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 3

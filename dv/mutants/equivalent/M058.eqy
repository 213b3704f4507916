# M058 changes the replay index that the lane's miss queue drives while no
# pending request is ready. The index is used only under replay_load, which
# needs a ready request, and the data RAM reads it only under the same enable.
# We leave the index, the RAM read port and the two enables unmatched, so
# every partition that reads them recomputes them from the matched registers
# instead of taking them as free inputs. The RAM is mapped to flops because
# the eqy partitioner crashed on its memory cell, the wires of slang's unnamed
# blocks are hidden so that they are not matched, and the wide buses are
# grouped so that the proof runs as about 150 partitions instead of 3,000.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/pkg/akm_remap_if.sv gold/rtl/lane/akm_lane_pkg.sv gold/rtl/lib/akm_ram_1r1w.sv gold/rtl/lane/akm_lane_miss.sv gold/dv/mutants/equivalent/akm_lane_miss_flat.sv --top akm_lane_miss_flat
hierarchy -top akm_lane_miss_flat
proc
flatten
memory_map
rename -hide w:u_miss.$*
opt_clean

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/pkg/akm_remap_if.sv gate/rtl/lane/akm_lane_pkg.sv gate/rtl/lib/akm_ram_1r1w.sv gate/rtl/lane/akm_lane_miss.sv gate/dv/mutants/equivalent/akm_lane_miss_flat.sv --top akm_lane_miss_flat
hierarchy -top akm_lane_miss_flat
proc
flatten
memory_map
rename -hide w:u_miss.$*
opt_clean

[match *]
gold-nomatch u_miss.replay_index
gold-nomatch u_miss.u_data_ram.raddr
gold-nomatch u_miss.replay_found
gold-nomatch u_miss.replay_load
gold-nomatch u_miss.u_data_ram.re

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

# Every register is matched, so one step of induction decides each partition
[strategy sat]
use sat
depth 1

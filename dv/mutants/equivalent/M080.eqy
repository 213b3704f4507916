# M080 resets the second-stage memory request of the copy path to all ones
# instead of zero. The request is pushed into the memory queue only while the
# second stage is valid, which is reset to zero in the same branch, and every
# field of it is loaded again on the first cycle out of reset. We compare the
# two copy paths through a wrapper with flat ports (akm_mig_copy_flat.sv),
# with the stage and its request unmatched so that the partitions that read
# them recompute them. Both designs start from all-zero flops, from which
# one reset cycle reaches the state that reset leaves in either, and sby
# proves the rest by induction. The copy buffer RAM is a black box, because its inputs do
# not depend on the changed register and it would add 64K flops to the proof.
# The queue's memory is mapped to flops and the wires of slang's unnamed
# blocks are hidden, as in M058, because the partitioner crashes otherwise.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/mig/akm_mig_pkg.sv gold/rtl/lib/akm_fifo.sv gold/rtl/lib/akm_rr_arb.sv gold/rtl/lib/akm_ram_1r1w.sv gold/rtl/pkg/akm_mem_if.sv gold/rtl/mig/akm_mig_copy.sv gold/dv/mutants/equivalent/akm_mig_copy_flat.sv --top akm_mig_copy_flat --blackboxed-module akm_ram_1r1w
hierarchy -top akm_mig_copy_flat
proc
flatten
memory_map
rename -hide w:u_copy.$*
opt_clean
setundef -zero -init

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/mig/akm_mig_pkg.sv gate/rtl/lib/akm_fifo.sv gate/rtl/lib/akm_rr_arb.sv gate/rtl/lib/akm_ram_1r1w.sv gate/rtl/pkg/akm_mem_if.sv gate/rtl/mig/akm_mig_copy.sv gate/dv/mutants/equivalent/akm_mig_copy_flat.sv --top akm_mig_copy_flat --blackboxed-module akm_ram_1r1w
hierarchy -top akm_mig_copy_flat
proc
flatten
memory_map
rename -hide w:u_copy.$*
opt_clean
setundef -zero -init

[match *]
gold-nomatch u_copy.second
gold-nomatch u_copy.second_req
gold-nomatch u_copy.push_req

# One partition, so that eqy starts one proof instead of one per output bit
[collect *]
group *

# sby stops in Yosys on count_id(cell->name) == 0 for the grouped partition,
# as in M058, so sat proves it by induction over three steps
[strategy sat]
use sat
depth 3

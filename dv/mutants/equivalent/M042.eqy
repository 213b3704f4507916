# M042 resets the lookup's registered slot numbers to all ones instead of zero.
# A lane uses the slot number only for a write that hit, and the hit flags are
# reset to zero in the same branch, so we compare the two lookups as a lane sees
# them (slot masked by hit) from the state that one reset cycle leaves behind.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/mig/akm_mig_lookup.sv gold/dv/mutants/equivalent/akm_mig_lookup_seen.sv --top akm_mig_lookup_seen
hierarchy -top akm_mig_lookup_seen
proc
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/mig/akm_mig_lookup.sv gate/dv/mutants/equivalent/akm_mig_lookup_seen.sv --top akm_mig_lookup_seen
hierarchy -top akm_mig_lookup_seen
proc
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Keep the raw hit and slot registers inside one partition
[match *]
gold-nomatch hit
gold-nomatch slot
gold-nomatch u_lookup.*

# One partition, so that eqy starts one proof instead of one per output bit
[collect *]
group *

[strategy sby]
use sby
depth 5

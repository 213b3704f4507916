# M101 resets the snoop opcode register toward the host to one instead of
# zero. The host reads the opcode only while tx_snp_valid is set, which is
# reset to zero in the same branch, and the opcode is loaded with every snoop
# sent. So we compare the two snoop senders as the host sees them (opcode
# masked by valid), from the state that one reset cycle leaves behind. The
# snoop data RAM is mapped to flops and the wires of slang's unnamed blocks
# are hidden, as in M058, because the partitioner crashes otherwise.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/lib/akm_fifo.sv gold/rtl/lib/akm_rr_arb.sv gold/rtl/lib/akm_ram_1r1w.sv gold/rtl/host/akm_host_snoop.sv gold/dv/mutants/equivalent/akm_host_snoop_seen.sv --top akm_host_snoop_seen
hierarchy -top akm_host_snoop_seen
proc
flatten
memory_map
rename -hide w:u_snoop.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/lib/akm_fifo.sv gate/rtl/lib/akm_rr_arb.sv gate/rtl/lib/akm_ram_1r1w.sv gate/rtl/host/akm_host_snoop.sv gate/dv/mutants/equivalent/akm_host_snoop_seen.sv --top akm_host_snoop_seen
hierarchy -top akm_host_snoop_seen
proc
flatten
memory_map
rename -hide w:u_snoop.$*
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Keep the raw opcode register inside the partition of the masked output
[match *]
gold-nomatch tx_snp_opcode
gold-nomatch u_snoop.tx_snp_opcode

# The sender's own outputs form one small group, in which the valid register
# is not cut from the opcode, and the wide state goes into a few groups so
# that eqy does not start one proof per bit. The sby strategy is a
# fallback for partitions that sat leaves open
[collect *]
group *tx_snp*
group *u_data_ram.rdata*
# One group per RAM word, as in M058 (the last one takes words 10 to 15)
group *memory?0?*
group *memory?1?*
group *memory?2?*
group *memory?3?*
group *memory?4?*
group *memory?5?*
group *memory?6?*
group *memory?7?*
group *memory?8?*
group *memory?9?*
group *memory?1??*
group *entry*
group *stage*
group *finished*
group *sdat*
group *done*

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 3

# M093 widens the cast of the probe reserve in the request admission check
# from REPLAY_COUNT_W + 1 to REPLAY_COUNT_W + 2 bits. The sum beside it is at
# most 3 + 4, far below either width, so the comparison cannot change. S0 is
# combinational, so one partition and one step decide it.
# The mutant runner links gold to the repository and gate to the mutated copy.

[gold]
read_slang gold/rtl/pkg/akm_pkg.sv gold/rtl/bank/akm_bank_pkg.sv gold/rtl/bank/akm_bank_pick.sv --top akm_bank_pick
hierarchy -top akm_bank_pick
proc
flatten

[gate]
read_slang gate/rtl/pkg/akm_pkg.sv gate/rtl/bank/akm_bank_pkg.sv gate/rtl/bank/akm_bank_pick.sv --top akm_bank_pick
hierarchy -top akm_bank_pick
proc
flatten

[collect *]
group *

[strategy sat]
use sat
depth 1

// Lint waivers for Verilator. Every waiver carries its reason on the line above.
`verilator_config

// The package defines every size and encoding once. A few (line bytes,
// EXOKAY, the HBM frame and hotness entry totals) are read only by the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/akm_pkg.sv"

// FORCE_MACRO matters only in the layout build, which alone maps RAMs to macros
lint_off -rule UNUSEDPARAM -file "*rtl/lib/akm_ram_1r1w.sv" -match "*FORCE_MACRO*"

// Hash and field functions read only the address bits they hash
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/akm_lane_pkg.sv" -match "*function variable*"

// The lane routes a read on the destination's frame and in_hbm alone. Its
// tenant, bias and reserved bits belong to the remap entry the engine commits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_mig_lookup_if.sv" -match "*'dest'[31:23]*"

// The lane routes on frame, in_hbm and bias; the entry's tenant and reserved
// bits are for the migration engine and the frame allocator
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/akm_lane.sv" -match "*'tlb_entry'[31:24]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/akm_lane.sv" -match "*'replay_entry'[31:24]*"

// Occupancy of the GoAck and snoop-result queues is not needed, because room
// for them is reserved when the GO or the snoop is sent
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank.sv" -match "*'goack_queue_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank.sv" -match "*'snoop_done_queue_count'*"

// Page bias is used once bias flips exist; until then every page is served
// as host-biased
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_pipe.sv" -match "*'lane_rsp'[512]*"

// The decision does not need the S0 slot flag of the shared op struct
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_decide.sv" -match "*'op'[1]*"

// The op decision leaves replays, trackers and way probes to akm_bank_decide,
// so it reads neither those fields of the op nor the way-probe compares
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_decide_op.sv" -match "*'op'[*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_decide_op.sv" -match "*'lookup'[*"

// akm_bank_stages registers the whole S1 and S2 ops. The pipeline itself reads
// only the fields that the pick and the tracker and replay lookups need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_pipe.sv" -match "*'s1'[*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/akm_bank_pipe.sv" -match "*'s2'[*"

// Lint waivers for Verilator. Every waiver carries its reason on the line above.
`verilator_config

// The package defines every size once, including those of the tiering units
// (hotness table, candidate queue, migration slots) that are not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/akm_pkg.sv"

// Hash and field functions read only the address bits they hash
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/akm_lane_pkg.sv" -match "*function variable*"

// Hotness reports, accessed-bit reports, the in-flight page lookup and the
// table-write answers end at the top until the tiering units exist
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_hot_report_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_accessed_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_mig_lookup_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_shootdown_if.sv"

// The frame table and bitmap bases are read only by the frame allocator,
// which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/akm_cfg_if.sv" -match "*'cfg'[664:621]*"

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

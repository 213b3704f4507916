// Lint waivers for one layout wrapper at a time
`verilator_config
// A single unit uses only part of the shared packages and configuration
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/akm_cfg_if.sv"
// Each tiering unit drives only its own fields of the statistics interface
lint_off -rule UNUSEDSIGNAL -file "*/akm_tier_stat_if.sv"

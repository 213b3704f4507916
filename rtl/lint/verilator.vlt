// Lint waivers for Verilator. Every waiver carries its reason on the line above.
`verilator_config

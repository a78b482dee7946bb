`verilator_config
// Lint waivers for Verilator. Each waiver has its reason on the line above.

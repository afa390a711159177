`verilator_config

// Waivers, each with its reason, go below as lint_off lines limited by -file
// and -match.

`verilator_config
// Lint waivers for the RTL. Each lint_off needs a comment line above it
// giving the reason.

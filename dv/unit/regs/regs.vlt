`verilator_config
// The package serves every unit, so a single unit leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*/ud_pkg.sv"

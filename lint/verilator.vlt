`verilator_config
// Lint waivers for the RTL. Each lint_off needs a comment line above it
// giving the reason.
// At the layout size the widest descriptor field is 24 bits, so the top byte
// of a descriptor write is not used.
lint_off -rule UNUSEDSIGNAL -file "*/ud_regs_desc.sv" -match "*'wr_data_i'[31:24]*"
// The scheduler's backlog flags have no consumer outside ud_sched since every
// shared stage ranks by the queue flag. The top keeps the net because the
// testbench probe samples it.
lint_off -rule UNUSEDSIGNAL -file "*ud_top.sv" -match "*'backlogged'*"

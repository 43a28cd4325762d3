`verilator_config
// Lint waivers for the RTL. Each lint_off needs a comment line above it
// giving the reason.
// At the layout size the widest descriptor field is 24 bits, so the top byte
// of a descriptor write is not used.
lint_off -rule UNUSEDSIGNAL -file "*/ud_regs_desc.sv" -match "*'wr_data_i'[31:24]*"
// The scheduler's backlog and queue flags have no consumer outside ud_sched,
// because the stages behind it rank by the urgent bit that scoring requests
// carry. The top keeps the nets because the testbench probe samples them.
lint_off -rule UNUSEDSIGNAL -file "*ud_top.sv" -match "*'backlogged'*"
// The same holds for the queue flags.
lint_off -rule UNUSEDSIGNAL -file "*ud_top.sv" -match "*'queued'*"

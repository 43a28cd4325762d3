# Register file unit test

BUILD ?= build
REGS_DIR := $(BUILD)/regs_tb
REGS_SRC := rtl/ud_pkg.sv $(shell cat rtl/regs/regs.f) dv/unit/regs/tb_ud_regs.sv
REGS_VFLAGS := --binary --timing --assert -j 2 --quiet --x-initial unique --timescale 1ns/1ps \
	+incdir+dv/unit --top-module tb_ud_regs

.PHONY: test-regs lint-regs

test-regs: $(REGS_DIR)/Vtb_ud_regs
	@echo "Running tb_ud_regs"
	$(REGS_DIR)/Vtb_ud_regs +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet | tee $(REGS_DIR)/test.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(REGS_DIR)/test.log

$(REGS_DIR)/Vtb_ud_regs: $(REGS_SRC) dv/unit/ud_unit_check.svh dv/unit/regs/regs.mk
	@mkdir -p $(REGS_DIR)
	verilator $(REGS_VFLAGS) -Mdir $(REGS_DIR)/obj -o ../Vtb_ud_regs $(REGS_SRC) > $(REGS_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(REGS_DIR)/build.log; exit 1)

lint-regs:
	verilator --lint-only -Wall --top-module ud_regs dv/unit/regs/regs.vlt rtl/ud_pkg.sv \
		$(shell cat rtl/regs/regs.f)
	slang --top ud_regs rtl/ud_pkg.sv $(shell cat rtl/regs/regs.f)

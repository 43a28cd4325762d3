# Output unit test

BUILD ?= build
EGRESS_DIR := $(BUILD)/egress_tb
EGRESS_SRC := rtl/ud_pkg.sv rtl/common/ud_lowest_one.sv $(shell cat rtl/egress/egress.f) \
	dv/sva/ud_egress_sva.sv dv/unit/egress/tb_ud_egress.sv
EGRESS_VFLAGS := --binary --timing --assert -j 2 --quiet --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style +incdir+dv/unit --top-module tb_ud_egress

.PHONY: test-egress

test-egress: $(EGRESS_DIR)/Vtb_ud_egress
	@echo "Running tb_ud_egress"
	$(EGRESS_DIR)/Vtb_ud_egress +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet | tee $(EGRESS_DIR)/test.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(EGRESS_DIR)/test.log

$(EGRESS_DIR)/Vtb_ud_egress: $(EGRESS_SRC) dv/unit/ud_unit_check.svh dv/unit/egress/egress.mk
	@mkdir -p $(EGRESS_DIR)
	verilator $(EGRESS_VFLAGS) -Mdir $(EGRESS_DIR)/obj -o ../Vtb_ud_egress $(EGRESS_SRC) > $(EGRESS_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(EGRESS_DIR)/build.log; exit 1)

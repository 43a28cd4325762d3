# Scheduler unit test

BUILD ?= build
SCHED_DIR := $(BUILD)/sched_tb
SCHED_SRC := rtl/ud_pkg.sv rtl/common/ud_ram_1r1w.sv $(shell cat rtl/sched/sched.f) \
	dv/unit/sched/ud_sched_tb_pkg.sv dv/unit/sched/tb_ud_sched.sv \
	dv/sva/ud_sched_bank_sva.sv \
	dv/sva/ud_sched_queue_sva.sv \
	dv/sva/ud_sched_tenant_sva.sv
# Eight copies of the tenant compile faster as one module than inlined
SCHED_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -j 2 --x-assign unique --x-initial unique \
	-fno-inline --top-module tb_ud_sched

.PHONY: test-sched

# Extra seeds of single tests, as name:seed
SCHED_SEEDS := line_rate:3115

test-sched: $(SCHED_DIR)/Vtb_ud_sched
	@echo "Running tb_ud_sched"
	$(SCHED_DIR)/Vtb_ud_sched +verilator+seed+7 +verilator+rand+reset+2 | tee $(SCHED_DIR)/test.log
	@for run in $(SCHED_SEEDS); do \
	  echo "Running tb_ud_sched $$run"; \
	  $(SCHED_DIR)/Vtb_ud_sched +verilator+seed+7 +verilator+rand+reset+2 \
	    +TEST=$${run%%:*} +SEED=$${run##*:} | tee -a $(SCHED_DIR)/test.log; \
	done
	@test "$$(grep -Ec '^[0-9]+ passed, 0 failed$$' $(SCHED_DIR)/test.log)" = \
	  "$$(( $(words $(SCHED_SEEDS)) + 1 ))"

$(SCHED_DIR)/Vtb_ud_sched: $(SCHED_SRC) dv/unit/sched/sched.mk
	@mkdir -p $(SCHED_DIR)
	verilator $(SCHED_VFLAGS) -Mdir $(SCHED_DIR)/obj -o ../Vtb_ud_sched $(SCHED_SRC) \
		> $(SCHED_DIR)/build.log 2>&1 || (tail -n 40 $(SCHED_DIR)/build.log; exit 1)

# Reference model self-test

BUILD ?= build/ref
VERILATOR ?= verilator
SLANG ?= slang

REF_SRC := dv/ref/ref.f $(wildcard dv/ref/*.sv dv/ref/*.svh)
REF_BIN := $(BUILD)/ref_selftest/Vtb_ud_ref_selftest

.PHONY: test-ref lint-ref

$(REF_BIN): $(REF_SRC)
	$(VERILATOR) --binary --timing --assert -Wall -j 2 -f dv/ref/ref.f dv/ref/tb_ud_ref_selftest.sv \
	  --top-module tb_ud_ref_selftest --Mdir $(BUILD)/ref_selftest -o Vtb_ud_ref_selftest

# Run the self-test and fail unless its closing line counts no failure
test-ref: $(REF_BIN)
	cd $(BUILD) && $(abspath $(REF_BIN)) | tee ref_selftest.log
	grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/ref_selftest.log

lint-ref:
	$(VERILATOR) --lint-only --timing --assert -Wall -f dv/ref/ref.f dv/ref/tb_ud_ref_selftest.sv \
	  --top-module tb_ud_ref_selftest
	$(SLANG) -f dv/ref/ref.f dv/ref/tb_ud_ref_selftest.sv --top tb_ud_ref_selftest

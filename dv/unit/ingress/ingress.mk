# Ingress unit test

BUILD ?= build
INGRESS_OBJ := $(BUILD)/tb_ud_ingress
INGRESS_SOURCES := rtl/ud_pkg.sv \
	$(shell cat rtl/ingress/ingress.f) \
	dv/unit/ingress/ud_ingress_ref_pkg.sv \
	dv/unit/ingress/tb_ud_ingress.sv

.PHONY: test-ingress
test-ingress:
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
		--top-module tb_ud_ingress --Mdir $(INGRESS_OBJ) -o Vtb_ud_ingress $(INGRESS_SOURCES)
	$(INGRESS_OBJ)/Vtb_ud_ingress +verilator+rand+reset+2 +verilator+seed+11 \
		| tee $(INGRESS_OBJ)/test.log
	grep -q "^[0-9]* passed, 0 failed$$" $(INGRESS_OBJ)/test.log

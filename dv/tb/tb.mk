# Top-level testbench build and tests

BUILD ?= build
VERILATOR ?= verilator
NPROC := $(shell nproc)
TOP_JOBS ?= $(NPROC)
# Top-level tests run at once
TOP_PAR ?= $(NPROC)

# The model carries line and user coverage, and every test writes its coverage data next to its
# log, so that make coverage reads the data of make test instead of building and running again.
# COVERAGE=0 builds a model without coverage in its own folder.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
TOP_DIR := $(BUILD)/top
COV_FLAGS := --coverage-line --coverage-user
else
TOP_DIR := $(BUILD)/top-plain
COV_FLAGS :=
endif
LOG_DIR ?= $(BUILD)/logs
TOP_BIN := $(TOP_DIR)/Vud_tb_top

# Tests started ahead of the list because they run longest, so that none of them is left
# running alone at the end
TOP_FIRST ?= fairness_equal fairness_weighted random_line_rate isolation_burst overload_partial \
  isolation_load bucket

# Passed tests whose log, verdict and coverage data in this folder are newer than the model are
# taken as they are instead of run again
TOP_REUSE ?=

TOP_SOURCES := $(shell find rtl dv/ref dv/tb dv/cover dv/sva -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Low C++ optimization, because the full-size design takes a quarter of an hour at the default
TOP_FLAGS := --binary --timing --assert $(COV_FLAGS) -j $(TOP_JOBS) --output-groups 0 --output-split-cfuncs 1000 \
  --timescale 1ps/1ps --x-initial unique \
  --x-assign unique --top-module ud_tb_top -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Extra run-time options, for example +verilator+error+limit+100 to run past assertions
TOP_PLUSARGS ?=

# Test name and seed; a third field "onnx" also writes the independent-check file
TOP_TESTS := smoke:1 fields:1 ties:1 depth:1 dr1_back_to_back:1 random_line_rate:1 \
  random_line_rate:2:onnx latency:1 reset:1 truncated:1 bad_frame:1 \
  commit_reject:1 commit_race:1 throughput:1 isolation_burst:1 fault_feature:1 \
  truncated_reuse:1 fault_partition:1 fairness_equal:1 fairness_weighted:1 overload_partial:1 \
  isolation_load:1 isolation_seven:1 throughput_eight:1 throughput_four:1 commit_codes:1 write_guard:1 commit_type_race:1 \
  host_load:1 counters:1 bucket:1 reset_apb_setup:1 prefix_tie:1 prefix_early:1 truncated_paths:1 \
  dr6_close_sweep:1 bad_back_to_back:1 cancels_tenants:1 dr7_isolation_bad_frame:1 \
  jumbo_bad_close:1 host_claim_rows:1 host_claim_leaves:1 dr2_queue_race:1 backlog_timing:1 reset_ports:1 \
  review_load_window:1 review_claim_isolation:1 release_share:1 drop_order:1 claim_row_bound:1 \
  claim_leaf_bound:1 share_priority:1 throughput_straddle:1 throughput_straddle_eight:1 \
  reset_sweep:1 fault_leaf_pair:1

.PHONY: build-top test-top

build-top: $(TOP_BIN)

$(TOP_BIN): $(TOP_SOURCES)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(TOP_FLAGS) -f rtl/ud.f -f dv/ref/ref.f -f dv/tb/tb.f \
	  --Mdir $(TOP_DIR) -o Vud_tb_top > $(TOP_DIR)/build.log 2>&1 || \
	  { tail -40 $(TOP_DIR)/build.log; exit 1; }
	@echo "built $@"

test-top: build-top
	@TOP_PLUSARGS="$(TOP_PLUSARGS)" TOP_REUSE="$(TOP_REUSE)" TOP_FIRST="$(TOP_FIRST)" bash dv/tb/run_top.sh $(TOP_BIN) $(LOG_DIR) \
	  $(BUILD)/onnx_check.txt $(COVERAGE) $(TOP_PAR) $(TOP_TESTS)

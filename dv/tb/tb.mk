# Top-level testbench build and tests

BUILD ?= build
VERILATOR ?= verilator
NPROC := $(shell nproc)
TOP_JOBS ?= $(NPROC)
# Top-level tests run at once
TOP_PAR ?= $(NPROC)

# Tests named in TOP_COV_TESTS run on a model with line and user coverage and write their
# coverage data next to their log, so that make coverage reads the data of make test instead
# of running them again. The other tests run on a model without coverage, which runs them in
# well under half the time. COVERAGE=0 runs every test on the model without coverage.
COVERAGE ?= 1
TOP_COV_TESTS ?= $(TOP_TESTS)
COV_BIN := $(BUILD)/top/Vud_tb_top
PLAIN_BIN := $(BUILD)/top-plain/Vud_tb_top
LOG_DIR ?= $(BUILD)/logs

# Tests started ahead of the list because they run longest, so that none of them is left
# running alone at the end
TOP_FIRST ?= fairness_equal fairness_weighted random_line_rate isolation_burst overload_partial \
  isolation_load bucket

# Passed tests whose log, verdict and coverage data in this folder are newer than the model are
# taken as they are instead of run again
TOP_REUSE ?=

TOP_SOURCES := $(shell find rtl dv/ref dv/tb dv/cover dv/sva -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Low C++ optimization, because the full-size design takes a quarter of an hour at the default
TOP_FLAGS := --binary --timing --assert -j $(TOP_JOBS) --output-groups 0 --output-split-cfuncs 1000 \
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
  reset_sweep:1 fault_leaf_pair:1 throughput_noslot:1 throughput_noslot_seven:1 \
  throughput_noslot_leaf:1 throughput_slot_blocks:1 share_case_a:1 share_case_a_aligned:1 \
  share_case_b:1 share_case_b_beat:1 share_oversized_beat:1 claim_wheel_step:1 \
  share_commit_raise:1 share_token_close:1 share_burst_owners:1 share_leaf_pairs:1

# Split the list between the two models
ifeq ($(COVERAGE),1)
COV_RUNS := $(filter $(TOP_COV_TESTS),$(TOP_TESTS))
endif
PLAIN_RUNS := $(filter-out $(COV_RUNS),$(TOP_TESTS))

.PHONY: build-top test-top

build-top: $(if $(COV_RUNS),$(COV_BIN)) $(if $(PLAIN_RUNS),$(PLAIN_BIN))

$(COV_BIN): COV_FLAGS := --coverage-line --coverage-user
$(COV_BIN) $(PLAIN_BIN): $(TOP_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_FLAGS) $(COV_FLAGS) -f rtl/ud.f -f dv/ref/ref.f -f dv/tb/tb.f \
	  --Mdir $(@D) -o Vud_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }
	@echo "built $@"

test-top: build-top
	@TOP_PLAIN_BIN=$(PLAIN_BIN) TOP_PLAIN_RUNS="$(PLAIN_RUNS)" TOP_PLUSARGS="$(TOP_PLUSARGS)" \
	  TOP_REUSE="$(TOP_REUSE)" TOP_FIRST="$(TOP_FIRST)" bash dv/tb/run_top.sh $(COV_BIN) $(LOG_DIR) \
	  $(BUILD)/onnx_check.txt $(COVERAGE) $(TOP_PAR) $(TOP_TESTS)

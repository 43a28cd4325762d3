# Uppsala-DTE build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
TOP ?= ud_top
RTL_F ?= rtl/ud.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VENV ?= $(BUILD)/venv
NPROC := $(shell nproc)
MEM_GIB := $(shell awk '/^MemAvailable:/ { print int($$2 / 1048576) }' /proc/meminfo)
TEST_JOBS ?= $(shell n=$(NPROC); echo $$(( n < 4 ? 2 : n / 2 < 5 ? n / 2 : 5 )))
# Mutant rows run at once, at most one a core and one per 2 GiB of free memory
MUTANT_JOBS ?= $(shell n=$(NPROC) m=$$(( $(MEM_GIB) / 2 )); n=$$(( m < n ? m : n )); echo $$(( n < 1 ? 1 : n )))

# Compile Verilator models through ccache where it is installed. Every copy under the
# repository shares the cache, and the folder is left out of the hash, so a mutant copy
# compiles only the files that its line changes.
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

# Test fragments as file:target, the longest first because they run in
# parallel. An expected fragment that is missing fails the run. A fragment
# found under dv/unit runs even before it is listed.
FRAGMENTS_EXPECTED := \
  dv/tb/tb.mk:test-top \
  dv/unit/sched/sched.mk:test-sched \
  dv/unit/ingress/ingress.mk:test-ingress \
  dv/unit/regs/regs.mk:test-regs \
  dv/ref/ref.mk:test-ref
FRAGMENTS_FOUND := $(foreach mk,$(wildcard dv/unit/*/*.mk),$(mk):test-$(basename $(notdir $(mk))))
FRAGMENTS := $(FRAGMENTS_EXPECTED) $(filter-out $(FRAGMENTS_EXPECTED),$(FRAGMENTS_FOUND))
KNOWN_ISSUES := dv/known_issues.txt

# The top-level test list entry that writes the independent-check file
ONNX_TEST ?= random_line_rate:2:onnx
ONNX_FILE := $(BUILD)/onnx_check.txt

MUTANT_TIMEOUT ?= 900

.PHONY: help lint test elab coverage formal onnx-check onnx-run mutants mutants-draw mutants-add venv synth pnr gates clean

help:
	@echo "Targets, run from the repository root (output under BUILD=$(BUILD)):"
	@echo "  make lint          Verilator -Wall and slang on the shipped, reduced and layout builds"
	@echo "  make test          unit, model and top-level tests, then the onnxruntime check"
	@echo "  make elab          Yosys (read_slang) elaboration: latches, loops, undriven and multiple drivers"
	@echo "  make coverage      top-level tests with line coverage (reusing those of make test); 90% of RTL lines and branches"
	@echo "  make formal        SymbiYosys proofs under formal/, each must pass or fail as a listed known issue"
	@echo "  make onnx-check    top-level random test with +ONNX_DUMP, then dv/onnx/onnx_check.py"
	@echo "  make mutants       the mutant table dv/mutants/mutants.tsv, enabled units only (IDS=3,4 for some rows)"
	@echo "  make mutants-draw  draw the 30 mutants once (refuses when the table has rows)"
	@echo "  make mutants-add COUNT=n  append n newly drawn rows to the table"
	@echo "  make venv          Python environment with onnx and onnxruntime in $(VENV)"
	@echo "  make synth         Yosys to ASAP7, repair, OpenSTA: every unit and the whole top at full size (SYNTH_JOBS=n)"
	@echo "  make pnr           OpenROAD flow on each unit at the layout size (UD_LAYOUT), then the report check"
	@echo "  make gates         smoke test on the layout-size netlist, and its reset from X in Icarus"
	@echo "  make clean         remove $(BUILD)"
	@echo "Expected test fragments: $(FRAGMENTS_EXPECTED)"
	@echo "Known failing tests: $(KNOWN_ISSUES)"

# Lint
lint:
	@bash scripts/lint.sh "$(BUILD)/lint" "$(TOP)" "$(RTL_F)"

# Tests
test:
	@mkdir -p $(BUILD)/test
	@MAKE="$(MAKE)" TOP_COV_TESTS="$(COV_TESTS)" $(PYTHON) scripts/run_tests.py --build "$(BUILD)" \
	  --known $(KNOWN_ISSUES) --jobs $(TEST_JOBS) $(FRAGMENTS) onnx-check

# Elaboration
elab:
	@bash scripts/elab.sh "$(BUILD)/elab" "$(TOP)" "$(RTL_F)"

# Coverage of the RTL by a set of top-level tests. In make test these tests run on the
# coverage model and the others on the model without coverage.
COV_TESTS ?= smoke:1 fields:1 ties:1 depth:1 dr1_back_to_back:1 random_line_rate:1 latency:1 \
  reset:1 truncated:1 bad_frame:1 commit_reject:1 commit_race:1 throughput:1 isolation_burst:1 \
  fault_feature:1 truncated_reuse:1 fault_partition:1 bucket:1 commit_type_race:1 commit_codes:1 \
  dr6_close_sweep:1 truncated_paths:1 prefix_tie:1 jumbo_bad_close:1 drop_order:1 \
  fault_leaf_pair:1
coverage:
	@rm -rf $(BUILD)/logs-cov
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk test-top BUILD=$(BUILD) COVERAGE=1 \
	  LOG_DIR=$(BUILD)/logs-cov TOP_REUSE=$(BUILD)/logs TOP_TESTS="$(COV_TESTS)"
	@$(PYTHON) scripts/coverage_report.py --logs $(BUILD)/logs-cov --out $(BUILD)/coverage

# Proofs, at most one a core and one per FORMAL_GIB of free memory. The bounded egress
# and scheduler jobs take the most time, so they start first.
FORMAL_JOBS ?= $(NPROC)
FORMAL_GIB ?= 2
FORMAL_FIRST ?= ud_formal_egress_token ud_formal_egress ud_formal_tenant_drop_count \
  ud_formal_tenant_drops ud_formal_tenant_order
formal:
	@FORMAL_FIRST="$(FORMAL_FIRST)" FORMAL_GIB=$(FORMAL_GIB) \
	  bash scripts/formal.sh "$(BUILD)/formal" 900 $(FORMAL_JOBS)

# Independent check. With ONNX_REUSE=1 the file that test-top wrote in the
# same run is used as it is.
onnx-check:
	@if [ "$${ONNX_REUSE:-0}" = 1 ] && [ -s $(ONNX_FILE) ]; then \
	  echo "onnx-check: using $(ONNX_FILE) written by test-top in this run"; \
	else \
	  $(MAKE) --no-print-directory onnx-run; \
	fi
	@test -x $(VENV)/bin/python || { echo "onnx-check: no $(VENV), run make venv"; exit 1; }
	@$(VENV)/bin/python dv/onnx/onnx_check.py $(ONNX_FILE)

onnx-run:
	@echo "onnx-check: running $(ONNX_TEST) with +ONNX_DUMP"
	@rm -f $(ONNX_FILE)
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk test-top BUILD=$(BUILD) TOP_TESTS=$(ONNX_TEST)
	@test -s $(ONNX_FILE) || { echo "onnx-check: $(ONNX_FILE) was not written"; exit 1; }

venv:
	@echo "venv: creating $(VENV) with onnx, onnxruntime and numpy"
	@$(PYTHON) -m venv $(VENV)
	@$(VENV)/bin/python -m pip install --quiet --disable-pip-version-check onnx onnxruntime numpy
	@$(VENV)/bin/python -c "import onnx, onnxruntime, numpy; \
	  print('venv: onnx', onnx.__version__, 'onnxruntime', onnxruntime.__version__)"

# Mutation testing, on the top-level model without coverage that make test built
mutants:
	@MAKE="$(MAKE)" TOP_JOBS=2 TOP_PAR=2 COVERAGE=0 $(PYTHON) scripts/mutants_run.py \
	  --build "$(BUILD)/mutants" --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --top-model $(BUILD)/top-plain $(if $(IDS),--ids $(IDS))

mutants-draw:
	@$(PYTHON) scripts/mutants_draw.py --build "$(BUILD)/mutants-draw" --count 30

mutants-add:
	@test -n "$(COUNT)" || { echo "mutants-add: give COUNT=n"; exit 1; }
	@$(PYTHON) scripts/mutants_draw.py --build "$(BUILD)/mutants-draw" --count $(COUNT) --add

# Synthesis and timing at full size: the repeated bank and tenant on their own,
# every unit whole with them linked, then the whole top on the unit netlists
SYNTH_JOBS ?= 1

synth:
	@SYNTH_JOBS=$(SYNTH_JOBS) bash syn/synth_all.sh $(BUILD)/synth

# Layout of every unit at the layout size in the stock OpenROAD flow, outside
# CI. The whole top at that size is past what routes here, so the units are
# laid out one by one, the largest first. Run one flow at a time, because the
# detailed router of one unit peaks near 8 GB.
PNR_DIR ?= $(BUILD)/pnr
PNR_JOBS ?= 1
PNR_CORES ?= 4
PNR_UNITS ?= ud_sched ud_score ud_leafvec ud_egress ud_regs ud_cmp ud_ingress ud_decide

pnr:
	@bash syn/pnr.sh $(PNR_DIR) $(PNR_JOBS) $$(( $(PNR_CORES) / $(PNR_JOBS) )) $(PNR_UNITS)

# Gate-level checks on the flow's synthesized netlist, outside CI. Synthesis
# runs in its own folder, so that it never rewrites the files of a running layout.
GATES_DIR ?= $(BUILD)/gates
GATES_NETLIST := $(GATES_DIR)/flow/results/asap7/ud_top_layout/base/1_2_yosys.v

gates:
	@test -n "$${FLOW_HOME:-}" || { echo "gates: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATES_DIR)/flow
	@echo "gates: synthesizing in the flow, log in $(GATES_DIR)/flow/synth.log"
	@cd $(GATES_DIR)/flow && $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) NUM_CORES=$(PNR_CORES) synth >synth.log 2>&1 || \
	  { tail -30 synth.log; echo "gates: synthesis FAILED, see $(GATES_DIR)/flow/synth.log"; exit 1; }
	@bash syn/gates.sh $(GATES_NETLIST) $(GATES_DIR) 2

clean:
	rm -rf $(BUILD)

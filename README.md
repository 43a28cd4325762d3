# Uppsala-DTE

Uppsala-DTE is a multi-tenant decision-tree signal engine for a 25GbE
market-data port. It parses the messages packed in each UDP payload as the
bytes arrive, evaluates the tree ensembles of up to eight tenants on one
shared array of 256 comparators, and sends one decision record per
subscribed message to the order gateway. It is written in SystemVerilog
for ASAP7 at 390.625 MHz.

```
             64-bit AXI4-Stream (no backpressure)
  feed ──────────► ud_ingress ──keys──► ud_sched ──grants──► ud_cmp (8 banks x 32 rows x 32 lanes)
                        │                 ▲   │                 │ clear masks
                        │                 │   └─operand vectors─┘
                        │                 │                     ▼
                        │          admission           ud_leafvec (128 trees x 4 contexts)
                        │                 │                     │ exit leaves
                        ▼                 └────────────── ud_score (16 leaf sub-banks)
  APB4 ──────────► ud_regs                                      │ class sums
  AXI4 load ─────►   │  counters, faults, irq                   ▼
                     └──────────── ud_egress ◄──────────── ud_decide (top two, margin, fire)
                                      │
  decisions ◄─────────────────────────┘  64-bit AXI4-Stream, one record per beat
```

## Features

- Messages of a run-time layout: 16 types by 32 fields of 1 to 4 bytes,
  signed or unsigned, big- or little-endian, at any byte offset.
- QuickScorer evaluation as the bytes arrive: nodes are stored grouped by
  the landing order of their fields, false nodes clear bits of each
  tree's 64-bit leaf vector, and the exit leaf is the lowest set bit.
- 128 trees of depth up to six in 8,192 nodes, 16-bit leaves, up to eight
  output sums per tenant at 24 bits with saturation, top two classes and
  margin by a compare-and-swap network, and a fire rule.
- Big-endian fields that straddle a beat resolve a beat early when their
  leading bytes settle the compare (prefix passes, MSB-first compare).
- Eight tenants with four evaluation contexts and a 16-entry queue each,
  reserved wheel slots per bank, deficit round robin by weight for the
  rest, partition bounds on rows, tree slots and leaf words, and two model
  descriptors each with an atomic commit at a message boundary.
- Cancel records for every sent decision of a frame that closes bad, in
  order, per tenant, and per-tenant token buckets at the output.
- APB4 registers and a write-only AXI4 port for model tables.

The ports, record format, register map and load map are specified in
`doc/interface.rst`. The microarchitecture and latency budget are in
`doc/architecture.rst`, the test plan in `doc/verification.rst` and the
review findings in `doc/design_review.rst`. Software sees the block
through `sw/include/ud_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, Python 3 with onnx and onnxruntime, and GNU make. `.ci/run`
installs the Python packages into a virtual environment in the build
folder.

```
make lint      # Verilator -Wall and slang on the full, reduced and layout builds
make test      # unit and top-level tests, and the onnxruntime check
make elab      # Yosys reads the design and checks latches, loops and drivers
make coverage  # top-level tests with line coverage, 90% of RTL lines and branches
make formal    # SymbiYosys proofs under formal/
make mutants   # planted one-line faults against their catching tests
make synth     # Yosys and OpenSTA at ASAP7, unit by unit, then the reduced top
make pnr       # OpenROAD flow on each unit at the layout size, then the report check
make gates     # smoke test and reset from X on the layout-size netlist
```

The test command is `make test`. CI (`.ci/run`) runs lint, test, elab,
coverage, formal and mutants. `make synth`, `make pnr` and `make gates`
run outside CI, and need the OpenROAD flow scripts in `$FLOW_HOME`,
OpenROAD and Icarus Verilog.

## Measured results

Latency is counted in cycles from the feed beat that carries a message's
last referenced byte to `dec_tvalid`. Each figure comes from a top-level
test that `make test` runs on seed 1.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Latency, 32-tree model, eight rows in one bank waiting on the last beat | 24 cycles | 23 cycles (640 records) | `latency` |
| Isolation, alone and beside seven saturating tenants and a table load | alone + 2, records identical | 23 and 23 cycles, 716 records identical | `isolation_seven` |
| Isolation, alone and beside six saturating tenants, a bursting tenant and a table load | alone + 2, records identical | 23 and 24 cycles, 635 records identical | `isolation_load` |
| Isolation with the saturating tenants' frames closing bad (644 cancels) | alone + 2, records identical | 23, 23 and 23 cycles | `dr7_isolation_bad_frame` |
| Throughput, one tenant with 64 full rows, back-to-back 64-byte messages | zero drops | zero drops, 600 records | `throughput` |
| Throughput, eight tenants with 256-node models | zero drops | zero drops, 9,600 records | `throughput_eight` |
| Throughput, four tenants with 512-node models | zero drops | zero drops, 4,800 records | `throughput_four` |
| Fairness, weights 3:3:3:3 and 1:2:3:6, mixed row fill | within 5% of weight over 10,000-message windows | within 0.01% over five windows each | `fairness_equal`, `fairness_weighted` |
| Overload, 2,048 nodes in 106 rows per message (DR-9) | drops counted, tenant inside its share unchanged | 3,139 of 9,200 dropped and counted, 1,150 records identical to alone | `overload_partial` |
| Prefix resolution, leading bytes that settle every compare | a beat early | 3 cycles earlier than tied bytes, with two idle cycles before the last beat | `prefix_early` |
| Model loads and commits under traffic | other tenants unchanged | 1,123 records a tenant identical, worst latency 22 with and without loads | `host_load` |
| One tenant, random 32-tree model, random messages at line rate | every record matches | 2,122 records matched | `random_line_rate` |
| Reference model against onnxruntime | exact sums | 2,142 vectors equal | `onnx-check` |

The last `make test`, in a clean-clone run of `.ci/run`, ended with
`536 passed, 0 failed`: the 40 top-level tests, the unit and model
suites, and 2,142 vectors of the onnxruntime check.

`make coverage` measured 98.1% of RTL lines (2,123 of 2,164) and 97.8% of
branches (1,295 of 1,324) over 17 top-level tests, as Verilator counts
them. `make formal` proves the exit-leaf finder, the top-two network and
the cancel drain (see the test plan). `make mutants` kills 28 of the 30
planted faults in `dv/mutants/mutants.tsv`. The other two are waived and
proved equivalent at the reduced size.

Synthesis uses Yosys with `read_slang` to ASAP7 RVT cells, OpenROAD
`repair_design` for slew and capacitance, and OpenSTA at the slow corner
for setup and the fast corner for hold, before placement, with ideal
clocks and no wire load, at 2.56 ns. RAMs are fakeram and fakeregfile
macros. Input ports are timed in groups of 1,000, because OpenSTA slows
down badly with tens of thousands of constrained inputs. The comparator
array is timed as one of its eight identical banks (`ud_cmp_bank`),
because the whole array did not finish.

| Top | Size | Cells | Setup slack (ps) | Hold slack (ps) | Run |
|---|---|---|---|---|---|
| `ud_ingress` | full | 75,257 | +644 | +39 | without repair |
| `ud_sched` | full | 686,589 | -2,044 | +36 | before this build's changes |
| `ud_sched_tenant` | one of eight | 75,847 | -555 | +31 | without repair, hierarchy kept |
| `ud_cmp_bank` | one of eight | 117,989 | +590 | +31 | with repair |
| `ud_leafvec` | full | 221,558 | +1,013 | +36 | without repair |
| `ud_score` | full | 90,446 | +419 | +39 | without repair |
| `ud_decide` | full | 5,085 | +470 | +49 | without repair |
| `ud_egress` | full | 94,201 | +164 | +37 | without repair |
| `ud_regs` | full | 126,188 | +774 | +37 | without repair |
| `ud_top` | reduced (`UD_REDUCED`) | 517,249 | +513 | +1 | with repair |

The largest submodules, in generic Yosys gates before mapping (the
`submodules.txt` report that `syn/synth.sh` writes), measured before this
build's scheduler changes:

| Unit | Gates | Largest parts |
|---|---|---|
| `ud_cmp` (eight banks) | 749,947 | field muxes 293,632, bank logic 186,740, vector muxes 138,240, leaf masks 67,328, lanes 59,904 |
| `ud_sched` | 627,157 | tenants 236,312, row windows 191,632, queues 150,416, bank arbiters 19,000 |
| `ud_leafvec` | 408,784 | leaf-vector flops and merge 405,856, finders 2,928 |
| `ud_regs` | 107,664 | commit check 32,888, descriptors 20,720, tenant registers 17,840 |
| `ud_ingress` | 71,597 | field extractors 41,280, parser 30,317 |
| `ud_egress` | 70,141 | queues and arbiter 40,045, cancels 24,040, finders 6,056 |
| `ud_score` | 69,061 | leaf banks 31,196, control 27,685, sums 10,148 |
| `ud_decide` | 5,712 | control 2,601, top-two 1,884 |

Since then the scheduler's queue and context loads shrank a tenant from
88,002 to 75,847 mapped cells.

Every figure comes from `syn/synth.sh`, which `make synth` calls for each
top. Rows marked "without repair" were run before the repair step was
added and have not been repeated.

## Layout

`make pnr` runs the stock OpenROAD flow from `syn/config.mk` and
`syn/ud.sdc`. The top is far past the 40,000 cells that route here, even
at the layout size, so each unit is laid out on its own at the layout
size (`UD_LAYOUT`, selected with `UD_UNIT`). The layout size keeps every
width and has two banks of four rows of four lanes, four tree slots, two
tenants with two contexts and an eight-entry queue each, four message
types of four fields, eight classes, 64 leaf words and four output
records. At that size the flow's synthesis maps the whole top to 98,028
cells (`make gates`), which is why it is not laid out whole.

Every unit is constrained alike: one clock of 2.56 ns, setup at the slow
corner (WC), hold at the fast corner (BC), and input and output delays of
5% (minimum) and 30% (maximum) of the period on every port. The reset is
asserted asynchronously and released in step with the clock, because its
release is synchronized upstream. In the flow its release is timed like
any input, by the recovery and removal checks of every flop, once the
resizer has built the reset tree after placement. The synthesis runs of
`syn/synth.sh` have no reset tree, so they cut the reset path.

After the flow, `syn/pnr_check.py` prints each unit's figures from the
flow's reports and fails on a missing report or figure, an unrouted net,
a router DRC violation, or a negative slack or TNS at either corner.

`ud_sched`, the largest unit, passed every check of `make pnr`:

| Unit | Cells | Cell area (µm²) | Macros | Utilization | WC setup (ps) | BC hold (ps) | WC hold (ps) | Route DRC | Unrouted nets | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `ud_sched` | 26,141 | 3,196 | 16 (1,634 µm²) | 39.2% | +233.5 | +5.0 | +58.1 | 0 | 0 | 128 min of steps, 2 threads | 8.75 GiB |

The run time is the sum of the flow's steps on a busy machine, and the
peak memory is that of the detailed router, so `make pnr` runs one flow
at a time. The other units have not been laid out yet.

`make gates` synthesizes the top at the layout size in the flow and
checks its netlist twice. The smoke test runs in Verilator with the
PDK's combinational cell models. Its flip-flops use the plain models in
`dv/gates`, because Verilator does not read the PDK's UDP tables. The
reset check (`dv/gates/ud_gates_reset.v`) runs in Icarus with the PDK's
RVT cell models, starts with every flop and RAM word unknown and the
data inputs unknown, and requires every valid, ready, APB and AXI
response and `irq` to be known from the first clock edge in reset to 64
cycles after it. The fakeram and fakeregfile macros use the models in
`dv/gates` in both runs.

`make gates` passed on the 98,028-cell netlist. The smoke test matched
its 8 records in the same cycles as the RTL run, and the reset check
found every control output known in each checked cycle. With the reset
held high instead, the same check fails in every cycle.

## Known issues

Each line is a feature not yet built, a target not yet met or measured,
or a weakness found by a test, a probe or by reading the design.

- Timing: the scheduler does not meet 2.56 ns. A tenant timed alone
  (`ud_sched_tenant`, hierarchy kept) misses by 555 ps after two rounds
  of fixes (from -1,407 ps), on the queue RAM write enable through the
  pop and occupancy logic, and its score request and readiness outputs
  follow at -448 and -214 ps. The whole `ud_sched` has not been timed
  since these changes, and its last figure (-2,044 ps) predates them.
  The reduced top, which holds the same tenant logic for two tenants,
  meets 2.56 ns after repair (+513 ps setup, +1 ps hold), so the tenant
  figure may mostly reflect unbuffered nets, but that has not been shown
  at full size.
- The whole eight-bank `ud_cmp` has not been synthesized and timed; one
  bank has. The design is near two million cells at full size, far past
  what the flow lays out here.
- `make pnr` has passed for `ud_sched` only. The other seven units have
  not been laid out. Hold at the fast corner met by 5 ps in `ud_sched`,
  laid out before `HOLD_SLACK_MARGIN` was set.
- The top is laid out unit by unit at the layout size, so the paths
  between units are checked only against the port budgets of the SDC,
  not as placed and routed paths.
- `ud_sched_rows` reads a 32-to-1 mux of 32-bit row masks per port and
  bank, which dominates the scheduler's cell count; sharing one table
  read per bank was not done.
- A straddling row of a tenant inside its share now takes up to two bank
  cycles per message (its prefix pass and a redundant full pass). Both
  count in `ROWS` and `COMPARES`.
- The test plan's cover points are not instrumented as cover properties,
  so the coverage run counts lines and branches only.
- No test makes a host write wait 256 cycles, so the forced node and leaf
  write claims are checked only by assertions and, for leaf writes, by a
  probe that is not in the suite.
- The cycle in which backlog is sampled for a grant is not written in the
  specification.
- Commit checks cannot check leaf ranges, because the tree table is not
  read at commit. Leaf addresses are checked at run time only.
- The scheduler's unit test shows banks idle while a queued message has a
  ready row but no free context, at eight-tenant full load. Such a row
  cannot be granted without a context, and no message is dropped.
- `ud_sched_tenant.sv` holds 560 lines of logic in 763 lines, near the
  size limit of the house style.
- The two waived mutants are proved equivalent at the reduced size only
  (`scripts/mutant_proof.sh`, outside CI).

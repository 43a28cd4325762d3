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
make lint      # Verilator -Wall and slang on the full and reduced builds
make test      # unit and top-level tests, and the onnxruntime check
make elab      # Yosys reads the design and checks latches, loops and drivers
make coverage  # top-level tests with line coverage, 90% of RTL lines and branches
make formal    # SymbiYosys proofs under formal/
make mutants   # planted one-line faults against their catching tests
make synth     # Yosys and OpenSTA at ASAP7, every unit and the whole top at full size
```

The test command is `make test`. CI (`.ci/run`) runs lint, test, elab,
coverage, formal and mutants. `make synth` runs outside CI.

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
(WC) for setup and the fast corner (BC) for hold, before placement, with
ideal clocks and no wire load, at 2.56 ns. RAMs are fakeram and
fakeregfile macros. Every unit is synthesized and timed whole at full
size. The comparator bank (`ud_cmp_bank`) and the scheduler tenant
(`ud_sched_tenant`) are synthesized once each. `ud_cmp` and `ud_sched`
keep them as black boxes, and their netlists are linked eight times for
repair and timing. The eight banks differ only in the bank number that
selects host row writes and forms the upper fault-address bits, and the
eight tenants only in the constant tenant field of the score tag, so bank
0 and tenant 0 stand for all eight.

The whole top is timed by linking the repaired unit netlists under
`ud_top` in OpenSTA, with the top's own port delays. It is the only run
that times the paths between units. The top's own logic (one gate) is
not repaired, because OpenROAD cannot link the units as black boxes. The
top is timed one corner a run to save memory.

OpenSTA makes one tag per input delay, and its search slows down with the
square of the number of constrained inputs (`ud_cmp` has 28,909).
`syn/sta.tcl` therefore moves the loads of every data input onto one new
port that carries the input delay. Inputs are ideal drivers and there is
no wire load, so each load keeps its arrival and slew. On
`ud_sched_tenant` this gives the same worst slacks as timing the inputs in
groups of 1,000 (-80.6 ps setup, +30.8 ps hold), in 2 instead of 16
minutes.

| Top | Size | Cells | Setup slack (ps, WC) | Hold slack (ps, BC) | Peak memory | Run time | Target |
|---|---|---|---|---|---|---|---|
| `ud_ingress` | full | 74,821 | +621.7 | +40.2 | 0.55 GiB | 17 min | `make synth` |
| `ud_sched` | full, eight tenants linked | 621,507 | -335.4 | +19.1 | 3.27 GiB | 35 min | `make synth` |
| `ud_sched_tenant` | one of eight | 70,765 | -80.6 | +30.8 | 0.61 GiB | 5 min | `make synth` |
| `ud_cmp` | full, eight banks linked | 943,915 | +606.8 | +30.8 | 4.05 GiB | 35 min | `make synth` |
| `ud_cmp_bank` | one of eight | 117,989 | +589.7 | +30.8 | 0.80 GiB | 7 min | `make synth` |
| `ud_leafvec` | full | 222,759 | +987.7 | +36.0 | 1.39 GiB | 41 min | `make synth` |
| `ud_score` | full | 89,856 | +296.4 | +41.1 | 0.58 GiB | 13 min | `make synth` |
| `ud_decide` | full | 5,075 | +412.6 | +49.6 | 0.27 GiB | 2 min | `make synth` |
| `ud_egress` | full | 94,338 | +137.9 | +36.5 | 0.59 GiB | 18 min | `make synth` |
| `ud_regs` | full | 126,045 | +770.9 | +37.3 | 0.80 GiB | 10 min | `make synth` |
| `ud_top` | full, eight units linked | 2,178,317 | -730.8 | +19.1 | 7.13 GiB | 28 min | `make synth` |

Cells are leaf instances after repair, RAM macros included, as OpenSTA
counts them. `make synth` runs the bank and the tenant first, then the
units, SYNTH_JOBS at a time (one by default), and the top last. The
figures come from runs of `syn/synth.sh` made in that order with the
arguments that `make synth` gives it, while seven other jobs shared the
eight cores, which lengthened the run times.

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
top. `syn/config.mk` sets up the stock OpenROAD flow at the reduced size.
Layout has not been run.

## Known issues

Each line is a feature not yet built, a target not yet met or measured,
or a weakness found by a test, a probe or by reading the design.

- Timing: the whole top misses 2.56 ns by 731 ps at WC (`make synth`).
  Two units have failing endpoints. In `ud_score` 6,146 fail, the worst
  on paths from scheduler registers through the score request into its
  job registers. The scheduler's side of such a path takes about
  2,080 ps, over its 70% share of the period, and the side in `ud_score`
  about 1,200 ps, inside its share. In `ud_sched` 12,126 fail by up to
  282 ps, the worst on a path from a register in `ud_regs`.
- Timing: the scheduler does not meet 2.56 ns on its own either. Timed
  whole, with eight tenants linked, it misses by 335 ps on a path from the
  tenant configuration input through tenant 0's readiness and a bank
  arbiter into a head-row mask register of tenant 2. A tenant timed alone
  misses by 81 ps from its model-slot input.
- The unit constraints give 30% of the period to inputs and 30% to
  outputs, so a path with logic on both sides of a unit boundary can take
  up to 140% of the period and still pass both unit runs. Only the top
  run times such paths.
- Nets between units are not repaired. A unit output that drives several
  units, and the top's own gate, keep the sizing of the unit runs.
- The linked `ud_cmp` and `ud_sched` use the netlists of bank 0 and
  tenant 0 for all eight. The row-write select of bank b compares the
  bank field with b instead of 0, which changes the input polarity of one
  gate on a path with +590 ps slack. This was read from the source and
  from the elaborated banks 0 and 5, and has not been timed bank by bank.
- The design holds 2,178,317 cells at full size, far past what the flow
  lays out here, and `make pnr` does not exist yet.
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

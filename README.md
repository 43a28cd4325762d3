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
yices and bitwuzla, Python 3 with onnx and onnxruntime, and GNU make.
`.ci/run` installs the Debian and Python packages it uses (ccache, and a
virtual environment with onnx and onnxruntime in the build folder).
`make synth`, `make pnr` and `make gates` also need the OpenROAD flow
scripts in `$FLOW_HOME` with the ASAP7 platform, OpenSTA and Icarus
Verilog.

```
make lint      # Verilator -Wall and slang on the full, reduced and layout builds
make test      # unit and top-level tests, and the onnxruntime check
make elab      # Yosys reads the design and checks latches, loops and drivers
make coverage  # lines, branches and cover points of the top-level tests
make formal    # SymbiYosys proofs under formal/
make mutants   # planted one-line faults against their catching tests
make synth     # Yosys and OpenSTA at ASAP7, every unit and the whole top at full size
make pnr       # OpenROAD flow, unit by unit at the layout size (UD_LAYOUT)
make gates     # layout-size netlist: smoke test, and reset from X in Icarus
```

The test command is `make test`. CI (`.ci/run`) runs lint, test, elab,
coverage, formal and mutants, and prints the time of each. `make test`
runs every top-level test once. The tests that `make coverage` reads
(`COV_TESTS`) run on a model built with line and user coverage, and
`make coverage` reads their data instead of running them again. The
other tests run on a second model without coverage, which runs a test in
less than half the time (46 s of CPU against 109 s for
`random_line_rate`). `make mutants` takes that model from `make test`
and builds each mutant copy without coverage too, with one ccache shared
by every copy, so a copy compiles only the few files that its line
changes. `make formal` runs its jobs in parallel, at most one a core and
one per 2 GiB of free memory, the longest first. `make synth`, `make pnr`
and `make gates` run outside CI.

## Release status

This build is release 1.0. Every feature is in, and no data corruption
or hang is known. Every unit has passed `make pnr` on this build's RTL
and constraints, every unit and the whole top meet 2.56 ns in
`make synth`, and `make gates` passed on the layout-size netlist. The
targets not met are listed under known issues.

## Measured results

Latency is counted in cycles from the feed beat that carries a message's
last referenced byte to `dec_tvalid`. Each figure comes from a top-level
test that `make test` runs on seed 1.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Latency, 32-tree model, eight rows in one bank waiting on the last beat | 24 cycles | 22 cycles (640 records) | `latency` |
| Latency, 32-tree model, one-beat messages 8 or 9 cycles apart | 24 cycles | 22 cycles (648 records) | `review_load_window` |
| Latency, eight tenants at their share, line rate, a bad frame and two table loads | 24 cycles, records match the model | 22 cycles, 4,562 records matched, no drops | `release_share` |
| Isolation, alone and beside seven saturating tenants and a table load | alone + 2, records identical | 22 and 23 cycles, 716 records identical | `isolation_seven` |
| Isolation, alone and beside six saturating tenants, a bursting tenant and a table load | alone + 2, records identical | 22 and 24 cycles, 635 records identical | `isolation_load` |
| Isolation with the saturating tenants' frames closing bad (648 cancels) | alone + 2, records identical | 22, 22 and 22 cycles | `dr7_isolation_bad_frame` |
| Isolation beside forced host row writes under saturation | alone + 2, records identical | 22 and 22 cycles, 280 records identical, row writes answered 258 cycles after their W beat | `host_claim_rows` |
| Isolation beside forced host leaf writes to a sub-bank read in every cycle | alone + 2, records identical | 22 and 22 cycles, 280 records identical | `host_claim_leaves` |
| Row writes while every slot owner of the bank uses every cycle with an empty queue | answered within 320 cycles of the W beat, watched tenant alone + 2 | writes answered in 258 to 320 cycles, 512 records identical, 22 cycles against 17 alone (missed, see known issues) | `claim_row_bound` |
| Leaf writes while tenants inside their shares read the sub-bank in every cycle | answered within 318 cycles of the W beat, watched tenant alone + 2 | writes answered in 258 to 318 cycles, 512 records identical, 19 cycles against 17 alone | `claim_leaf_bound` |
| Drops in per-tenant order: bad frames, truncations, a fault and queue overflow under gateway stalls up to 1,511 cycles | records and counted drops a prefix of the subscribed messages at every record and counter poll | 0 order violations in 1,880 polls, 1,919 records and 2,750 drops, totals equal `SUBSCRIBED` | `drop_order` |
| Isolation of a tenant briefly backlogged by two arrived contexts, beside forced row writes at 16 of 16 phases (R4-1) | alone + 2, records identical | 20, 20 and 21 cycles, 768 records identical | `review_claim_isolation` |
| Throughput, one tenant with 64 full rows, back-to-back 64-byte messages | zero drops | zero drops, 600 records | `throughput` |
| Throughput, eight tenants with 256-node models | zero drops | zero drops, 9,600 records | `throughput_eight` |
| Throughput, four tenants with 512-node models | zero drops | zero drops, 4,800 records | `throughput_four` |
| Throughput, one tenant with 64 full rows and seven big-endian fields that straddle beats | zero drops | zero drops, 1,200 records, 424 prefix passes | `throughput_straddle` |
| Throughput, eight tenants with 256-node models and straddling fields | zero drops | zero drops, 9,600 records, 115 prefix passes | `throughput_straddle_eight` |
| Throughput, eight tenants without wheel slots, 256 nodes each in one full row a bank, 2,400 back-to-back 64-byte messages | zero drops | zero drops, 2,400 records, `dec_tvalid` high in every cycle from the first record to the last | `throughput_noslot` |
| Throughput, seven such tenants, 1,792 nodes a message | zero drops | zero drops, 2,100 records | `throughput_noslot_seven` |
| Throughput, eight tenants with depth-0 trees only, so that admission and output set the rate | zero drops | zero drops, 2,400 records, `dec_tvalid` high in every cycle | `throughput_noslot_leaf` |
| Throughput, eight 256-node tenants owning four consecutive slots of every bank | zero drops | zero drops, 2,400 records | `throughput_slot_blocks` |
| Isolation, eight tenants inside their shares with every field in the last beat, each owning a different slot in each bank | 24 cycles, alone + 2, records identical | 22 cycles alone, 29 shared, records identical (missed, see known issues) | `share_case_a` |
| Isolation, the same eight tenants each owning the same slots in every bank | 24 cycles, alone + 2, records identical | 15 to 22 cycles, equal alone and shared, records identical | `share_case_a_aligned` |
| Isolation, a 32-tree tenant inside its share beside seven oversized tenants that subscribe to every message, four random model sets | 24 cycles, alone + 2, records identical | 15 cycles alone and shared, records identical, none later than alone | `share_case_b` |
| Isolation, the same with one-beat messages 8 or 9 cycles apart | 24 cycles, alone + 2, records identical | 21 and 21 cycles, records identical, none later than alone | `share_case_b_beat` |
| Isolation, a 32-tree tenant inside its share with one-beat messages beside seven oversized slot owners that have caught up on a long frame, six random model sets | 24 cycles, alone + 2, records identical | 21 cycles alone and shared, 900 records identical, none later than alone | `share_oversized_beat` |
| Isolation of four tenants inside their shares, alone, beside four tenants without slots, after 28 forced row claims in banks 1 to 7, and alone again | 24 cycles, alone + 2, records identical | 22 cycles for each tenant in every step, records identical, writes answered 258 cycles after their W beat | `claim_wheel_step` |
| Isolation beside a tenant that commits from an oversized model to a fitting one while jobs on the old model are in scoring, 78 commit and message phases | 24 cycles, alone + 2, records identical | 21 cycles alone and shared, records identical, the case reached in 78 of 78 phases | `share_commit_raise` |
| Isolation beside seven fitting tenants whose two-message frames close bad, the close swept over 74 phases | 24 cycles, alone + 2, records identical | 21 cycles alone and shared, records identical, 974 tokens none urgent, 228 admitted within four cycles before the watched tenant's | `share_token_close` |
| Isolation of a 16-tree tenant inside its share beside seven fitting slot owners that each send two one-beat messages back to back, 200 rounds, four random model sets | 24 cycles, alone + 2, records identical | 22 cycles alone and shared, 800 records identical, none more than two cycles later | `share_burst_owners` |
| Isolation of four 32-tree tenants inside their shares on consecutive slots with two trees in every leaf sub-bank, and two 16-tree shapes | 24 cycles, alone + 2, records identical | 22 cycles for every tenant alone and together in all three shapes, 120 records each identical | `share_leaf_pairs` |
| Isolation of a tenant briefly backlogged by two arrived contexts, beside seven saturating tenants | records identical, none later than alone | 21 and 21 cycles, 720 records identical, none later than alone | `share_priority` |
| Fairness, weights 3:3:3:3 and 1:2:3:6, mixed row fill | within 5% of weight over 10,000-message windows | within 0.01% over five windows each | `fairness_equal`, `fairness_weighted` |
| Overload, 2,048 nodes in 106 rows per message (DR-9) | drops counted, tenant inside its share unchanged | 3,138 of 9,200 dropped and counted, 1,150 records identical to alone | `overload_partial` |
| Prefix resolution, leading bytes that settle every compare | a beat early | 3 cycles earlier than tied bytes, with two idle cycles before the last beat | `prefix_early` |
| Model loads and commits under traffic | other tenants unchanged | 1,123 records a tenant identical, worst latency 22 with and without loads | `host_load` |
| One tenant, random 32-tree model, random messages at line rate | every record matches | 2,122 records matched | `random_line_rate` |
| Resets of 1, 2 and 5 edges at every cycle offset from a message's last beat to its record, gateway ready and stalled | nothing from before a reset leaves or is counted, an access in the first cycle completes, later traffic decided as the model says | 102 resets, every output at its reset value at all 283 edges in reset, 4,613 checks passed | `reset_sweep` |
| Leaf reads of two tenants outside their leaf ranges in the same cycle and 1 to 3 cycles apart | each violating tenant faulted alone, others' records identical | both tenants latch cause 3 with their own address in every run, 740 checks passed | `fault_leaf_pair` |
| Reference model against onnxruntime | exact sums | 2,142 vectors equal | `onnx-check` |

A clean-clone run of `.ci/run` (empty HOME, eight cores, beside this
build's `ud_score` layout and the end of `make synth`) on this build's
RTL and tests passed in 3,271 s: lint 81 s, test 1,086 s, elab 111 s,
coverage 3 s, formal 333 s and mutants 1,638 s. Its `make test` ended
with `578 passed, 3 failed`, the three being the listed known issues
`bubble_one_beat`, `claim_row_bound` and `share_case_a`, over 70
top-level test runs, the unit, model and output-bench suites, and the
onnxruntime check. The run was not measured on two cores. An earlier
build's clean-clone run pinned to two cores took 139 s for lint and
3,717 s for test, and its CPU time put the whole run at 92 to 100
minutes or more on two idle cores.

`make coverage` measured 98.9% of RTL lines (2,424 of 2,450) and 98.3% of
branches (1,495 of 1,521) as Verilator counts them, and every one of the
53 cover properties of the test plan's cover points was hit, with no
waiver. `make formal` runs 15 SymbiYosys jobs (see the test plan), and
all 15 pass. `make mutants` runs the 30 planted faults of
`dv/mutants/mutants.tsv`. In the run above 28 were killed, the waived
row 2 survived, and row 7 survived as a listed known issue (see known
issues). Row 15 is caught by `reset_sweep`, whose check of every output
in reset sees the last record's class and flags on `dec_tuser`. The
waived row 2 is proved equivalent at the reduced size only, because the
full-size miter did not finish in an hour.

## Synthesis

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
`ud_top` in OpenSTA, with the top's own port delays, one corner a run to
save memory. It is the only run that times the paths between units. The
top's own logic is not repaired, because OpenROAD cannot link the units
as black boxes.

Each run reports two hold figures. The hold slack in the table below is
that of the paths that end at flops and macros, and a negative one fails
the run. The hold slack at output ports is printed beside it but does not
fail the run. Nothing repairs hold before placement, and a flop that
drives an output directly misses the output's hold budget (see Layout).
The layout flow repairs these paths after clock tree synthesis, and
`make pnr` fails on any that remain. The top's outputs have the same
budget as a unit's. They are outputs of `ud_egress` and `ud_regs`, whose
layouts meet it, and the whole-top run fails if a cell of the top itself
drives an output.

OpenSTA makes one tag per input delay, and its search slows down with the
square of the number of constrained inputs (`ud_cmp` has 28,909).
`syn/sta.tcl` therefore moves the loads of every data input onto one new
port that carries the input delay. Inputs are ideal drivers and there is
no wire load, so each load keeps its arrival and slew. On
`ud_sched_tenant` this gives the same worst slacks as timing the inputs in
groups of 1,000, in 2 instead of 16 minutes.

| Top | Size | Cells | Setup slack (ps, WC) | Hold slack (ps, BC) | Output hold slack (ps, BC, reported only) | Peak memory | Target |
|---|---|---|---|---|---|---|---|
| `ud_ingress` | full | 74,821 | +621.7 | +40.2 | -89.5 | 0.56 GiB | `make synth` |
| `ud_sched` | full, eight tenants linked | 687,073 | +162.9 | +19.1 | -89.5 | 3.78 GiB | `make synth` |
| `ud_sched_tenant` | one of eight | 68,681 | +130.2 | +36.9 | -88.1 | 0.63 GiB | `make synth` |
| `ud_cmp` | full, eight banks linked | 943,219 | +621.3 | +30.8 | -89.5 | 4.58 GiB | `make synth` |
| `ud_cmp_bank` | one of eight | 117,902 | +715.9 | +30.8 | -89.5 | 0.80 GiB | `make synth` |
| `ud_leafvec` | full | 283,431 | +971.7 | +36.0 | -89.5 | 1.76 GiB | `make synth` |
| `ud_score` | full | 369,026 | +79.7 | +27.3 | -89.5 | 1.92 GiB | `make synth` |
| `ud_decide` | full | 5,341 | +480.3 | +48.8 | -84.5 | 0.27 GiB | `make synth` |
| `ud_egress` | full | 118,323 | +60.7 | +36.2 | -89.5 | 0.73 GiB | `make synth` |
| `ud_regs` | full | 126,709 | +633.2 | +36.9 | -89.5 | 0.88 GiB | `make synth` |
| `ud_top` | full, eight units linked | 2,607,944 | +276.8 | +19.1 | -89.5 | 9.95 GiB | `make synth` |

Cells are leaf instances after repair, RAM macros included, as OpenSTA
counts them. Every row comes from one `make synth` run on this build's
final RTL (`SYNTH_JOBS=2`). The output hold slack is that of a flop that
drives an output port directly, with ideal clocks and no hold repair,
against the -128 ps minimum output delay, and the layouts repair it (see
Layout). The second leaf read of every sub-bank took `ud_score` from
223,054 to 369,026 cells: 64 leaf RAM macros instead of 32, and per-bank
partial sums that take four leaves a cycle instead of two. Its worst
path runs from the descriptor inputs through the adder-entry read of the
base scores, which the change did not touch, at +79.7 ps against +142.2
ps in the previous build's run. The second exit-leaf finder of every
sub-bank took `ud_leafvec` from 222,759 to 283,431 cells. The aligned
offers and the same-slots term of the fit check took `ud_sched` from
679,544 to 687,073 cells, and its worst path still starts at a
registered ingress input and runs through a tenant.

The inputs of `ud_sched` that come straight from flops of the sending
unit take a registered input budget of 500 ps (the ingress record from
`ud_ingress`, and the tenant settings and descriptors from `ud_regs`),
with the reason and the driving flops named in `syn/ud.sdc`. Every other
input keeps 30% of the period. The whole-top run fails unless each pin
given that budget is driven by one flop of the sending unit, through
inverters or buffers at most, and arrives within 400 ps. This build's
timing round took the row-window fault flag off the model-setting path
(the row window checks the feature mask registered in the cycle of the
row read), drove the model settings of `ud_regs` from their own flops,
kept the overflow hold of the drop order off the scoring request, and
replaced the chained increments that counted a context's passes in
flight with one population count per context, which took `ud_sched`
from -64.7 ps to +173.7 ps in this build's runs.

The largest parts of each unit, in generic Yosys gates before mapping
(the `submodules_summary.txt` report that `syn/synth.sh` writes). A
scheduler tenant reads each bank's row table once for both of its row
windows, where it once read it once per window, which took its row
windows from 25,504 to 14,304 gates. This build's three-row windows take
14,960.

| Unit | Gates | Largest parts |
|---|---|---|
| `ud_cmp` (eight banks) | 749,943 | lanes with their field muxes 353,536, bank logic 186,728, vector muxes 138,240, leaf masks 67,328 |
| `ud_sched`, before the row-table change | 747,661 | eight tenants 707,480 (each 88,435: row windows 25,504, queue 10,710), bank arbiters 19,288, row tables 10,212 |
| `ud_sched`, this build | 836,664 | eight tenants 674,896 (each 84,362: contexts 39,984, row windows 14,896, queue 10,522, issue 9,237), fit check 116,632, bank arbiters 19,328, row tables 10,212, urgency and alignment 1,330 |
| `ud_leafvec` | 443,568 | leaf-vector flops, merge and exit-leaf selects 437,712, finders 5,856 |
| `ud_regs` | 106,213 | eight tenants 82,000, global registers 17,414, load port 5,834 |
| `ud_ingress` | 71,597 | field extractors 41,280, parser 30,317 |
| `ud_egress` | 80,304 | queues and retirement 49,441, cancels and their finders 30,112, arbiter 751 |
| `ud_score` | 346,453 | leaf banks with per-job partial sums 195,316, control and job state 129,144, sums 10,223, leaf fault report 7,851, job ranking 3,855 |
| `ud_decide` | 5,788 | control 2,677, top-two halves 2,074, merge 1,037 |

Each row comes from the `make synth` run in the table above, except the
scheduler's row before the row-table change, which comes from the same
script on that build. In mapped cells the scheduler went from 621,507
before the row-table change to 594,090 after it, was 609,064 in the
previous build and is 679,544 in this one.

## Layout

`make pnr` runs the stock OpenROAD flow from `syn/config.mk` and
`syn/ud.sdc`. The top is far past the 40,000 cells that route here, even
at the layout size, so each unit is laid out on its own at the layout
size (`UD_LAYOUT`, selected with `UD_UNIT`). The layout size is the same
microarchitecture from the one configuration struct, with two banks of
four rows of four lanes, four tree slots, two tenants with two contexts
and an eight-entry queue each, four message types of four fields, eight
classes, 64 leaf words and four output records. At that size the flow's
synthesis maps the whole top to 115,971 cells (`make gates`), which is
why it is not laid out whole. Smaller tree-slot, class, queue or output
counts would need width changes in several units, which were not made.
At the layout size every address and field is packed by its counts:
`FIELD` at 0x1000 + 4·(4·y + f), rows at 0x08000 + 8·(4·b + r),
trees at 0x10000 + 8·(4·b + s), leaves at 0x20000 + 8·(64·(2·b + h) + w),
a row-header entry of a valid bit above a two-bit tree slot, and every
register field narrowed to the bits its count needs. The wheel keeps 32
slots a bank. Other addresses of the full map answer `pslverr` or SLVERR.

Every unit is constrained alike: one clock of 2.56 ns, setup at the slow
corner (WC), hold at the fast corner (BC), a maximum delay of 30% of the
period on every input and output, and a minimum delay of 5% on every
input and -5% on every output. Every unit assumes that its inputs hold
until 128 ps after the clock edge and guarantees the same at its outputs,
so a path from a flop of one unit to a flop of another meets hold at the
fast corner when both units are laid out alone. The whole top in
`make synth` times those paths directly, with ideal clocks. The reset is
asserted asynchronously and released in step with the clock, because its
release is synchronized upstream. In the flow its release is timed like
any input, by the recovery and removal checks of every flop, once the
resizer has built the reset tree after placement. The synthesis runs of
`syn/synth.sh` have no reset tree, so they cut the reset path.

After the flow, `syn/pnr_check.py` prints each unit's figures from the
flow's reports and fails on a missing report or figure, an unrouted net,
a router DRC violation, or a negative slack or TNS at either corner.

The table gives every unit's layout of this build's RTL and constraints
from `make pnr`, whose status `syn/pnr.sh` wrote after the flow exited 0,
and whose figures `syn/pnr_check.py` read from the flow's reports. The
flow repairs hold after clock tree synthesis and again after global
routing, with no margin except for `ud_decide`. Its outputs come straight
from flops under a short clock tree, and their fast-corner hold slack
fell by more than the repair's margin between global routing and the
final timing (-3.5 ps with no margin, -1.4 ps with 10 ps), so it is laid
out with a hold margin of 30 ps (`syn/config.mk`).

| Unit | Cells | Cell area (µm²) | Macros | Utilization | WC setup (ps) | BC hold (ps) | WC hold (ps) | Route DRC | Unrouted nets | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `ud_ingress` | 11,216 | 1,343 | 0 | 36.0% | +607.0 | +3.8 | +33.7 | 0 | 0 | 62 min, 2 threads | 4.17 GiB |
| `ud_decide` | 5,934 | 682 | 0 | 38.7% | +534.7 | +20.3 | +36.7 | 0 | 0 | 15 min, 2 threads | 2.38 GiB |
| `ud_sched` | 32,871 | 3,953 | 16 (1,634 µm²) | 38.9% | +529.5 | +10.3 | +57.4 | 0 | 0 | 95 min, 4 threads | 11.6 GiB |
| `ud_cmp` | 11,613 | 1,255 | 8 (545 µm²) | 37.6% | +712.2 | +12.7 | +20.2 | 0 | 0 | 63 min, 2 threads | 4.33 GiB |
| `ud_leafvec` | 10,490 | 1,363 | 0 | 37.9% | +1,005.6 | +7.5 | +26.4 | 0 | 0 | 51 min, 2 threads | 3.92 GiB |
| `ud_score` | 35,996 | 4,267 | 16 (2,809 µm²) | 37.2% | +398.1 | +37.5 | +83.4 | 0 | 0 | 111 min, 4 threads | 12.96 GiB |
| `ud_egress` | 15,733 | 2,220 | 0 | 37.4% | +436.1 | +0.0 | +0.0 | 0 | 0 | 65 min, 2 threads | 5.46 GiB |
| `ud_regs` | 19,919 | 2,481 | 0 | 40.7% | +710.3 | +21.1 | +29.3 | 0 | 0 | 65 min, 2 threads | 6.25 GiB |

The run time is the flow's wall time. The rows of `ud_sched`,
`ud_leafvec` and `ud_score` are this build's layouts of their changed
RTL. `ud_sched` ran with four threads beside one or two other flows,
`make synth` and tests, `ud_leafvec` with two threads beside the first
`ud_score` flow, which was stopped in detailed routing because the two
routers together came within 0.1 GiB of the machine's memory, and
`ud_score` again with four threads beside `make synth` and CI. The
other units' RTL did not change, so their layouts of the previous build
stand, with three flows of two threads each sharing the machine with
tests and synthesis. The peak memory is that of the largest flow step, so
`make pnr` runs one flow at a time by default.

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

`make gates` passed on this build's RTL, whose layout-size netlist has
115,971 cells. The smoke test matched its 8 records, and the reset check
found every control output known in each checked cycle. The testbench's
net probe is left out of the gate-level build, because the netlist has
no inter-unit nets. With the reset held high instead, the same reset
check fails in every cycle, which was tried on an earlier netlist.

## Known issues

Each line is a target not met, or a weakness found by a test, a proof, a
probe or by reading the design. Every feature is built.

- Timing: every unit meets 2.56 ns in `make synth`, but `ud_egress` only
  by 60.7 ps, because every output-queue entry carries a 32-bit overflow
  gap, and `ud_score` by 79.7 ps, on its adder-entry read of the base
  scores.
- Leaf memory: every leaf sub-bank keeps two copies of its RAM so that
  it can read two trees a cycle, because the ASAP7 fakeram macros have
  one port. That doubles the leaf RAM macros to 64, and every host leaf
  write goes into both copies.
- Layout: fast-corner hold slack at the unit outputs is small after
  layout, because every output must now hold 128 ps after the edge:
  +0.0 ps for `ud_egress` and +3.8 ps for `ud_ingress`. `ud_decide`, the
  smallest unit with the shortest clock tree, misses by 1.4 to 3.5 ps
  without a margin and is laid out with a 30 ps hold margin. The budget
  takes no account of the clock tree that joins the units at the top,
  which is not built here.
- CI time: the whole `.ci/run` took 3,271 s on eight cores beside a
  layout, and it has not been measured on two cores. From an earlier
  build's CPU time it needs 92 to 100 minutes or more on two idle cores,
  which leaves little of CI's two hours, and this build's top-level tests
  and mutants took longer than that build's.
- Isolation of tenants whose slots differ between banks (`share_case_a`):
  eight tenants that meet the other fit conditions, each owning one slot
  in eight of every bank but a different slot in each bank, finish every
  message in the same cycle. Their eight records are ready together, and
  the output sends one a cycle, so each tenant reaches 29 cycles against
  22 alone, with identical records. No arbitration fixes this at one
  record a cycle, so the fit rule asks a tenant inside its share to own
  the same slots in every bank (`share_case_a_aligned` meets both
  targets).
- Isolation under forced row writes (`claim_row_bound`): every row write
  is answered within the interface's 320 cycles, but when the slot owners
  of a bank use every one of its cycles, each forced claim moves all of
  their slots one cycle later for good. With four claims in one run the
  watched tenant reaches 22 cycles against 17 alone. A single-port node
  memory at full use cannot take a write without taking a cycle from
  some tenant, so the fit rule of the
  interface asks a tenant inside its share to leave one owned slot of
  each bank without a ready row in every 256 cycles. Restoring the
  wheel's phase in later idle cycles would confine the loss to one busy
  period and was not built.
- Isolation at the output after cancels (review row R9-6): urgent records
  of tenants inside their shares wait behind their own cancels after a
  bad frame, and when the cancels end, several tenants have urgent heads
  at once, so a record of the watched tenant can wait up to seven cycles
  in the output's first class. Ranking first only the records that reach
  an empty queue with no cancels pending was not built. No test has this
  case yet.
- Scheduler size: the fit check of urgency counts every window of eight
  wheel slots for every bank and tenant in one cycle, and compares every
  tenant's slots across the banks, 116,632 generic gates (about 70,000
  cells). Scanning one window a cycle would take a
  small fraction of that, but a write to `WHEEL` would then take up to
  64 cycles to reach urgency. It was not built.
- Tokens raised by a record: a token is never urgent, but the score unit
  raises it when a younger record of its tenant is admitted as urgent,
  so that token can still enter the adder ahead of another tenant's
  urgent message, at most one token a tenant.
- Leaf faults of one tenant from both reads of a sub-bank in one cycle
  (review row R10-7): the interface gives the address that is latched,
  but no test has two faults of one tenant in one cycle.
- Finishes set by a field landing (review row R10-3): an urgent message
  whose finish waits for a field of its feature mask, or for the last
  bytes of a field that a prefix pass settled, waits for its tenant's next
  aligned cycle, so urgent messages never meet at admission. This is
  checked by an assertion in every top-level test, but no directed test
  has such a model beside other tenants inside their shares.
- Tokens: a dropped message passes scoring admission and its tenant's
  output queue as a token, so a tenant's drops take admissions and
  output-queue entries like records. A faulted tenant at a high message
  rate fills its queue with such messages, and the ones pushed out are
  counted in `DROP_OVERFLOW` (review row R6-6). During a gateway stall
  the drop counters wait with the records, so they can lag `SUBSCRIBED`
  for as long as the stall lasts.
- Mutants: row 7 survives its catching test and is listed in
  `dv/mutants/survivors.txt`. It widens the flush mask of a faulted
  tenant's queue to empty entries, whose marks are cleared when the
  entry is next reserved and show only in the head cause while the head
  is not valid. `scripts/mutant_proof.sh` proves it equivalent at the
  reduced and layout sizes (outside CI), but not at full size.
- Commit check: a `nout` outside 1 to 8 is accepted at commit, and the
  records such a model gives are not defined. They stay the tenant's
  own.
- Faults: leaf faults of several tenants in one cycle reach their
  `FAULT` registers one tenant a cycle, so a tenant's leaf fault can be
  latched up to seven cycles later than a lone one. Which of its
  messages in flight still get their records moves by as much.
- Proofs: the admission-order, drop-order and drop-count jobs are
  bounded from reset at depth 11, the egress job at depth 12 for records
  of the open frame only, and the output retirement job at depth 16 at
  the reduced size, for one watched queue position a run. `drop_order`
  reads the drop counters on APB every 24 cycles a tenant and allows 8
  cycles from a retirement to the counter, so it resolves order to that
  interval.
- Timing: the unit constraints give 30% of the period to inputs and 30%
  to outputs, so a path with logic on both sides of a unit boundary can
  take up to 140% of the period and still pass both unit runs. Only the
  whole-top run times such paths. The layout, which is unit by unit, does
  not.
- Timing: nets between units are not repaired. A unit output that drives
  several units, and the top's own logic, keep the sizing of the unit
  runs.
- Timing: the linked `ud_cmp` and `ud_sched` use the netlists of bank 0
  and tenant 0 for all eight. The row-write select of bank b compares the
  bank field with b instead of 0, which changes the input polarity of one
  gate on a path with about +590 ps slack. This was read from the source
  and from the elaborated banks 0 and 5, and has not been timed bank by
  bank.
- Scheduler size: a tenant reads each bank's row table once for both of
  its row windows. One read per bank and port shared by all tenants was
  not built, because all eight tenants need their head rows' masks in the
  same cycle for readiness, and a shared port would make one tenant's
  window refill wait on another's, which the isolation target forbids.
- Latency: a tenant without wheel slots loads a message bound while its
  previous one still holds an operand port in the cycle after the bind,
  so its first rows go up to two cycles late (`bubble_one_beat`, review
  row R4-2). Such a tenant has no reserved share, so the latency target
  does not cover it. The same early start for every tenant caused
  overflow drops in the scheduler bench's line-rate run and was not kept.
  By reading of the design, a message that starts right after a host row
  write of any tenant is still loaded a cycle late, because a row-table
  write drops the prefetch.
- Egress: at full load, a bad frame's cancels exceed the output's spare
  cycles. In a probe with every tenant at its share and no pause after a
  bad frame, the cancels backed up into the output queues and tenant 7
  alone dropped 34 messages as overflow. `release_share` leaves 400 idle
  cycles after its bad frame.
- The waived mutant, row 2, is proved equivalent at the reduced size only
  (`scripts/mutant_proof.sh`, outside CI). The full-size miter did not
  finish its induction step within an hour.
- A straddling row of a tenant inside its share takes up to two bank
  cycles per message (its prefix pass and a redundant full pass). Both
  count in `ROWS` and `COMPARES`.
- Commit checks cannot check leaf ranges, because the tree table is not
  read at commit. Leaf addresses are checked at run time only.
- The scheduler's unit test shows banks idle while a queued message has a
  ready row but no free context, at eight-tenant full load. Such a row
  cannot be granted without a context, and no message is dropped.
- The test `commit_race` never reaches the cover point `cp_commit_race`.
  The cover is hit by `commit_type_race`, `commit_codes` and
  `write_guard`. Verilator adds up the hits of every instance of a cover,
  so the counts of tenant and bank covers are totals.
- At the layout size, header types 4 to 15 count as malformed, and the
  reference model's random models still assume the full size, so only
  the smoke test runs at that size.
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
- Eight tenants with four evaluation contexts each, partition bounds on
  rows, tree slots and leaf words, and two model descriptors each.
- APB4 registers and a write-only AXI4 port for model tables.

The ports, record format, register map and load map are specified in
`doc/interface.rst`. The microarchitecture and latency budget are in
`doc/architecture.rst`, the test plan in `doc/verification.rst` and the
review findings in `doc/design_review.rst`. Software sees the block
through `sw/include/ud_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
onnx and onnxruntime, and GNU make. `.ci/run` installs the Python packages
into a virtual environment in the build folder.

```
make lint     # Verilator -Wall and slang on the full and reduced builds
make test     # unit and top-level tests, and the onnxruntime check
make elab     # Yosys reads the design and checks latches, loops and drivers
make mutants  # planted one-line faults against their catching tests
```

The test command is `make test`.

## Measured results

Latency is counted in cycles from the feed beat that carries a message's
last referenced byte to `dec_tvalid`, with the gateway always ready. Each
figure comes from a top-level test that `make test` runs (seed 1 unless
given).

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Latency, 32-tree model, eight rows in one bank waiting on the last beat | 24 cycles | 23 cycles, isolated and back to back (640 records) | `latency` |
| Isolation, tenant inside its share alone, then with a bursting tenant, then with six saturating tenants | alone + 2 cycles, records identical | 23, 23 and 24 cycles worst case, records bit-identical in all three runs | `isolation_burst` |
| Throughput, 64-byte messages back to back in 1,472-byte payloads, 64 full rows | zero drops | zero drops, 600 records, latency 19 cycles | `throughput` |
| One tenant, random 32-tree model, random messages at line rate, 70% gateway ready | every record matches | 2,122 records matched | `random_line_rate` |
| Reference model against onnxruntime | exact sums | 2,142 vectors equal | `onnx-check` |
| Fairness over 10,000-message windows | within 5% of weight | not measured yet | none |

The last `make test` ended with `506 passed, 0 failed`, the sum of the
18 top-level tests, the four unit and model suites and the onnxruntime
check.

Synthesis with `make synth` (Yosys with `read_slang` to ASAP7 RVT cells,
OpenSTA at the slow corner for setup and the fast corner for hold, before
placement, with ideal clocks and no wire load) gave these figures at
2.56 ns. RAMs are fakeram and fakeregfile macros.

| Top | Size | Cells | Setup slack (ps) | Hold slack (ps) |
|---|---|---|---|---|
| `ud_ingress` | full | 74,761 | +652 | +37 |
| `ud_sched` | full | 686,589 | -2,044 | +36 |
| `ud_cmp` | full | 926,537 | not finished | not finished |
| `ud_leafvec` | full | 221,558 | +1,013 | +36 |
| `ud_score` | full | 90,404 | +417 | +39 |
| `ud_decide` | full | 5,085 | +470 | +49 |
| `ud_egress` | full | 96,670 | +165 | +36 |
| `ud_regs` | full | 126,087 | +771 | +37 |
| `ud_top` | reduced (`UD_REDUCED`) | 529,546 | -1,794 | +1 |

`syn/config.mk` sets up the stock OpenROAD flow at the reduced size. Layout
has not been run.

## Known issues

Each line is a feature not yet built, a target not yet met or measured,
or a weakness found by a test, a probe or by reading the design.

- Prefix resolution is not built. The comparators already compare over the
  known bytes and report pending lanes, but the scheduler never issues a
  prefix pass, so a big-endian field split across beats resolves only when
  it has landed.
- The fairness test over 10,000-message windows (DR-5), the overload run
  with partly filled rows (DR-9) and an isolation run with a concurrent
  host table load (DR-10) are not written.
- Host writes into node and leaf memories take idle cycles, or force one
  cycle after 256 cycles of waiting. Cycles that would serve only a
  backlogged tenant are not yet offered to the node memories.
- With eight tenants at full load, the scheduler's unit test on a shifted
  seed (3115, not in the suite) drops 11 messages of its lowest-weight
  tenant. A probe traced most idle bank cycles to messages queued behind
  four busy contexts while scoring admission takes one context a cycle for
  all tenants.
- Timing: `ud_sched` misses 2.56 ns by 2,044 ps in `make synth`. The worst
  path runs from the queue's entry match into the write port of the queue
  RAM. `ud_cmp`'s timing run did not finish. The whole design is near two
  million cells at full size, far past what the flow lays out here, and
  `make pnr` does not exist yet.
- Coverage and formal targets are not built.
- Two changes to the plan (grants only in the owner's wheel slots, and the
  per-bank look-ahead to the next context) have not had a review of their
  own yet.
- The isolation run with six saturating tenants adds one cycle to the
  latency tenant's worst case (24 against 23 alone), which is inside the
  two-cycle limit but on the 24-cycle target.
- Commit checks cannot check leaf ranges, because the tree table is not
  read at commit. Leaf addresses are checked at run time only.
- Tests not written yet: a bad `tlast` timed so that a record of the frame
  sits at each pipeline stage in turn (DR-6), the isolation run with a bad
  frame full of the saturating tenants' decisions (DR-7), back-to-back bad
  frames while cancels drain, a frame of more than 256 messages, a commit
  racing queued messages of a type the new model drops (DR-8), the SLVERR
  on rewriting the old descriptor at the top level (DR-3), and rate-limited
  tenants.
- Mutants: seven of the 30 survive their catching tests and are listed in
  `dv/mutants/survivors.txt`. Five drop the reset of a data register that
  is read only under a reset valid bit, one changes the token bucket,
  which no test exercises yet, and one moves the clearing of the
  scheduler's own fault flag into a window no test reaches. Two more survivors are waived in
  `dv/mutants/waived.txt` with the argument for their equivalence. No
  equivalence has been proved with eqy or mcy.


Verification plan
=================

The block is verified against one transaction-level reference model,
written in SystemVerilog from the interface specification without reading
the RTL. Tests drive the top level through behavioural models of the
outside devices and compare every decision record bit for bit with the
model. The reference model is in turn checked against onnxruntime's
``TreeEnsembleRegressor`` on the same random ensembles.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - Feed source
     - Packs random messages into payloads of up to 1,472 bytes with
       25GbE frame spacing, random gaps and optional bad-frame flags, and
       records the cycle in which each beat is taken
   * - Gateway sink
     - Takes records with random backpressure, or always ready for latency
       runs
   * - Host
     - APB4 register accesses and AXI4 load bursts, loading and
       committing models during traffic
   * - Reference model
     - Parses payloads, evaluates every subscribed message on the model
       in force at its start, and returns the expected records in
       per-tenant order
   * - Scoreboard
     - Matches every record against the next expected record of its
       tenant, fails on any unexpected or missing record, and measures
       latency from the beat of the last referenced byte
   * - Cycle watchdog
     - Fails a test that stops making progress
   * - Reset check
     - Runs in every test and compares every output with its reset value
       at every clock edge while ``rst_n`` is low. The outputs are
       sampled just before the edge, so an edge in the same time step as
       the fall of ``rst_n`` is not checked.
   * - Net probe
     - Bound into ``ud_top``, samples the nets between the units (grants,
       merges, exit-leaf requests, scoring admissions, sums, queue and
       backlog flags, host table writes), so that a test can count idle
       memory cycles, meetings of tenants at a shared stage and prefix passes

Random data comes from a seeded xorshift generator, so every run of a
test with the same seed is identical. The design starts from random
register state (``--x-initial unique`` and ``+verilator+rand+reset+2``),
and assertions are on in every run.

Tests
-----

You run every test with ``make test``. A test prints its progress and a
final line with its pass and fail counts.

.. list-table::
   :header-rows: 1

   * - Test
     - Level
     - What it checks
   * - ``test-ingress``
     - Unit
     - Field extraction of every width, signedness and byte order,
       straddling fields and known-byte counts, truncation, malformed
       frames, resynchronization after reset
   * - ``test-sched``
     - Unit
     - Binding, queueing, issuing-context switches and operand ports,
       readiness, completion, per-tenant order, drops. In
       ``fault_idle_late_latch`` an idle tenant faults and the register
       file latches the fault 120 cycles after its report, so messages
       that arrive in between are stopped by the scheduler's own fault
       flag alone. Each must be counted as a fault drop at once, with
       none of its rows granted. The urgency of every scoring request is
       checked against the rule of the interface, with the fit check
       computed from the driven wheel and descriptors, and
       ``eight_tenants_wheel`` draws models that fit and models refused
       for their rows or their trees. Grants follow one wheel position
       for all banks, and owners served again in a slot held by another
       bank's claim are counted. Every urgent request must be offered in
       a cycle aligned with its tenant's slots, at most one a cycle, at
       once when its last rows went in own slots and otherwise in the
       first aligned cycle after it is ready, all from the bench's own
       record of the wheel. ``owner_backlogged`` has a fitting slot owner
       backlogged by two arrived contexts and served by deficit round
       robin, ``owner_on_time`` one whose rows all go in its own slots,
       and ``wheel_skew`` two tenants whose slots differ between banks
       and are never urgent.
   * - ``test-regs``
     - Unit
     - Register map, access errors, load-port decoding and responses
   * - ``test-egress``
     - Unit
     - Records and tokens of eight tenants with random backpressure,
       frames that close bad and faulted tenants, on fixed seeds. Each
       entry retires once, in order, with its cause and overflow gap,
       tokens retire while the output is stalled, and every credit and
       owed cancel comes back. A record that waits at its tenant's queue
       head with nothing stored behind it leaves exactly once, whether it
       is sent or dropped for a fault (``lone_head``). A tenant whose next
       decision is urgent goes ahead of one whose decision is not, and two
       urgent tenants alternate (``urgent_first``).
   * - ``test-ref``
     - Model
     - Hand-worked cases of the reference model alone
   * - ``smoke``
     - Top
     - One tenant, one tree of depth 1
   * - ``fields``
     - Top
     - Every field width, signedness and byte order, a field split across
       beats, fields at offsets 0 and 1
   * - ``ties``
     - Top
     - Equal top scores (the lower class wins), one output, saturation
   * - ``depth``
     - Top
     - Trees of depth 0, 1 and 6
   * - ``dr1_back_to_back``
     - Top
     - Back-to-back messages for one tenant with unequal rows per bank
   * - ``random_line_rate``
     - Top
     - One tenant, a random 32-tree model, 2,000 random messages at line
       rate under gateway backpressure
   * - ``latency``
     - Top
     - A 32-tree model whose rows in one bank all wait on the last beat,
       measured against the 24-cycle target
   * - ``reset``
     - Top
     - Reset in mid-traffic, then an APB, AXI and feed access in the first
       cycle after reset
   * - ``truncated``
     - Top
     - A message cut by ``tlast`` whose model references an absent field
   * - ``bad_frame``
     - Top
     - Frames closing bad, cancels one per sent decision in order, void
       drops
   * - ``commit_reject``
     - Top
     - Commit rejection codes and the interrupt
   * - ``commit_race``
     - Top
     - Commits landing in the middle of long messages
   * - ``throughput``
     - Top
     - Back-to-back 64-byte messages with 64 full rows, zero drops
   * - ``isolation_burst``
     - Top
     - A tenant inside its share alone, with a bursting tenant and with six
       saturating tenants: identical records, worst-case latency
   * - ``fault_feature``
     - Top
     - A row using a field outside the feature mask faults its tenant
       alone
   * - ``fault_partition``
     - Top
     - Tree-slot and leaf-range violations fault their tenant alone
   * - ``fault_leaf_pair``
     - Top
     - Tenants 0 to 2 own every slot of banks 0 to 2 and have the same
       two-tree model shape there, one tree in each leaf sub-bank. In each
       run two of them key their trees on fields that land in the same
       beat and then one, two and three beats apart, so that they read a
       leaf word past their leaf range in the same cycle and then one, two
       and three cycles apart. Each violating tenant latches cause 3 with
       its own address and counts every later message in ``DROP_FAULT``.
       The others latch no fault and keep their records bit-identical to a
       run without the violating tenants.
   * - ``truncated_reuse``
     - Top
     - A truncated message's late rows never touch the next message
   * - ``fairness_equal``
     - Top
     - Four backlogged tenants at equal weights with mixed row fill; every
       10,000-message window within 5% of weight
   * - ``fairness_weighted``
     - Top
     - The same at weights 1:2:3:6
   * - ``overload_partial``
     - Top
     - Eight tenants whose 2,048 nodes need 106 rows: drops counted per tenant,
       and a tenant inside its share identical to its run alone
   * - ``isolation_load``
     - Top
     - A 32-tree tenant with eight rows in one bank on the last beat, alone and
       beside six saturating tenants, a bursting tenant and a table load
   * - ``isolation_seven``
     - Top
     - The same beside seven saturating tenants and a table load
   * - ``throughput_eight``
     - Top
     - Eight tenants with 256-node models in full rows, back-to-back 64-byte
       messages, zero drops
   * - ``throughput_four``
     - Top
     - Four tenants with 512-node models, zero drops
   * - ``commit_codes``
     - Top
     - Every commit result code, the lowest code winning, status and interrupt,
       the old model still deciding
   * - ``write_guard``
     - Top
     - SLVERR on descriptor writes to a live or draining slot (DR-3) and on
       field-table writes to a type in use (DR-8)
   * - ``commit_type_race``
     - Top
     - Commits in the middle of a long message with queued messages of a type
       the new model drops (DR-8)
   * - ``host_load``
     - Top
     - Six model loads and commits for one tenant under traffic of the others,
       whose records and worst latency match a run without loads
   * - ``counters``
     - Top
     - Every tenant and port counter against the reference model after drops of
       every reason
   * - ``bucket``
     - Top
     - A rate-limited tenant beside a tenant inside its share, under
       backpressure, and cancels that bypass the bucket
   * - ``reset_apb_setup``
     - Top
     - An APB write whose setup phase falls in reset
   * - ``prefix_tie``
     - Top
     - Big-endian fields split across beats whose leading bytes tie the
       threshold
   * - ``prefix_early``
     - Top
     - Leading bytes that settle every compare a beat early, with the cycles
       gained measured
   * - ``truncated_paths``
     - Top
     - Cuts in mid-field and mid-header, short legal messages (DR-4), malformed
       headers and tkeep in mid-traffic
   * - ``dr6_close_sweep``
     - Top
     - A bad close swept over 40 cycles after a message's last beat, with the
       gateway ready, half ready and stalled (DR-6)
   * - ``bad_back_to_back``
     - Top
     - Bad frames closing while the cancels of earlier ones are still going out
   * - ``cancels_tenants``
     - Top
     - One cancel per sent decision, in order, for four tenants under
       backpressure
   * - ``dr7_isolation_bad_frame``
     - Top
     - A tenant inside its share beside saturating tenants whose frames close
       bad (DR-7)
   * - ``jumbo_bad_close``
     - Top
     - Frames of 270 to 300 messages, the hold from message 256 on, good and
       bad closes
   * - ``host_claim_rows``
     - Top
     - Row commits to banks kept busy by seven backlogged tenants, answered
       256 to 256 + 16 cycles after their W beat, beside a tenant inside its
       share with the same records and at most two cycles more worst latency
       than alone
   * - ``host_claim_leaves``
     - Top
     - Leaf writes to a leaf sub-bank that three backlogged tenants read in
       every cycle, beside the same tenant inside its share. A run without
       the writes gives the reads per cycle and the timing of every record.
       A write answered within 256 cycles of its W beat must move no record
       against it, and every write must be answered within 319 cycles. The
       first write is answered 258 cycles after its W beat, by the forced
       claim.
   * - ``dr2_queue_race``
     - Top
     - A message queued behind four busy contexts while one frees, and the
       next message starting in its last beat, swept over the gap, the start
       byte and the length (DR-2)
   * - ``backlog_timing``
     - Top
     - The cycle in which backlog is sampled, through the records of two
       one-row messages in one wheel slot as the second message's end moves
       one cycle at a time
   * - ``reset_ports``
     - Top
     - Reset during a frame, a staging burst, an APB access phase and a
       stalled gateway, then a feed beat, AW and W, an APB setup and
       ``dec_tready`` in the first cycle after it
   * - ``reset_sweep``
     - Top
     - Resets of 1, 2 and 5 edges at every cycle offset from the last beat
       of a watched message to the cycle after its record is presented,
       with the gateway ready and stalled. Some resets fall while the
       record is held on ``dec_tvalid`` and some just after it was taken,
       so the output register holds a record when reset is asserted.
       Nothing from before the reset comes out or is counted after it, a
       leaf write and an APB access in the first cycle complete as on an
       idle port, and the traffic after the reset is decided as the
       reference model says.
   * - ``review_load_window``
     - Top
     - The latency of one-beat 8-byte messages for the 32-tree model with
       eight rows in every bank and every wheel slot, with messages 8 to 64
       cycles apart and at random spacing from 8 cycles (R4-2)
   * - ``review_claim_isolation``
     - Top
     - A tenant in slots 0 to 3 of every eight in bank 0 with two rows there,
       sending pairs of one-beat messages four cycles apart, alone, beside
       seven saturating tenants, and beside them while 16 row commits to
       bank 0 are forced at every phase of the pair period (R4-1). Each
       commit starts after the spacing of the previous one, so that its 256
       cycles count from its own W beat, and the test fails when the
       answers meet fewer than 8 of the 16 phases.
   * - ``release_share``
     - Top
     - Eight tenants, each with one full row per bank in its own slot of
       every eight, at line rate with 64-byte messages, while the host
       loads the free rows of one of them and one frame closes bad: every
       record, cancel and counter against the reference model, and no
       overflow drop
   * - ``drop_order``
     - Top
     - Three tenants with bad frames, cut and short messages, queue
       overflow and a feature fault part way through, under random and
       long gateway stalls, with the drop counters polled on APB: each
       tenant's records and counted drops always form a prefix of its
       subscribed messages, and their totals equal ``SUBSCRIBED``
   * - ``claim_row_bound``
     - Top
     - Eight tenants, each with one full row per bank in its own slot of every
       eight, keep every bank busy in every cycle with empty queues while the
       host commits rows into free rows of one of them, single and in a
       two-beat burst. Every row write is answered within the row-write bound,
       and the watched tenant's records and worst latency are those of its run
       alone, within two cycles
   * - ``claim_leaf_bound``
     - Top
     - The same traffic with leaf writes into free words of leaf sub-banks
       that the eight tenants read in every cycle, against the leaf-write
       bound
   * - ``share_priority``
     - Top
     - A tenant inside its share sends three one-beat messages in a row, so
       that two of its contexts are fully arrived with rows left while the
       oldest is in scoring, beside seven saturating tenants. Five of them
       fill its leaf sub-banks with leaf-only trees and two read other banks
       only. The test counts from the inter-unit nets the cycles in which the
       tenant met another at the leaf reads and at the cross-bank adder. The
       tenant's records must equal those of its run alone, and none may be
       presented later
   * - ``throughput_straddle``
     - Top
     - One tenant with 2,048 nodes in 64 full rows on big-endian fields that
       straddle beats, back-to-back 64-byte messages: zero drops, every record
       against the reference model, prefix passes counted
   * - ``throughput_straddle_eight``
     - Top
     - The same with eight tenants of 256 nodes each
   * - ``throughput_noslot``
     - Top
     - Eight tenants without wheel slots, each with 256 nodes in one full
       row per bank, 100 frames of three 64-byte messages at one beat a
       cycle: 300 records a tenant against the reference model, every drop
       counter 0, and the share of cycles with ``dec_tvalid`` high printed
   * - ``throughput_noslot_seven``
     - Top
     - The same with seven tenants, 1,792 nodes a message
   * - ``throughput_noslot_leaf``
     - Top
     - The same with eight tenants whose models hold only depth-0 trees, so
       that scoring admission and the output alone set the rate
   * - ``throughput_slot_blocks``
     - Top
     - The same as ``throughput_noslot`` with tenant *t* owning slots 4\ *t*
       to 4\ *t*\ +3 of every bank
   * - ``share_case_a``
     - Top
     - Eight tenants inside their shares, each with 16 trees in one row a
       bank and every field in the last beat, tenant *t* owning slot *i* of
       bank *b* when *i* mod 8 = (*t* + *b*) mod 8, bursts of one-message
       frames: each tenant alone and all eight together, records identical,
       latency at most 24 and within two cycles of alone. Listed as failing
       (see the design review, R8-3)
   * - ``share_case_a_aligned``
     - Top
     - The same with tenant *t* owning slot *i* of every bank when *i* mod 8
       = *t*
   * - ``share_case_b``
     - Top
     - Tenant 0 with 32 trees of depth 3 inside its share, beside seven
       oversized tenants that subscribe to both types and whose frames close
       bad half the time, four random model sets a seed: tenant 0's records
       identical to alone, latency at most 24 and within two cycles of alone
   * - ``share_case_b_beat``
     - Top
     - The same with tenant 0's messages one beat long and 8 or 9 cycles
       apart
   * - ``share_oversized_beat``
     - Top
     - Tenant 0 with 32 trees of depth 3 in one row a bank inside its share
       of two slots in eight, one-beat messages 8 or 9 cycles apart after a
       long frame that seven oversized slot owners catch up on, six random
       model sets: tenant 0's records identical to alone, latency at most
       24 and within two cycles of alone. The other tenants must all miss
       the fit check and overflow their queues, and tenant 0 must never
       queue (see the design review, R9-1)
   * - ``share_commit_raise``
     - Top
     - A tenant inside its share beside a tenant that commits from a model
       with six trees in the watched tenant's leaf sub-bank to a fitting
       model, with messages on the old model still in scoring when the
       first one on the new model is admitted, over 78 phases: records
       identical to alone, latency at most 24 and within two cycles of
       alone (see the design review, R9-4)
   * - ``share_token_close``
     - Top
     - The same tenant beside seven fitting tenants whose two-message
       frames close bad, the close swept one cycle at a time so that their
       tokens are admitted just before the watched tenant's job: no token
       urgent, drops as the model counts them, records identical and
       latency within the targets (see the design review, R9-5)
   * - ``claim_wheel_step``
     - Top
     - Four tenants inside their shares, each owning the same slot in
       eight of every bank, beside four tenants without slots that keep
       every bank busy: each alone, all together, then 28 forced row
       claims (one to seven in banks 1 to 7, each answered 258 to 284
       cycles after its W beat), then all together and each alone again.
       Records identical, latency at most 24 and within two cycles of
       alone in every step (see the design review, R9-2)
   * - ``share_burst_owners``
     - Top
     - Tenant 0 with 16 trees inside its share and one-beat messages at
       least 30 cycles apart, beside seven fitting slot owners with one
       row in one to four banks that each get two one-beat messages back
       to back, 200 rounds with tenant 0's message in the same frame or
       0 to 11 cycles around the burst, four random model sets: records
       identical to alone, latency at most 24 and within two cycles of
       alone (see the design review, R10-1)
   * - ``share_leaf_pairs``
     - Top
     - Four tenants inside their shares on consecutive slots, 120
       64-byte messages 16 to 39 cycles apart with every field in the
       last beat, in three model shapes: 32 trees a tenant with two in
       every leaf sub-bank, 16 trees with both of a bank's trees in one
       sub-bank, and 16 trees with one in each sub-bank. Each tenant
       alone and all four together: records identical, latency at most 24
       and within two cycles of alone (see the design review, R10-2)
   * - ``onnx-check``
     - Model
     - The reference model's class sums against onnxruntime

Drop order
----------

A tenant's records and counted drops must together be a prefix of its
subscribed messages at every moment. ``drop_order`` checks this at the
ports. The testbench keeps the sequence numbers of each tenant's
subscribed messages in the order they were sent. A poller reads the four
drop counters of each tenant (``DROP_OVERFLOW``, ``DROP_TRUNCATED``,
``DROP_FAULT`` and ``DROP_VOID``) on APB with back-to-back transfers, one
read every two cycles. With three tenants, each tenant's counters are
read every 24 cycles, and its four reads span six cycles. Polling
stops only while the host commits the faulting model, and the test
prints the longest gap between two polls of a tenant.

Each record must carry the sequence number of its tenant's oldest
message not yet passed by a record, or of a later one, and every message
it passes over must be a counted drop. The cycle in which ``dec_tvalid``
first presents the record is compared with the polls:

* A poll whose last read is earlier must show no more drops than the
  messages the record passes over, because a younger message's drop is
  counted only after the record.
* The first poll whose first read is 8 or more cycles later must show at
  least that many drops, because those messages retire ahead of the
  record. The 8 cycles cover the path from the output queue to the
  register read.

Every poll also checks that no counter decreases and that records and
drops never exceed the messages sent. A drop counted ahead of an older
record is seen only when a poll falls between the two, so the check
resolves order to the 24-cycle poll interval. At the end
the gateway is held ready until each tenant's records and drops add up to
its subscribed messages, and ``SUBSCRIBED``, ``DECISIONS`` and
``CANCELS`` are compared. Which message an overflow drops depends on
timing, so the cause totals are checked only against bounds, and every
record that does come out is compared bit for bit with the reference
model.

Because drops are counted as they leave the head of the output queue,
they can trail a tenant's last record. Every test that reads the drop
counters therefore first waits, for at most 20,000 cycles, until each
tenant's ``DECISIONS`` and drop counters add up to its ``SUBSCRIBED``.

Coverage
--------

The top-level model is built with Verilator line and user coverage, so
``make test`` leaves a coverage data file beside each test's log.
``make coverage`` takes the data of the tests named by ``COV_TESTS`` in
the Makefile from that run, runs only those it does not find (or whose
data is older than the model), and merges the data with
``verilator_coverage``.
``scripts/coverage_report.py`` then judges the merged data, which is kept
with the report in ``build/coverage``. The run fails in any of these
cases:

* lines or branches of the files under ``rtl/`` below 90%
* a cover property neither hit nor waived
* no coverage data, or a line of a test's data file that cannot be parsed
* a cover point of the test plan without a cover property, or without a
  point in the data

Lines and branches that are never hit are written to ``uncovered.txt``.
An exclusion is a line range in ``dv/coverage/exclusions.txt`` with its
reason, and there are none.

Cover points
------------

Each cover point is instrumented as SVA ``cover property`` statements,
one for every case that the point names. The covers are placed in bind
modules under ``dv/cover/``, which are bound to the RTL modules by module
name and read their internal signals, so the RTL itself holds no covers.
Every cover is named after its point, with the case as a suffix where the
point has more than one.

The report takes the cover points from the first table below and the
covers from the bind files listed in ``dv/cover/cover.f``, so a new bind
file must be listed there. It counts the covers from the user points of
the merged coverage data file, because ``get_coverage()`` returns 0 in
Verilator, and prints every cover with its hit count. Verilator adds up the hits of all
instances of a cover, so a cover bound into a per-tenant or per-bank
module counts every tenant or bank together. It also merges the points of
one source line, which is why each case is a statement of its own and not
one statement in a generate loop.

A cover that no existing test reaches is listed in
``dv/coverage/waivers.txt`` with the stimulus that would hit it, and a
cover that cannot be reached by design is listed with the argument. The
report names a waived cover that is hit, so that you can remove its
waiver. No cover is waived at present.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Covers
   * - ``cp_field_width``
     - A field of 1, 2, 3 and 4 bytes landing, crossed with signedness
       and byte order
     - ``cp_field_width_W_S_O`` for width W, S ``signed`` or
       ``unsigned`` and O ``big`` or ``little`` (16 covers)
   * - ``cp_field_straddle``
     - A big-endian field split across two beats
     - ``cp_field_straddle``
   * - ``cp_prefix_tie``
     - A prefix pass whose known leading bytes equal the threshold's
     - ``cp_prefix_tie``
   * - ``cp_two_messages_beat``
     - A beat holding the tail of one message and the head of the next
     - ``cp_two_messages_beat``
   * - ``cp_header_split``
     - A message started from a length byte in byte 7 of a beat
     - ``cp_header_split``
   * - ``cp_truncated``
     - A message cut by ``tlast`` in mid-field, and a header cut by
       ``tlast`` after its length byte
     - ``cp_truncated_field``, ``cp_truncated_header``
   * - ``cp_malformed``
     - A malformed header (a length below 8 or a nonzero reserved field),
       and a malformed ``tkeep`` pattern
     - ``cp_malformed_header``, ``cp_malformed_keep``
   * - ``cp_port_switch``
     - An issuing-context switch held while a grant on the port is in
       flight
     - ``cp_port_switch``
   * - ``cp_queue_full``
     - A tenant's queue full with its oldest entry dropped
     - ``cp_queue_full``
   * - ``cp_tie``
     - Equal top scores of two classes below ``nout``
     - ``cp_tie``
   * - ``cp_saturation``
     - A class sum saturated at the top and at the bottom
     - ``cp_saturation_high``, ``cp_saturation_low``
   * - ``cp_backpressure``
     - A finished context held from scoring only because its tenant's
       output queue has no free entry
     - ``cp_backpressure``
   * - ``cp_commit_race``
     - A commit taking effect while messages of the old model are in
       flight
     - ``cp_commit_race``
   * - ``cp_token``
     - A dropped message admitted to scoring as a token, for each of the
       causes truncated, void and fault
     - ``cp_token_truncated``, ``cp_token_void``, ``cp_token_fault``
   * - ``cp_gap``
     - A message admitted with overflow drops to count ahead of it
     - ``cp_gap``
   * - ``cp_fault_at_once``
     - A message of a faulted tenant with nothing older outstanding,
       counted at its start
     - ``cp_fault_at_once``
   * - ``cp_leaf_fault``
     - Leaf faults of two tenants in one cycle, one of them held for a
       later cycle
     - ``cp_leaf_fault_pair``, ``cp_leaf_fault_held``
   * - ``cp_overflow_marked``
     - A queue entry marked as dropped that an overflow pushes out
     - ``cp_overflow_marked``
   * - ``cp_marked_bind``
     - A queue entry marked as dropped binding to a context
     - ``cp_marked_bind``
   * - ``cp_bad_frame``
     - A frame closing bad with a record of it at every pipeline stage
     - One cover per stage, listed below

A record of a frame that closes bad can be at any of these stages in the
closing cycle, and each stage has its own cover.

.. list-table::
   :header-rows: 1

   * - Cover
     - Where the record is
   * - ``cp_bad_frame_arriving``
     - A scheduler context whose message ends in the closing update
   * - ``cp_bad_frame_queued``
     - An entry of the tenant's feature-vector queue
   * - ``cp_bad_frame_issuing``
     - A context that has arrived and still has rows to issue
   * - ``cp_bad_frame_waiting``
     - A context with every row issued, waiting for scoring
   * - ``cp_bad_frame_admitting``
     - A context admitted to scoring in the closing cycle
   * - ``cp_bad_frame_scoring``
     - A job of the leaf fetch in ``ud_score``
   * - ``cp_bad_frame_summing``
     - The first stage of the cross-bank adder
   * - ``cp_bad_frame_sums``
     - The class sums at the input of ``ud_decide``
   * - ``cp_bad_frame_deciding``
     - The first stage of ``ud_decide``
   * - ``cp_bad_frame_arrival``
     - The record arriving at ``ud_egress``
   * - ``cp_bad_frame_head``
     - The head register of the tenant's output queue
   * - ``cp_bad_frame_stored``
     - The store behind that head
   * - ``cp_bad_frame_sent``
     - Already sent, so that cancels are owed

Formal proofs
-------------

``make formal`` runs every SymbiYosys job under ``formal/`` and fails
unless each ends in a pass. A job listed in ``dv/known_issues.txt`` may
instead end in a counterexample, but only for the properties that its
line names. An error, a time-out or an undecided proof fails the run
either way. Each job wraps one unit in a small harness module with its
assumptions and properties. The harnesses state each property as an
immediate assertion for the Yosys front end. The scheduler harnesses
share the parser contract of the ingress lanes (``ud_formal_lanes``),
which numbers the message starts and allows at most two open messages,
each ended once.

The assertion files under ``dv/sva/`` carry the same port-level
properties as concurrent assertions and are bound into
``ud_sched_bank``, ``ud_sched_queue``, ``ud_sched_tenant``,
``ud_cmp_bank``, ``ud_score`` and ``ud_egress``. Every top-level test
runs all of them, the scheduler bench runs the three scheduler files, and
the output bench runs ``ud_egress_sva``.
The last column of the table names the simulation twin of each job.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit and size
     - Properties
     - Method
     - Simulation twin
   * - ``ud_formal_lowest_one``
     - ``ud_lowest_one``, 64 bits
     - The found flag is set exactly when a bit is set, and the index
       names a set bit with no set bit below it
     - Complete proof (combinational, yices)
     - The unit's own ``a_found`` and ``a_lowest``
   * - ``ud_formal_top2``
     - ``ud_decide_top2``, 25-bit values, distinct classes
     - The winner beats every other candidate and the runner-up beats
       every candidate but the winner, the lower class winning a tie
     - Complete proof (combinational, yices)
     - The unit's own ``a_top_beats_all`` and ``a_runner_beats_rest``
   * - ``ud_formal_cancel``
     - ``ud_egress_cancel``, 4-bit bitmaps
     - Never more cancels than records sent in frames that closed bad
       (nothing duplicated), and every owed cancel sent within 12 quiet
       cycles with the gateway ready (nothing lost, progress within a
       bound), under the egress contract as assumptions
     - k-induction at depth 24 (yices), with the harness's counts tied to
       the bitmaps as strengthening invariants
     - The unit's own assertions and ``ud_egress_sva``
       (``a_cancel_order``)
   * - ``ud_formal_bank``
     - ``ud_sched_bank``, shipped size (eight tenants, 32-slot wheel)
     - One grant a cycle, to a tenant whose head row is ready, or
       prefix-ready with no ready row for a prefix pass. Outside claimed
       cycles the owner of the current slot with a ready row is granted
       its full pass, an owner that is not backlogged and has no ready
       row gets its prefix pass, and a ready backlogged tenant leaves no
       cycle idle. A tenant that is not backlogged is granted only in its
       own slots. A claimed cycle grants nothing and leaves the deficits
       as they were.
     - Complete proof (abc pdr), with the wheel position counted by the
       harness from slot 0 after reset and held in every cycle with a
       wheel hold. The hold is a free input, assumed set in the bank's own
       claimed cycles, because the scheduler holds every wheel when any
       bank is claimed.
     - ``ud_sched_bank_sva``
   * - ``ud_formal_cmp``
     - ``ud_cmp_bank``, reduced size (two tenants, full widths)
     - The node RAM reads only rows inside the granted tenant's
       partition. Every grant merges two cycles later under its tenant,
       and a row outside the partition merges as a row fault that
       changes no leaf vector. A host write never takes a granted cycle.
     - k-induction at depth 4 (yices)
     - ``ud_cmp_bank_sva`` and the unit's own ``a_read_in_partition``
   * - ``ud_formal_claim``
     - ``ud_sched_bank``, the scheduler's grant register and
       ``ud_cmp_bank``, shipped size, with every tenant input of the
       arbiter (wheel, readiness, backlog, weights) free
     - A host row write loses at most 256 cycles to grants once its
       64-cycle spacing allows it, and is taken within 319 cycles of its
       request. The claim is a one-cycle pulse and the cycle after it
       carries no grant. The only assumption is that a request holds
       until it is taken.
     - k-induction at depth 4 (yices), with the harness's wait counts
       tied to the bank's spacing and wait counters as strengthening
       invariants
     - ``ud_cmp_claim_sva`` and the unit's own claim assertions
   * - ``ud_formal_leaf``
     - ``ud_score``, layout size (two banks of two leaf sub-banks, two
       tenants with two scoring jobs each)
     - A host leaf write loses at most 256 cycles to tenant reads once
       the one-in-64 spacing allows it, and is taken within 316 cycles
       of its request. The claim comes after 254 lost cycles and frees
       the sub-bank two cycles later. Admissions, urgency, tokens and
       leaf answers are free, and the only assumption is the load
       port's idle cycle between two leaf writes. A token reads no leaf,
       is done in the cycle after its admission, and reaches the
       decide output register with its admitted tag, no fire and no
       fault. A tenant's request is taken exactly when one of its own
       jobs is idle, and only into that job. One job a cycle enters the
       adder whenever one is ready, and a tenant's jobs enter it in
       admission order, checked against the harness's own record of
       each tenant's elder job.
     - k-induction at depth 8 (yices), with the wait counts tied to the
       spacing and wait counters and each claim cycle tied to the
       sub-bank's reads as strengthening invariants
     - ``ud_score_leaf_sva`` and the units' own token assertions
   * - ``ud_formal_queue``
     - ``ud_sched_queue``, layout size (eight entries)
     - Every reserved entry leaves exactly once, as a pop or as one
       overflow drop, and a full queue drops exactly as many entries as
       overflow. An entry dropped as truncated, void or faulted stays
       until it is popped and keeps its cause. The parser and tenant
       contracts are assumptions.
     - k-induction at depth 1 (bitwuzla), with the harness's live count
       tied to the entry bits and the arriving entries tied to the open
       messages as strengthening invariants
     - ``ud_sched_queue_sva`` (``a_leaves_once`` and
       ``a_overflow_oldest``)
   * - ``ud_formal_queue_order``
     - ``ud_sched_queue``, layout size, same harness (parameter
       ``Order``)
     - The harness watches two reservations, an older and a younger.
       The younger never leaves the queue while the older is still in
       it, and a pop of either shows its own sequence number. The older
       is dropped for overflow only when eight entries reserved after it
       remain, and it has always left once eight later entries were
       reserved, so a full queue drops its oldest entries.
     - k-induction at depth 1 (bitwuzla), so it holds for any number of
       wraps, with the watched entries tied to their ring positions and
       the count of later reservations tied to the occupancy
     - ``ud_sched_queue_sva`` (``a_leave_in_order``,
       ``a_overflow_newest_kept`` and ``a_pop_order``), over every pair
       of entries
   * - ``ud_formal_egress``
     - ``ud_egress``, reduced size
     - A tenant's decision records leave in order, each once and only
       after they arrived. Its cancels leave in ascending order, each
       for a record already sent. Every record or token that arrived has
       been sent, dropped or is still queued. The scheduler's credits,
       record order and frame order are assumptions, every record
       belongs to the open frame, and every token has a cause.
     - Bounded proof from reset, depth 12 (bitwuzla)
     - ``ud_egress_sva``
   * - ``ud_formal_egress_token``
     - ``ud_egress``, reduced size, the same assumptions
     - The harness watches one position in the write order of one
       tenant, both chosen freely in the reset cycle. Records and tokens
       retire at most one a cycle and only after they were written. The
       watched entry retires in its own turn, a token as one drop of its
       cause and a record as a decision with its own sequence number or
       as a void or fault drop, and the retirement counts the entry's
       overflow gap. No gap is counted without a retirement, and every
       entry written has retired or is still queued.
     - Bounded proof from reset, depth 16 (bitwuzla)
     - ``ud_egress_sva`` (``a_retire_written``, ``a_token_in_order``,
       ``a_record_in_order``, ``a_record_cause``, ``a_record_drop``,
       ``a_gap_once``, ``a_one_retire`` and ``a_none_lost``), over every
       entry
   * - ``ud_formal_tenant``
     - ``ud_sched_tenant``, layout size (two contexts, eight-entry queue)
     - A context is bound only while it is free. A context in scoring
       stays busy until its release, so it is released only while busy.
       A busy context keeps its sequence number, frame tag, message
       number and model slot. The parser contract, grants only to ready
       banks, issues and merges only for busy contexts, admission only
       on request and release only of a context in scoring are
       assumptions, as are models that do not change and a message
       whose absent fields never landed.
     - k-induction at depth 3 (yices), with the contexts in scoring tied
       to the admitted bits and the completion flags to the landed
       fields as strengthening invariants
     - ``ud_sched_tenant_sva`` (``a_bind_free``, ``a_release_busy``,
       ``a_scoring_busy`` and ``a_identity``)
   * - ``ud_formal_tenant_order``
     - ``ud_sched_tenant``, layout size, same harness (parameter
       ``Order``)
     - A tenant's messages reach scoring in the order they started, so
       the admitted sequence numbers increase
     - Bounded proof from reset, depth 11 (abc bmc3). A second
       admission is reachable from step 5.
     - ``ud_sched_tenant_sva`` (``a_admit_order``)
   * - ``ud_formal_tenant_drops``
     - ``ud_sched_tenant``, layout size, same harness (parameter
       ``Drops`` set to 1)
     - The harness watches one subscribed message through the queue and
       the contexts. While it waits, only older messages reach scoring,
       so a message is scored only after every older message of its
       tenant was scored or dropped.
     - Bounded proof from reset, depth 11 (abc bmc3). Scoring while the
       watched message waits in the queue or in a context is reachable
       from step 4.
     - ``ud_sched_tenant_sva`` (``a_admit_after_drops``), over every
       queued and bound message
   * - ``ud_formal_tenant_drop_count``
     - ``ud_sched_tenant``, layout size, same harness (parameter
       ``Drops`` set to 2)
     - When the watched message reaches scoring as a record or a token,
       the admissions before it with their overflow gaps, and the fault
       drops counted at once, retire exactly the subscribed messages that
       started before it (``p_counted_in_order``). A watched message
       counted at once has every older message retired
       (``p_fault_in_order``). The overflow hold is non-zero only while
       the queue holds an entry (``p_hold_queued``).
     - Bounded proof from reset, depth 11 (abc bmc3)
     - ``ud_sched_tenant_sva`` (``a_retire_order``), over every admission
       and every drop counted at once, and ``a_hold_queued`` of
       ``ud_sched_tenant``

The rules of the bank arbiter and the partition check are also in the
units' own assertions. The queue job elaborates only with the
``UD_LAYOUT`` configuration and stops with an error at a deeper queue,
where the induction step of its exactly-once properties does not finish.

The tenant's admission order and its order against drops are proved only
to depth 11 from reset. With abc bmc3 the run time of either job
roughly doubles with each further step, and yices and bitwuzla were
slower. An induction was not tried for them. ``ud_sched_tenant_sva``
orders sequence numbers by the sign of their 32-bit difference, because
they wrap.

The requirements ask for each message's decision or counted drop in
per-tenant order. Drops retire at the head of the tenant's output queue,
so the scheduler's part is the order in which it hands messages on,
which ``ud_formal_tenant_drop_count`` proves to depth 11 from reset.

The output retirement proof ``ud_formal_egress_token`` fails on a copy of
``ud_egress`` that counts the gap only for records it sends, and on one
that refills the queue head from the write pointer. An earlier form of
the job also compared the overflow gaps summed over every write with
those counted once the queue is empty. That sum made each step of the
bounded run several times slower, and the run was still on step 10
after 20 minutes, so the job checks the gap of each retirement instead,
which implies the sum within the bound. ``ud_egress_sva`` keeps the
summed check (``a_gaps_counted``) in simulation.

Host row writes are proved by ``ud_formal_claim``, which joins the bank
arbiter, the grant register and the comparator bank, so the claimed
cycle is left free by the arbiter itself and not by an assumption. The
claim register steers the arbiter a cycle late, so the bank claims after
255 lost cycles and the write loses at most the specification's 256.
Its simulation counterpart is the bank's own claim assertions, the
top-level test ``host_claim_rows``, which measures the wait at the
ports, and ``ud_cmp_claim_sva``. That bind file counts the grants a
pending write loses once its spacing allows it, as the harness does. It
checks that the claim is raised exactly when 255 have been lost, lasts
one cycle, and is followed by a cycle without a grant that takes the
write, and it asserts the 256-cycle and 319-cycle bounds.

Host leaf writes are proved by ``ud_formal_leaf``. The leaf side waits
for an idle cycle of its sub-bank and claims the next read of any tenant
only after the write has lost 254 cycles once its spacing allows it, so
the write loses at most 256. The job fails on a copy that claims after
255 and on a copy whose claim spares urgent admissions.
``ud_score_leaf_sva`` counts the cycles a write waits and loses, checks
the 256-cycle and 316-cycle bounds in every traffic pattern, and checks
the idle cycle between leaf writes that the proof assumes.

Mutation testing
----------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy
of the tree, builds it and runs the row's catching test. Only a failing
test counts as a kill. A build error or a wall-clock time-out never does,
while the testbench's cycle watchdog does. Each catching test first runs
on the unmodified tree and must pass there, except for cases listed in
``dv/known_issues.txt``. A failure of such a case alone is no kill,
because it fails without the mutant too. The 30 rows were drawn once by
``make mutants-draw``, half of them on control lines, and later draws only
add rows. A unit's rows run once that unit's own tests pass
(``dv/mutants/enabled.txt``). Up to two survivors may be waived with the
argument for their equivalence (``dv/mutants/waived.txt``). Row 2 is
waived. It is proved equivalent at the reduced size by
``scripts/mutant_proof.sh``, a SymbiYosys k-induction miter of
``ud_egress`` with and without the mutated line, which runs outside CI
because the proof takes about a quarter of an hour. With
``MUTANT_SIZE=full`` the script runs the miter at the shipped size, where
its induction step did not finish within an hour, and with
``MUTANT_SIZE=layout`` at the layout size. The script also takes rows of
``ud_sched_queue``. Row 15 drops the reset of the output register's
``tuser`` payload and is caught by ``reset_sweep``, because the reset
check sees the last record's class and flags on ``dec_tuser`` in reset.
Other survivors are listed as known issues in
``dv/mutants/survivors.txt`` and in the README. Row 7 is one of them. It
is proved equivalent at the reduced and layout sizes by the queue miter,
but not at the shipped size.

Still to be written
-------------------

The unit case ``bubble_one_beat`` gives a tenant without wheel slots
one-beat messages a few cycles apart. Such a tenant loads a message bound
beside a busy port in the cycle after its bind (R4-2), so the case is
listed as a known issue.

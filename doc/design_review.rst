Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. A second reading of
the plan and the requirements raised five more cases, listed under R2, and
a review of the two changes made during design raised fourteen, listed
under R3. A review of the scheduler's timing change raised four, listed
under R4, a review of the closure changes seven, listed under R5, and a
review of the drop order and host-write changes eight, listed under R6,
a review of the scoring admission change five, listed under R8, and a
review of the isolation change behind the banks nine, listed under R9.
Each row gives the failing case, its severity, the fix or the
reason for none, and the test that covers it. A row whose case has no
test yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A tenant's issuing context changes while a granted row of the old
       context is still in the bank pipeline, so the row compares the new
       message's fields and clears the new message's leaf vectors.
     - Data corruption
     - Every grant carries its context and operand port. Each tenant
       offers two operand vectors, and merge and completion use the
       context tag. A bank moves on to the next context as soon as the
       current one has no rows left in that bank.
     - ``dr1_back_to_back`` (top level), ``test-sched``
   * - DR-2
     - A later message binds to a freed context while an earlier one is
       still waiting to be queued, and decides first.
     - Per-tenant order broken
     - The queue tail is reserved at the message start and counts as
       queued.
     - ``dr2_queue_race`` (top level), ``test-sched``
   * - DR-3
     - The host rewrites the old descriptor after a commit while queued
       messages still run on it.
     - Data corruption
     - Per-slot in-flight counts. Writes to a slot that is active or in
       flight get SLVERR, and a drained bit per slot tells the host.
     - ``write_guard``, ``test-regs``
   * - DR-4
     - A referenced field never lands (short message, ``tlast`` cut,
       malformed skip), so the context never finishes and the tenant
       hangs.
     - Hang
     - The ingress reports the absent fields at every message end. Work
       that needs one is dropped and counted.
     - ``truncated``, ``test-ingress``
   * - DR-5
     - Tokens count rows but fairness counts lanes, and a 32-slot wheel
       cannot express 1:1:1 within 5%.
     - Fairness target missed
     - Share is counted in rows. Backlogged tenants are served by deficit
       round robin alone.
     - ``fairness_equal``, ``fairness_weighted``
   * - DR-6
     - A bad frame closes while one of its records is in scoring or
       decide, which do not check frame tags, so it leaves without a
       cancel.
     - Data corruption
     - Frame tag and void bit travel with the work through scoring and
       decide. Records are checked against closed frames at the output
       queue and the output register.
     - ``dr6_close_sweep``, ``bad_frame``
   * - DR-7
     - A saturating tenant's cancels go out ahead of everyone and delay
       the latency tenant by about 80 cycles.
     - Isolation breach
     - A tenant's cancels go out in its own arbiter turn.
     - ``dr7_isolation_bad_frame``, ``cancels_tenants``, ``bad_frame``
   * - DR-8
     - A commit or a field-table write takes effect in mid-message.
     - Data corruption or hang
     - Field entries and the active slot are latched at message start. A
       commit flips only at a message start. Field-table writes to a type
       in use are refused.
     - ``commit_type_race``, ``write_guard``, ``commit_race``,
       ``test-ingress`` (latch), ``test-regs`` (field lock)
   * - DR-9
     - Partly filled rows make a 2,048-node model set need 88 rows per
       message against 64.
     - Throughput target missed for such models
     - None within eight banks of 32 comparators, because a row holds all
       its comparators for one cycle. The specification states that the
       figure holds for models in full rows. The overload is absorbed by
       each tenant's own queue.
     - ``overload_partial``
   * - DR-10
     - Shared one-per-cycle stages (arbiters, host writes, cancels) let a
       bursting tenant delay one inside its share.
     - Isolation breach
     - Tenants that are not backlogged go first at every shared stage.
       Host writes take only idle cycles.
     - ``isolation_load``, ``isolation_seven``, ``host_load``,
       ``isolation_burst``
   * - DR-11
     - With one cycle budgeted for grants, eight rows waiting in one bank
       take the decision to 27 cycles.
     - Latency target missed
     - The budget allows eight grants, packs compare with operand select
       and merge with completion, and bypasses an empty output queue. It
       totals 23 cycles.
     - ``latency``
   * - DR-12
     - A prefix pass spends the token that the full pass needs, adding up
       to seven cycles.
     - Latency target missed
     - A prefix pass is made only in the owner's own wheel slot and
       never costs the full pass its grant.
     - ``prefix_early``, ``prefix_tie``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix and status
     - Covering test
   * - R2-1
     - Three grants of one tenant land in consecutive cycles from
       contexts A, B and C. When A's row reaches operand select the
       tenant offers only B and C, so A compares another message's
       fields.
     - Data corruption
     - Fixed. A tenant holds its next issuing-context switch while a
       grant on the port it would reuse is less than two cycles old. An
       assertion in the scheduler (``a_port_operand``) checks in every run
       that a granted row reads its own context's vector.
     - ``test-sched``, and the port assertion in every top-level test
   * - R2-2
     - A message dropped as truncated frees its context while its rows
       are still in the bank pipeline. The next message takes the
       context, and the late merge clears its leaf vector.
     - Data corruption
     - Fixed. A dropped context stays allocated until every granted row
       has merged.
     - ``truncated_reuse``, ``test-sched``
   * - R2-3
     - A tenant owns 8 of 32 wheel slots and has eight rows in one bank
       waiting on the last beat. With at most two banked tokens the
       eighth grant comes about 21 cycles after the first.
     - Latency target missed
     - See R2-4. The specification defines a model that fits its
       reserved share by the owned slots in every window of eight
       cycles.
     - ``latency``
   * - R2-4
     - At the start of a burst no tenant is backlogged yet, so eight
       tenants with tokens meet in round robin and the last is granted
       seven cycles later than when alone.
     - Isolation breach
     - A tenant that is not backlogged is granted only in its own wheel
       slots, with no banked tokens, so its timing does not depend on any
       other tenant. Slots whose owner has no ready row go to backlogged
       tenants by deficit round robin.
     - ``isolation_burst``
   * - R2-5
     - A row references a field outside the model's feature mask. The
       row never becomes ready, the message is never dropped, and the
       tenant's contexts fill for good.
     - Hang
     - Fixed. The head row's feature mask is checked against the model's
       feature mask before the row waits, and a mismatch faults the
       tenant.
     - ``fault_feature``, ``test-sched``

Review of the plan changes
--------------------------

The two changes made during design (grants only in the owner's wheel
slots, and the per-bank look-ahead to the next context) were reviewed in
the same way, from the requirements, the architecture and the interface
specification only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix and status
     - Covering test
   * - R3-1
     - Two subscribed messages whose last referenced beats are one cycle apart,
       each with eight rows in one bank, give the second a latency of 30 cycles
       although the model fits by the old per-message definition.
     - Latency target missed
     - The specification now defines fitting a share by the rows of all
       messages whose last referenced bytes arrive within eight cycles, over
       wrapping windows.
     - ``latency``, ``isolation_load``
   * - R3-2
     - A slot owner that becomes backlogged for a moment loses its own slots to
       deficit round robin. A two-message burst then costs it 21 cycles under
       saturation, and a longer one drops its messages for good.
     - Isolation breach
     - Fixed. The slot owner is granted in its own slot whenever it has a ready
       row, backlogged or not, and that grant is not charged to its deficit.
     - ``isolation_seven``, ``isolation_load``, ``test-sched``
   * - R3-3
     - A host row write that has waited 256 cycles takes the cycle of a slot
       owner with a ready row, adding eight cycles to it.
     - Isolation breach
     - Fixed. A claimed cycle holds only grants to backlogged tenants, and the
       claim stays up until the write. This fix was later replaced by the
       one-cycle claim of R5-6.
     - ``host_claim_rows`` (row commits that wait 256 cycles),
       ``isolation_load`` and ``host_load`` (table loads under traffic)
   * - R3-4
     - With a commit between them, two messages use disjoint banks, the younger
       finishes first, and a scorer that admits the oldest finished context
       sends its record first.
     - Per-tenant order broken
     - No change. Scoring admits only the tenant's oldest live context, and it
       waits until that context has finished.
     - ``test-sched`` (admission order checked in every test)
   * - R3-5
     - A context dropped while it holds the older operand port keeps its rows
       pending, so the younger context never gets that bank.
     - Hang
     - No change. A dropped context stops being a candidate in the next cycle,
       and the younger context takes over every bank at once.
     - ``truncated_reuse``, ``test-sched``
   * - R3-6
     - A port loads a context in the same cycle as the ingress updates that
       context, and keeps the vector without the update.
     - Data corruption
     - No change. Operand select reads the context's stored vector two cycles
       after the grant decision, so it holds the update of the load cycle. An
       assertion now checks in every run that each field a granted row reads
       has landed, or has a known byte for a prefix pass.
     - Every top-level test (assertion ``a_operand_landed``)
   * - R3-7
     - A fault found on the new model's first row drops messages still running
       on the old model, and which ones depends on timing.
     - Specification gap
     - The specification states that a fault drops every message of the tenant
       whose record has not entered its output queue, on either model, and that
       the count of decisions and drops stays exact.
     - ``fault_feature``, ``fault_partition``
   * - R3-8
     - The fairness target had no stated measure, and summing over banks fails
       for tenants whose rows sit in different banks.
     - Specification gap
     - The specification measures share per bank over the cycles that deficit
       round robin divides.
     - ``fairness_equal``, ``fairness_weighted``
   * - R3-9
     - The isolation target, "alone", "saturate", wrapping windows and the
       cycle in which backlog is sampled were not defined.
     - Specification gap
     - The specification defines alone, saturating tenants and wrapping
       windows. The cycle in which backlog is sampled is given in the
       specification's section on backlog timing.
     - ``isolation_load``, ``isolation_seven``, ``backlog_timing`` (the
       sampling cycle)
   * - R3-10
     - Four trees of one bank in slots of one parity share a leaf sub-bank, and
       the leaf reads alone take the decision to 25 cycles.
     - Latency target missed
     - Fitting a share now also requires at most two trees per leaf sub-bank.
     - ``latency``
   * - R3-11
     - A tenant with many trees holds every leaf sub-bank, and at the output a
       tenant that is not backlogged waits for its turn among the others.
     - Isolation breach
     - Fixed at the output. A tenant with cancels to send or a second record
       waiting counts as backlogged there. Leaf reads already serve tenants
       that are not backlogged first. Collisions between tenants that all go
       first remain, as the specification states.
     - ``dr7_isolation_bad_frame``
   * - R3-12
     - A host leaf write never finds an idle leaf cycle under saturating
       scoring, so the load port and every commit wait forever.
     - Hang
     - Fixed. A leaf write takes any cycle its RAM reads no leaf, and after
       waiting holds back only a tree that backlogged tenants alone need, at
       most once in 64 cycles. The host-write change reviewed under R6
       replaced the condition on backlog, and the claim now holds the read
       whichever tenant it belongs to.
     - Assertions in ``ud_score``, and a probe of 200,000 cycles with up to
       eight saturating tenants that is not in the suite.
       ``host_claim_leaves`` reads a sub-bank in every cycle beside three
       backlogged tenants and reaches the forced claim, whose write was
       answered 258 cycles after its W beat in ``make test``.
   * - R3-13
     - A field of the feature mask that no node tests is cut off, yet the
       context finishes and its record goes out, or not, depending on other
       tenants' load.
     - Data corruption
     - Fixed. A context is scored only once every field of its feature mask has
       landed, and a message missing one is dropped as truncated whatever the
       others do.
     - ``truncated``, ``truncated_reuse``
   * - R3-14
     - The bad-frame rule said no record of the frame is presented after its
       ``tlast`` beat, but the close reaches the output two cycles later, and a
       record held by backpressure must stay valid.
     - Specification gap
     - The specification gives the cycle boundary (records first presented up
       to two cycles after the ``tlast`` beat count as sent) and keeps a
       presented record valid.
     - ``dr6_close_sweep``, ``bad_back_to_back``, ``jumbo_bad_close``

Review of the timing change
---------------------------

The scheduler change made for timing was reviewed from the requirements,
the architecture and the interface specification only. It covers the
queue's overflow and pointer steps decoded from its registered count, one
row-table read per tenant and bank shared by both row windows, the bind's
readiness test against the ingress lanes, and the new backlog timing. The
latency budget was recomputed for its own case, a message bound well
before its rows become ready, and still totals 23 cycles, because a load
that takes the read from a full window costs no grant. No fault was found for a reset in
mid-operation, a bad frame that closes in the cycle in which backlog is
sampled, a fresh bind while the other lane lands a field, or the cycle
counts of the two documents, which agree once a grant is counted by its
decision, one cycle before ``grant_o`` is valid.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix and status
     - Covering test
   * - R4-1
     - A tenant owns slots 0 to 3 of every eight in bank 0 and has a
       four-tree model in two rows there. A one-beat message A arrives in
       cycle *X*, where the decision of *X*\ +2 uses slot 4, and a one-beat
       message B arrives in cycle *X*\ +4. A's rows are granted in *X*\ +6
       and *X*\ +7, and B's in *X*\ +8 and *X*\ +9. By the backlog timing
       both contexts count in the decisions of *X*\ +7 and *X*\ +8, so the
       tenant is backlogged although it fits its share and never fills its
       contexts. Under saturation a host write to bank 0 whose 256 cycles
       of waiting end in *X*\ +7 takes that slot, and B's second row waits
       for the next owned slot, in *X*\ +14. B's latency rises by five
       cycles, three above the tenant's worst case alone, which is A's.
     - Isolation breach
     - Fixed for row writes. A claimed row write holds a backlogged slot
       owner's grant in its own slot only while the owner's queue holds
       an entry, so the tenant of this case keeps its slot and the
       two-context clause still counts for deficit round robin. The
       scheduler bench shows owners granted under claims, and
       ``review_claim_isolation`` now puts forced row commits at 12 of the
       16 phases of the case, where the tenant kept 21 cycles against 21
       alone (25 before the fix) with its 768 records identical in ``make
       test``. The
       specification's claim
       bound now holds while the queue of every slot owner of the bank
       holds an entry. Leaf-write claims follow the same rule (R4-5). The
       priority at the shared stages still reads the full backlog flag and
       remains open, so such a tenant can lose its priority at leaf reads
       and at the output in the same cycles. The row claim of this fix was
       later replaced by the one-cycle claim of R5-6, which takes the cycle
       whichever tenant would have had it.
     - ``claim_owner`` (``test-sched``), ``host_claim_rows``,
       ``review_claim_isolation`` (top level)
   * - R4-2
     - A tenant owns every slot of bank 0 and has the budget's eight rows
       there. A message of 8 bytes arrives in one beat in cycle *X* and is
       bound in *X*\ +2. Its load takes the bank's read in the cycle that
       its first grant empties the window, so the second row is granted in
       *X*\ +4, the eighth in *X*\ +10, and the record is presented in
       *X*\ +24, one cycle later than the budget's 23. The next message, one
       beat in *X*\ +8, then makes the tenant backlogged in the decision of
       *X*\ +11 as in R4-1, and a claimed host write taking that slot gives
       it 25 cycles under saturation.
     - Latency target missed
     - Fixed for a tenant inside its share. The case as written does not
       occur, because a message bound to a tenant that has been idle for two
       cycles without a row-table write issues from the full window
       prefetched while idle. Its eighth row is granted in *X*\ +9, so its
       context no longer counts in the decision of *X*\ +11 and the next
       message does not make the tenant backlogged. Two related cases
       occurred. A window that held one row while it was granted every cycle
       lost a cycle to the next load of the other port. The served port now
       takes the bank's read ahead of a load while its window holds fewer
       than two rows, and a load that does not get a bank's read starts that
       bank's window empty, so ``bubble_one_beat_pairs`` passes. A message
       bound while the previous context still held a port was loaded in the
       cycle after its bind, so with one-beat messages eight cycles apart the
       first row of the second one, whose beat is taken in *X*\ +8, was
       granted in *X*\ +12 instead of *X*\ +10, and its record came 25
       cycles after its beat. A tenant that owns wheel slots and is not
       backlogged now keeps the model's first rows prefetched on its free
       younger port whenever no context waits for it, and issues such a
       message in its bind cycle. ``review_load_window`` now measures 23
       cycles in ``make test``. The same prefetch for every tenant also
       passed ``bubble_one_beat``, but gave tenant 1 15 overflow drops in
       the ``line_rate`` run of ``test-sched`` on seed 3115 (``make test``),
       where every bank went without a grant in 86 to 88 cycles of the feed
       instead of 64 or 65. A load in the bind
       cycle instead, one cycle later than the prefetch, gave 10 drops. The
       read priority alone leaves that run as it was, so the drops come from
       the earlier start of the other tenants' messages, which deficit round
       robin serves first, and not from lost reads. A tenant without slots
       therefore keeps the delay, which ``bubble_one_beat`` shows. Because
       every row-table write drops the prefetch, a message that starts in the
       cycle after a host row write of any tenant is still loaded late. A
       one-beat case in the latency test is still to be added.
     - ``review_load_window`` (top level), ``bubble_one_beat_pairs`` (unit),
       ``bubble_one_beat`` (unit, fails for a tenant without slots)
   * - R4-3
     - A tenant's four contexts are busy and its queue holds 16 entries.
       In the cycle in which the oldest entry is bound to a released
       context, a new subscribed message starts and reserves an entry. The
       specification does not say whether the queue is full in that cycle,
       although ``DROP_OVERFLOW`` and the records show the outcome. The
       architecture decodes overflow from the registered count, which is
       16, so as written an entry is dropped although the bind frees one.
       If the dropped entry is the oldest, its message gets both a record
       and a drop.
     - Specification gap
     - Specification fixed. The RTL already decodes overflow from the
       registered count together with the cycle's pop, and a popped head is
       never marked as an overflow, so nothing is dropped in this case. The
       specification now states that a bound entry leaves the queue before
       the new messages of its cycle are counted, and that an entry is
       never both bound and dropped. The architecture says the same of the
       decode. Checked by reading the queue, without a new test.
     - None yet
   * - R4-4
     - A tenant's four contexts hold messages, and the type byte of its
       fifth message arrives with the beat taken in cycle *X*, a few cycles
       before or after the oldest record is first presented. Whether the
       fifth message is queued, and so whether backlog starts with the
       decision of *X*\ +3, depends on the cycle in which the oldest context
       is released, which the specification does not give in terms of the
       ports. The table has no row for a queued entry that leaves the queue
       when it is bound, so the end of queue backlog cannot be checked
       either.
     - Specification gap
     - Specification fixed. The backlog timing now has a row for a queued
       entry that leaves the queue at its bind (first decision *c*\ +1),
       and gives the release in port terms. A context is freed in the cycle
       before ``dec_tvalid`` first presents its record, in cycle *R*, when
       the output queue is empty and ``dec_tready`` is high, and earlier
       otherwise. The oldest
       queued entry is bound in *R*, or in *R*\ +1 when its message ended
       with a beat taken in *R*\ -3. While the queue is empty, a message
       whose type byte comes with a beat taken in *R*\ -2 or later is
       bound at once instead of queued. Checked by reading the scheduler,
       the queue and the output stage, without a new test.
     - None yet
   * - R4-5
     - A tenant inside its share has message A in scoring and messages B
       and C fully arrived with rows still to issue, so its two contexts
       make it backlogged while its queue is empty. A is admitted in such
       a cycle and is not urgent. A leaf-write claim on a sub-bank that A's
       trees read can then hold A's read there and delay A's record by a
       cycle against the tenant alone.
     - Isolation breach
     - Fixed at first by a leaf-write claim that held a read only when
       every job and request that needs the target sub-bank was not urgent
       and belonged to a tenant whose queue held an entry, checked by an
       assertion on the tenant of every held read. The host-write change
       reviewed under R6 removed that condition, its queue flags and its
       assertion. The claim now holds the read whichever tenant it
       belongs to, at most once in 64 cycles, so A's record can be one
       cycle later than alone, which the isolation target allows. No test
       has been shown to reach the case.
     - ``host_claim_leaves`` (top level, passes, but not shown to reach
       this case)

Review of the closure changes
-----------------------------

The changes made to close timing and the isolation findings were
reviewed from the requirements and the documents only: the registered
prefix shadow compares and the tree set carried in the score request,
the row claim that leaves a slot owner with an empty queue its slot, the
row window with a registered pop, three rows and an early start for slot
owners, and the leaf claim that holds only reads of tenants with queued
work. The latency budget was recomputed and still totals 23 cycles. The
fix column below was then checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix and status
     - Covering test
   * - R5-1
     - A slot owner's prefix pass of row *r* is decided in *d*, and its
       full pass, once *r* is ready, in *d*\ +2. The window retires *r*
       by the registered pop in *d*\ +3, and the prefix pass merges
       resolved in the same cycle, which the architecture also lets
       retire the head. Row *r*\ +1 would then never be compared.
     - Data corruption, as documented
     - Specification fixed. The RTL clears the prefix pass's record when
       it applies a registered pop, so a resolved merge after a full
       grant of its row retires nothing (assertion ``a_resolve_head``).
       The architecture now says that a row is retired once.
     - ``prefix_early``, ``prefix_tie`` (top level), scheduler bench
   * - R5-2
     - A message cut by ``tlast`` has a prefix pass of row 0 in flight
       when a one-beat message of the same tenant issues row 0 from the
       prefetched window. The documented shadow compare matches rows
       only, so the new full pass would not count and its message would
       be scored early or never.
     - Data corruption, as documented
     - Specification fixed. The compare includes the tenant and the
       context, and a dropped context stays allocated until its last
       granted pass has merged, so the new message holds another
       context. The architecture now names the fields.
     - ``truncated_reuse`` (top level)
   * - R5-3
     - An idle slot owner holds a prefetch of its model's first rows when
       a commit to its other slot is accepted. The next message runs on
       the new model but would issue the old model's rows.
     - Data corruption, as documented
     - Specification fixed. The prefetch is tagged with the slot it was
       read for and counts only while that slot is active, so the
       message after a commit loads its own rows. The architecture now
       says so.
     - ``commit_race``, ``commit_type_race`` (top level)
   * - R5-4
     - A tenant's job admitted while it was backlogged waits for a leaf
       sub-bank, and a later job of the same tenant is urgent. The
       architecture lets a leaf claim hold the older job's read, and the
       interface does not.
     - Specification gap
     - Specification fixed. The score unit gives an older job of a
       tenant the urgency of its younger ones, so a claim never holds a
       read of a tenant with an urgent job, as the interface says. The
       architecture now says the same.
     - None yet
   * - R5-5
     - The rule for fitting a share said that a fitting tenant is never
       backlogged, while two fully arrived contexts can make it
       backlogged for a few cycles (R4-1).
     - Specification gap
     - Specification fixed. The rule now says that the tenant's queue
       stays empty and that such short backlog is possible. Priority at
       the leaf reads, the cross-bank adder, decide and the output still
       follows the full backlog flag, which is listed as a known issue.
     - None
   * - R5-6
     - A tenant owns every slot of bank 0 and keeps it busy in every
       cycle of a long frame without ever queuing. A row write to bank 0
       waits until the bank idles, which a feed without gaps between
       frames can postpone indefinitely, and the load port waits with it.
     - Specification gap
     - Fixed. Once a pending row write has lost 256 cycles to grants, it
       claims the bank's next cycle whichever tenant would have had it,
       with no condition on the tenants' queues, backlog or readiness.
       The claim is a one-cycle pulse. The arbiter grants nothing in the
       claimed cycle and its wheel and deficit counters stand still for
       it, so the owner of this case has each of its slots one cycle
       later and loses none. A claim adds at most one cycle to the worst
       case of a tenant that fits its share, and the fit rule now asks
       that the tenant leave one of its slots in each bank unused in every
       256 cycles, so that the moved cycle is made up before the next
       claim. The row commit is
       answered at most 320 cycles after its W beat. ``ud_formal_claim``
       proves the bound on ``ud_sched_bank``, the grant register and
       ``ud_cmp_bank`` together, with every tenant input free, by
       k-induction at depth 4.
     - ``ud_formal_claim``, ``ud_formal_bank`` (formal),
       ``claim_row_bound``, ``host_claim_rows``,
       ``review_claim_isolation`` (top level), ``claim_owner``,
       ``eight_tenants_wheel`` (``test-sched``)
   * - R5-7
     - The claim bounds count from the write's request, which is not
       given in port terms, and the leaf claim works two cycles ahead of
       the RAM.
     - Specification gap
     - Fixed for row writes. The interface specification now gives the
       row commit's bound in port terms, from the handshake of the W beat
       that completes it to its B response or the next W beat being
       accepted: 2 to 320 cycles. The 320 are one cycle for the load
       port's request register, 62 cycles of spacing after a write to the
       same bank in the cycle before the beat, 256 cycles lost to grants
       and the claimed cycle, after which the response is presented. The
       bank's part, a wait of at most 319 cycles for a request that starts
       in any cycle, is proved, and the port's part is read from the load
       port. The leaf writes get their own row in that table.
     - ``ud_formal_claim`` (formal), ``claim_row_bound``,
       ``host_claim_rows``, ``host_claim_leaves`` (top level)

Review of the drop order and host-write changes
-----------------------------------------------

The plan for drops that retire in per-tenant order at the output-queue
head, the hard bound on host table writes and the one in-share rule at
the shared stages was reviewed from the requirements and the documents
only, while the RTL was being written. The review found eight cases. Each
fix below was made before the change was merged, and the fix column was
then checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R6-1
     - A tenant owns every slot of bank 0 and its model keeps the bank
       busy in every cycle. The host writes rows into bank 0, so every
       write claims a cycle, at least 320 cycles apart. Each claim moves
       all of the tenant's later messages by one cycle, because it never
       leaves a cycle in which the delay could drain, and a 9,000-byte
       frame with three claims ends at 26 cycles.
     - Missed target
     - The fit rule asks a tenant inside its share to leave, in each bank
       where it owns slots, one owned slot without a ready row in every
       256 cycles, so a moved cycle is made up before the next claim. A
       share that is used in every cycle is outside the fit rule, and a
       host write then costs it one cycle per claim. The latency budget
       gives the one-claim case (24 cycles).
     - ``claim_row_bound``, ``review_claim_isolation``,
       ``host_claim_rows`` (top level)
   * - R6-2
     - With the queue flag as the only test, a tenant without wheel
       slots and with an empty queue would be urgent at scoring
       admission and at the leaf reads, and seven such tenants finishing
       with the protected tenant would delay it by seven cycles.
     - Missed target
     - Scoring admission and the urgent flag that the score unit latches
       count a tenant as inside its share only while it owns wheel slots
       and its queue is empty. A tenant without slots is admitted in age
       order behind, and its jobs are not urgent at the leaf reads or
       the cross-bank adder. The bank arbiter keeps its own backlog flag,
       under which a tenant without a slot in a bank is backlogged there.
     - ``share_priority``, ``isolation_seven``, ``isolation_load`` (top
       level)
   * - R6-3
     - The queue's overflow counts are registered, so they reach the
       overflow hold a cycle late. An entry pushed out in cycle c and a
       bind in cycle c+1 would give the drop to the message after the
       bound one, which counts it out of order.
     - Order broken
     - A bind takes the hold together with the previous cycle's
       registered drops, which are all older than the bound entry, and
       the hold restarts from zero, so the drops of the bind's own cycle
       reach the next bind.
     - ``ud_formal_tenant_drop_count`` (formal), ``drop_order`` (top
       level), ``test-sched``
   * - R6-4
     - A queue entry marked as dropped binds while older contexts are
       still unscored. If it left as a token at once, its drop would be
       counted before their records.
     - Order broken
     - A bound marked entry is offered like any context, when it is the
       tenant's oldest unscored context and an output credit is free. The
       documents say so.
     - ``ud_formal_tenant_drop_count`` (formal), ``drop_order`` (top
       level)
   * - R6-5
     - A record enters its output queue behind a stalled record and its
       tenant then faults. The interface dropped work whose record had
       not entered the output queue, while the retire rule drops a record
       that reaches the head while the tenant is faulted.
     - Document
     - The interface states one cut. A record that reaches the head while
       ``FAULT`` is set is dropped there, and one that reaches it after
       the host cleared ``FAULT`` is sent.
     - ``fault_feature``, ``fault_partition``, ``drop_order`` (top level)
   * - R6-6
     - A faulted tenant receives one message a beat. Its dropped messages
       pass the output queue as tokens, which a context turns round in
       about eleven cycles, so the queue fills and most of the burst is
       pushed out and counted as overflow.
     - Document
     - None in the RTL. The interface states that a faulted tenant's
       messages pushed out of a full queue count in ``DROP_OVERFLOW``,
       and the counters still add up to the subscribed count.
     - ``drop_order`` (top level)
   * - R6-7
     - The last fault token of a tenant retires and its credit returns.
       A message that starts in the next cycle is counted at once by the
       scheduler while the registered output event still steps
       ``DROP_FAULT``.
     - Document
     - ``ud_regs`` adds both sources in one cycle, and the interface says
       that ``DROP_FAULT`` can step by two.
     - ``test-regs``, ``drop_order`` (top level)
   * - R6-8
     - Stale text: the wheel and banked tokens that hold under a claim,
       claims ranked by the queue flag, wheels that advance together,
       drops counted in the cycle they happen, the 319-cycle row bound
       under queued owners, and urgency inheritance under a latched flag.
     - Document
     - The interface says that a claimed cycle stops the wheel and the
       deficit counters, that a claim takes the cycle whichever tenant
       would have had it, that a bank's wheel stands still in its claimed
       cycles, that drop counters step when the message retires at the
       output-queue head, and gives the row and leaf bounds in port terms.
       An older job still takes the urgency of a younger job of its
       tenant at the leaf reads.
     - ``backlog_timing``, ``claim_row_bound``, ``claim_leaf_bound`` (top
       level)

Release reading of the documents
--------------------------------

Before release the interface, architecture and review documents were
read against the RTL, and every difference was settled. The document was
fixed where it was wrong or silent, which covered reset outputs, the
output-queue depth, the order of drop causes and of fault sources, read
timing and the field-write and commit boundaries in port terms. One case
was a fault of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R7-1
     - Tenants A and B each read a leaf outside their leaf range, A in
       bank 0 and B in bank 1, and both reads are answered in the same
       cycle. The score unit reports one leaf fault a cycle, the lowest
       sub-bank's, so B's message is dropped and counted in
       ``DROP_FAULT`` but B's ``FAULT`` stays clear and B keeps running.
     - Fault lost
     - Fixed. Each tenant's first unreported leaf fault is held, and one
       tenant is reported a cycle, in round robin from the last one
       reported, so a held fault reaches the registers within eight
       cycles. A lone fault is reported in the same cycle as before. The
       assertions ``a_fault_kept`` and ``a_held_reported`` in
       ``ud_score_fault`` check both in every run.
     - ``fault_leaf_pair`` (top level), ``ud_formal_leaf``

Review of the scoring admission change
--------------------------------------

Top-level tests written from the sharing targets, and a reading of the
stages behind the banks and of the port constraints, found the faults
below. The admission change that fixes the first two was then read
against the same cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R8-1
     - Eight tenants without wheel slots, each with 256 nodes in one full
       row per bank, at line rate. The score unit kept one of its four
       jobs for urgent requests, and a job stays from admission to the
       adder for four cycles or more, so requests that are not urgent were
       admitted three in four cycles. Each tenant dropped 57 or 58 of 300
       messages.
     - Missed throughput target
     - Fixed. Each tenant has two scoring jobs of its own, and every
       tenant is admitted in the cycle it asks while one of its own jobs
       is idle, with no pool and no reserve.
     - ``throughput_noslot``, ``throughput_noslot_seven``,
       ``throughput_noslot_leaf``, ``throughput_slot_blocks`` (top level)
   * - R8-2
     - A tenant inside its share finishes a message in the same cycle as
       up to five oversized tenants whose queues happen to be empty. All
       of them are urgent, admission takes one a cycle, and the tenant
       waits five cycles (21 against 16 alone).
     - Isolation breach
     - Fixed at admission by the per-tenant jobs, which no other tenant
       can delay. The output ranks by the urgent bit that each decision
       carries from its admission, instead of by the feature-vector queue
       at the time of output.
     - ``share_case_b``, ``share_case_b_beat``, ``share_priority`` (top
       level)
   * - R8-3
     - Eight tenants that all fit their shares, each owning one slot in
       eight of every bank but a different slot in each bank, finish every
       message in the same cycle. Their eight records are ready together,
       and the output sends one a cycle, so the last waits seven cycles.
     - Missed isolation and latency targets
     - No fix within one record a cycle at the output. The fit rule now
       asks that a tenant own the same slots in every bank, so that
       tenants inside their shares finish in different cycles.
       ``share_case_a`` keeps the failing case and is listed as a known
       failing test.
     - ``share_case_a`` (fails, listed), ``share_case_a_aligned`` (top
       level)
   * - R8-4
     - The minimum output delay of every unit was +128 ps, which relaxes
       the hold check at an output to -128 ps, while every receiving unit
       is hold-fixed for inputs that hold until 128 ps after the edge. A
       flop that drives an output directly passed both unit layouts and
       changes its output about 27 ps after the edge at the fast corner.
     - Hold violation between units
     - Fixed. The minimum output delay is -128 ps, so the layout of every
       unit holds its outputs as long as the receivers assume. The unit
       runs of ``make synth`` report output hold apart, because nothing
       repairs hold before placement.
     - ``make pnr``, ``make synth`` (whole top)
   * - R8-5
     - A reset that falls one cycle after the output register loaded a
       record. Removing the reset of the register's ``tuser`` payload
       leaves the record's class and flags on ``dec_tuser`` through the
       whole reset, and no test compared the data outputs in reset.
     - Wrong outputs in reset
     - Fixed in the testbench. Every test compares every output with its
       reset value at every clock edge in reset, and mutant row 15 is
       caught by this check instead of being waived.
     - ``reset_sweep`` and every reset test (top level)

Review of the isolation change behind the banks
-----------------------------------------------

Two top-level cases showed tenants inside their shares delayed by other
tenants behind the banks, and the change that fixes them (a fit check on
urgency and one wheel hold for all banks) was then reviewed from the
requirements, the architecture and the interface specification. The
reviewed cases were worked by hand and with a small model of the leaf
sub-banks and the adder entry, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test
   * - R9-1
     - A 32-tree tenant inside its share with one-beat messages 8 or 9
       cycles apart, beside seven slot owners whose models are larger
       than their shares. After a long frame that the seven catch up on,
       their queues are empty and their messages urgent, so their older
       jobs go ahead at the leaf sub-banks and the adder entry. The
       tenant reaches 24 and 25 cycles against 22 alone.
     - Isolation breach
     - Fixed. A message is urgent only when its model fits its tenant's
       slots: in every bank no more rows than the fewest slots the tenant
       owns in eight consecutive slots, and at most two trees per leaf
       sub-bank.
     - ``share_oversized_beat`` (top level), ``test-sched`` (urgency
       model)
   * - R9-2
     - Four tenants inside their shares that own the same slots in every
       bank, after 28 forced row claims spread over banks 1 to 7. Each
       claim held only its own bank's wheel, so bank *b* ended *b* slots
       behind bank 0, the tenants' last rows were granted in the same
       cycle, and they reached 22, 23, 24 and 25 cycles against 22 alone.
     - Isolation breach
     - Fixed. The claims of all banks form one wheel hold, so every wheel
       stands at the same slot.
     - ``claim_wheel_step`` (top level), ``ud_formal_bank`` (proof with
       a free wheel hold), ``a_wheels_in_step`` (assertion)
   * - R9-3
     - Seven tenants whose models pass the fit check each get two
       one-beat messages back to back, with empty queues. Backlogged by
       two arrived contexts, they take the rows of the watched tenant's
       slot cycle in the banks where it has no row, finish in its cycle,
       and are urgent. The round robin at admission can put the watched
       tenant last, six cycles later than alone.
     - Isolation breach
     - Fixed by aligning urgent requests with their tenant's slots
       (R10-1).
     - ``share_burst_owners`` (top level)
   * - R9-4
     - A job on an oversized model, admitted before a commit to a
       fitting model, is raised to urgent by the next job of its tenant,
       and takes a leaf sub-bank shared with the watched tenant for six
       cycles.
     - Isolation breach
     - Fixed. A record is not urgent while an earlier record of its
       tenant that was admitted without urgency has not been written
       into the output queue.
     - ``share_commit_raise`` (top level, fails without the rule),
       ``test-sched`` (urgency model)
   * - R9-5
     - A frame with two messages of each of seven fitting tenants closes
       bad. Their 14 tokens are urgent, older than the watched tenant's
       job, and enter the adder ahead of it, eight cycles later than
       alone.
     - Isolation breach
     - Fixed. Tokens are never urgent. The score unit still raises a
       token when a younger record of its tenant is admitted as urgent,
       so at most one token a tenant can go ahead. Listed as a known
       issue.
     - ``share_token_close`` (top level, fails without the rule),
       ``test-sched`` (urgency model)
   * - R9-6
     - Seven fitting tenants whose frame closed bad hold urgent records
       behind their own cancels. When the cancels are sent, all seven
       have urgent heads together, and a record of the watched tenant
       can wait seven cycles in the output's first class.
     - Isolation breach
     - Not fixed. Giving first class only to a record that reaches an
       empty output queue while its tenant has no cancels to send is a
       change of the output unit. Listed as a known issue.
     - None yet
   * - R9-7
     - The documents counted the claims of the backlog timing in the
       claimed cycle, said a claim delays only messages in the claimed
       bank, and said a tenant inside its share finishes its messages in
       its own slot cycles, which a prefix pass or a late field of the
       feature mask can move.
     - Documentation
     - Fixed in the interface specification and the architecture.
     - None needed
   * - R9-8
     - The bank proof tied the wheel hold to the bank's own claim, so a
       wheel held by another bank's claim was never checked.
     - Verification gap
     - Fixed. The hold is a free input of the proof, assumed set in the
       bank's own claimed cycles.
     - ``ud_formal_bank``
   * - R9-9
     - Four tenants inside their shares with two trees each in one leaf
       sub-bank own consecutive slots and finish one message each in four
       consecutive cycles. The sub-bank reads one leaf a cycle, so the
       last tenant's two reads come three cycles later than alone.
     - Isolation breach
     - Fixed by a second read of every leaf sub-bank (R10-2).
     - ``share_leaf_pairs`` (top level)

Review of the aligned urgency and the second leaf read
------------------------------------------------------

Two top-level tests showed tenants inside their shares delayed behind
the banks by fitting slot owners that send short bursts, and by other
tenants inside their shares that keep two trees in one leaf sub-bank.
The first plan for the fix ranked urgent messages whose every row was
granted in an own slot above the other urgent ones. It was reviewed from
the requirements, the interface specification and the plan, with the
cases worked by hand and with a small model of the leaf sub-banks and
the adder entry, and replaced by the design below, which was then
checked against the same cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test
   * - R10-1
     - A tenant inside its share with one-beat messages beside seven
       fitting slot owners that send two messages back to back. Their
       second message makes them backlogged, their rows are granted by
       deficit round robin in other tenants' slot cycles, and several
       finish urgent in one cycle. The watched tenant reaches 25 to 27
       cycles against 22 alone.
     - Isolation breach
     - Fixed. An urgent request is offered only in cycles aligned with
       its tenant's slots (four cycles after a decision that used a slot
       aligned for the tenant), so urgent requests of different tenants
       never meet at admission.
     - ``share_burst_owners`` (top level, fails without the fix),
       ``test-sched`` (``owner_backlogged``, ``owner_on_time``),
       ``a_one_urgent`` and ``a_urgent_aligned`` (assertions)
   * - R10-2
     - Four tenants inside their shares with 32 trees each, two in every
       leaf sub-bank, on consecutive slots. Each needs two cycles of a
       sub-bank that reads one leaf a cycle, so the last of the four
       reaches 26 cycles against 23 alone.
     - Isolation breach, missed latency target
     - Fixed. Every leaf sub-bank keeps two copies of its RAM and reads
       two trees of the message it serves in one cycle, so a fitting
       model needs one cycle of each sub-bank. Host writes go into both
       copies in a cycle with no read, and the write bound is unchanged.
     - ``share_leaf_pairs`` (top level, fails without the fix),
       ``ud_formal_leaf`` (write bound, token passage, adder order)
   * - R10-3
     - First plan. Seven fitting tenants whose rows were granted in
       their own slots finish their messages when a field of the feature
       mask that no node tests lands, or when a straddling field settled
       by a prefix pass completes, all in the watched tenant's cycle and
       all ranked first. The watched tenant can wait seven cycles.
     - Isolation breach
     - Fixed by R10-1. A message whose finish waited for a landing waits
       for its tenant's next aligned cycle.
     - ``a_one_urgent`` (assertion in every top-level test). No directed
       test.
   * - R10-4
     - First plan. A tenant inside its share that two arrived contexts
       keep backlogged gets one row by deficit round robin, drops to the
       second rank and meets four fitting tenants' deficit-finished
       messages there, 25 cycles against 19 alone.
     - Isolation breach, missed latency target
     - Fixed by R10-1. Rank no longer depends on how the rows were
       granted, only on the cycle of the offer.
     - ``a_one_urgent`` (assertion in every top-level test).
       ``share_priority`` has a briefly backlogged tenant inside its
       share, but not this case.
   * - R10-5
     - The fit check did not test that a tenant owns the same slots in
       every bank. Seven tenants with rotated slots pass it, are urgent,
       and finish in the same cycle.
     - Isolation breach
     - Fixed. Fit requires the tenant's slot set to be equal in every
       bank.
     - ``test-sched`` (``wheel_skew``), ``a_same`` (assertion)
   * - R10-6
     - Aligning only with owned slots: a tenant owning six slots of every
       eight whose last row is a deficit grant in a free slot waits two
       cycles for its next slot, 25 cycles alone and shared.
     - Missed latency target
     - Fixed. A slot that no tenant owns is aligned for the owner of the
       nearest owned slot before it.
     - ``share_priority`` (top level), ``test-sched``
   * - R10-7
     - Two leaf faults of one tenant from the two reads of one sub-bank
       arrive in one cycle, and the interface did not say which address
       is latched.
     - Documentation
     - Fixed in the interface specification. The lowest bank, then
       sub-bank, then read 0, which holds the lower tree slot, wins.
     - None. ``fault_leaf_pair`` has faults of two tenants in one cycle,
       not two of one tenant.
   * - R10-8
     - The fit rule's reason said that up to eight tenants inside their
       shares could finish together, which contradicts its own last
       condition.
     - Documentation
     - Fixed in the interface specification.
     - None needed

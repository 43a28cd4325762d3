Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. A second reading of
the plan and the requirements raised five more cases, listed under R2. Each
row gives the failing case, its severity, the fix or the reason for none,
and the test that covers it. A test that has not been written yet is
marked as such, and its case is listed in the test plan.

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
     - ``test-sched``. Top-level test not written yet.
   * - DR-3
     - The host rewrites the old descriptor after a commit while queued
       messages still run on it.
     - Data corruption
     - Per-slot in-flight counts. Writes to a slot that is active or in
       flight get SLVERR, and a drained bit per slot tells the host.
     - ``test-regs`` (descriptor lock). Top-level test not written yet.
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
     - Not written yet
   * - DR-6
     - A bad frame closes while one of its records is in scoring or
       decide, which do not check frame tags, so it leaves without a
       cancel.
     - Data corruption
     - Frame tag and void bit travel with the work through scoring and
       decide. Records are checked against closed frames at the output
       queue and the output register.
     - ``bad_frame``. The run that times a bad close against each stage
       is not written yet.
   * - DR-7
     - A saturating tenant's cancels go out ahead of everyone and delay
       the latency tenant by about 80 cycles.
     - Isolation breach
     - A tenant's cancels go out in its own arbiter turn.
     - ``bad_frame`` (cancel order). The isolation run with a bad frame is
       not written yet.
   * - DR-8
     - A commit or a field-table write takes effect in mid-message.
     - Data corruption or hang
     - Field entries and the active slot are latched at message start. A
       commit flips only at a message start. Field-table writes to a type
       in use are refused.
     - ``commit_race``, ``test-ingress`` (latch), ``test-regs`` (field
       lock)
   * - DR-9
     - Partly filled rows make a 2,048-node model set need 88 rows per
       message against 64.
     - Throughput target missed for such models
     - None within eight banks of 32 comparators, because a row holds all
       its comparators for one cycle. The specification states that the
       figure holds for models in full rows. The overload is absorbed by
       each tenant's own queue.
     - Not written yet
   * - DR-10
     - Shared one-per-cycle stages (arbiters, host writes, cancels) let a
       bursting tenant delay one inside its share.
     - Isolation breach
     - Tenants that are not backlogged go first at every shared stage.
       Host writes take only idle cycles.
     - ``isolation_burst`` (saturating tenants). Host load during the
       run not written yet.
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
       never costs the full pass its grant. Prefix passes are not built
       yet.
     - Not written yet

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
       assertion in the scheduler checks in every run that a granted row
       reads its own context's vector.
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

Changes since the reviews
-------------------------

Two changes to the plan were made during design and have not yet had a
review of their own:

* The banked tokens of the bank arbiter were dropped. A tenant that is not
  backlogged is granted only in its own wheel slots (R2-3, R2-4).
* Each bank moves on to a tenant's next context as soon as the current one
  has no rows left in that bank, using the second operand port, so a
  context switch costs no bank cycle (DR-1).

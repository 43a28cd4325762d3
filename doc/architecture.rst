Uppsala-DTE microarchitecture
=============================

This guide is for the integrator and for anyone changing the RTL. The
ports, registers and behaviour seen from outside are specified in the
interface specification. Here you find how the block is built, how the
units talk to each other and where the cycles of the latency budget go.

The block runs on one clock and one asynchronous reset. It has no
synchronizers because the host ports arrive already synchronized.

Units
-----

.. code-block:: text

   feed ──► ud_ingress ──► ud_sched ──grants──► ud_cmp ──merge──► ud_leafvec
               │             ▲   │                 ▲                 │
               │             │   └──operand vectors┘                 │ exit leaf
               │             │                                       ▼
               │             └──────── score admission ───────► ud_score
               │                                                     │ sums
               ▼                                                     ▼
            ud_regs ◄──── counters, faults ──── ud_egress ◄──── ud_decide
          (APB, AXI)                              │
                                                  └──► decisions

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``ud_ingress``
     - Frame and message parsing, field extraction into comparison keys,
       landed masks and known-byte counts, truncation, frame close
   * - ``ud_sched``
     - Subscriptions, four contexts and a 16-entry feature-vector queue
       per tenant, the issuing
       context, row pointers and readiness, per-bank arbitration
       (``ud_sched_bank``), completion and scoring admission
   * - ``ud_cmp``
     - Eight banks of 32 rows by 32 lanes, partition check, operand
       select, compare, clear-mask decode and four-tree merge, host row
       writes and their claims
   * - ``ud_leafvec``
     - Leaf vectors per tree and context, exit-leaf finders
   * - ``ud_score``
     - Two scoring jobs per tenant, leaf fetch from two sub-banks per bank
       with two reads each a cycle, host
       leaf writes and their claims, per-bank partial sums, cross-bank
       adder tree, base scores and saturation
   * - ``ud_decide``
     - Compare-and-swap network for the top two classes, margin, fire
       rule, record build
   * - ``ud_egress``
     - Per-tenant output queues of 16 entries, sent bitmaps and cancels
       (``ud_egress_cancel``), token buckets, arbiter, output register
   * - ``ud_regs``
     - APB registers, AXI load port, descriptors, commit, counters, faults

Every structure that crosses a unit boundary is declared in ``ud_pkg``
and passed as a type parameter of the receiving module. The one
configuration struct, ``ud_pkg::UdCfg``, sets every count. Defining
``UD_REDUCED`` selects the reduced size that is synthesized and timed as
a whole. Defining ``UD_LAYOUT`` selects the smaller size that is laid
out unit by unit and simulated at gate level.

Unit contracts
--------------

Cycles below are counted from the cycle in which a feed beat is taken,
which is cycle 0.

Ingress to scheduler
~~~~~~~~~~~~~~~~~~~~

``ud_ingress`` registers the feed and extracts fields in the next cycle.
The update for a beat taken in cycle 0 appears on ``ing_o`` in cycle 2.
``ing_o`` has two message lanes. Lane 0 carries the message that owns
byte 0 of the beat. Lane 1 carries a message whose start falls later in
the same beat. A lane is valid in every cycle whose beat holds bytes of
its message, and also in the cycle of a start or end event that has no
bytes of its own. Lane 0 is older than lane 1 whenever both are valid.

A lane carries the message's full running feature vector with this beat's
bytes merged in, so a receiver can overwrite its copy. ``start`` marks the
first update of a message and carries its type. The type byte may sit in
the beat after the length byte, so the first update can come one beat
after the message's first byte, and its vector already holds that byte.
``done`` marks the last update, with ``absent`` set for every field that
did not land, whether or not it is valid for the type. A message may start and end in one update. The frame
close event is carried in the cycle of the ``tlast`` beat's update.

Scheduler to comparator banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``grant_o[b]`` is a register. A grant valid in cycle *g* is checked
against the tenant's row range and addresses the node RAM in cycle *g*.
In the same cycle the tenant's vector on port ``grant.port`` and the
model's feature mask are selected and registered beside the RAM read,
with one known flag per key byte. In cycle *g+1* each lane picks its
field from that register, and the compare result is registered. In cycle
*g+2* the clear masks are decoded and OR-reduced per tree, and
``merge_o[b]`` presents them combinationally. The leaf vectors and the
scheduler's row-done counters take the merge at the end of cycle *g+2*.

Each bank has its own arbiter, ``ud_sched_bank``. It reads the current
wheel slot and grants the slot's owner when it has a ready row, whether
backlogged or not. Otherwise it grants the owner's prefix pass when the
owner is not backlogged and its head row is prefix-ready, and otherwise
it runs deficit round robin among the backlogged tenants. A grant in the
owner's own slot is not charged to its deficit. The plan's banked tokens were dropped, because with
them two tenants inside their shares could meet at the start of a burst
and delay each other by up to seven cycles. Without them a tenant inside
its share sees the same grant cycles whatever the others do.

Each tenant offers two operand vectors, ports 0 and 1, and keeps a row
window for each. One port holds the issuing context, and the other holds
the next context with rows left, whose first row masks are already
fetched. A bank grants the older context's rows while it has rows left in
that bank, and the younger context's rows from the next cycle on. Rows
therefore leave each bank in message order, and no bank waits for a
slower one. When the older context has issued every row, the younger one
takes its place, and the freed port loads the following context once its
last grant is two cycles old, so a row always reads the vector of its
own context.

A row window holds up to three row masks in a ring, the head row and
the two after it. The two windows of a tenant share one read of each
bank's row table per cycle. The port that the bank serves takes the read
first while its window holds fewer than two rows and it has rows left to
fetch. A load comes next, then the served port, then the other port. A
load empties its windows. Each bank's first row is read in the load
cycle if the load gets that bank's read, and in a later cycle otherwise.
A window refills whenever a slot is free, so the served port can take a
grant every cycle, and a load of the other port never empties it.

A window stores each row mask as it was read and registers the model's
feature mask of every cycle. The head row is checked against the feature
mask of the cycle before, which is the one that the row's read used, so
the fault flag starts from flops and the table read priority stays off
its path. A row can still take a grant in the cycle after its read.

A grant is not applied to the window in its own cycle. The window
registers the pop and retires the head in the next cycle, and until then
it presents the row after the head, its count less one and its head row
number plus one. The grant comes from a bank arbiter that reads the
ready bits of every tenant, so this keeps the path from one tenant's
readiness through the arbiter to another tenant's window to a single
flop.

A message bound while the tenant is idle issues from the prefetched
window in its bind cycle. The prefetch is tagged with the model slot it
was read for and counts only while that slot is the active one, so a
commit makes the next message load its own model's rows. A row-table
write drops the prefetch. A tenant that owns wheel slots and is not
backlogged keeps that prefetch on its free younger port also while the
older port is busy, so its messages issue in their bind cycle as well.
In every bank where such a tenant owns slots it is granted only in them,
so there its earlier start moves no other tenant's grants. For every
other tenant, a message bound while another context still holds a port
is loaded in the next cycle, and its first row is granted two cycles
after the bind at the earliest. These tenants do not get the early start
because they are served by deficit round robin, where it only reorders
grants. In the ``line_rate`` run of ``test-sched`` on seed 3115 (``make
test``) it cost the lagging tenant 15 overflow drops. The
``bubble_one_beat`` unit test, whose tenant owns no slots, shows the
delay.

A context that ends without finishing (dropped as truncated, void or
faulted) issues no further rows but stays allocated. It leaves as a token
through scoring (see `Drops and retire order`_), once its last granted
row has merged, so a later message can never receive a stale merge.

Each bank's head row keeps a flag for its one prefix pass and a
three-stage record of where that pass is in the pipeline. A prefix pass
whose merge comes back resolved retires the head row in the merge cycle,
unless a full pass of that row has already been granted. A registered pop
clears the record, so a row is retired once, by whichever of its passes
comes first, and a later resolved merge of the same row retires nothing.
The scheduler keeps, per bank, the compare and merge stages of every
pass, so that a full pass granted while the prefix pass of its row is in
flight counts toward completion only when the prefix pass comes back
unresolved. The row compares behind this are made in the grant cycle,
between the winner's tenant, context and head row and those of the
prefix passes at the stages they will have reached, and registered with the grant, so that the count of a pass being
presented comes from registers. Each context keeps two counts. Passes in
flight gate the token of a dropped context, so a late redundant merge
never reaches a reused context. Deciding passes gate scoring.

The node RAM of a bank is free in every cycle in which its grant is not
valid. A host row write uses the first such cycle once the bank's
one-in-64 spacing allows it. ``ud_cmp_bank`` counts the cycles that the
write then loses to grants, and after 255 it raises ``host_claim_o[b]``
for exactly one cycle. In that cycle the arbiter of bank *b* grants
nothing, whatever the tenants' readiness, backlog or queues, and its
deficit counters stand still. ``ud_sched`` ORs the eight claims into one
wheel hold, so the wheel positions of all banks stand still in that
cycle and stay equal. The grant register leaves the RAM free one cycle
later, and the write lands in that cycle, so it loses at most 256 cycles
to grants. Every tenant's slots in every bank move one cycle later and
no reserved slot is lost. Holding only the claimed bank's wheel would
leave the banks at different phases after claims in some banks, and
tenants that own the same slots in every bank would then finish their
messages in the same cycle and meet at the output. The write does
not take a free cycle while the claim itself is high, so the claimed
cycle is never left empty.

Leaf RAM writes are claimed in ``ud_score`` two cycles ahead. A claim
blocks both exit requests that the target sub-bank would send, so both
copies of its leaf RAM are idle when the write reaches them, and the
write goes into both. A write first waits for an idle
cycle of its sub-bank. Once the one-in-64 spacing allows it and it has
lost 254 cycles to reads, it claims the next cycle in which the sub-bank
would serve a job or the request being admitted, whichever tenant that
is, so that with the two cycles of the claim it loses at most 256. The
claim reads no queue flag and no urgency, so the bound holds for every
traffic pattern. The held job keeps its tree and competes again in the
next cycle, so it loses one cycle.

Scheduler, leaf vectors and scoring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alloc_o[t]`` sets the leaf vectors of the listed trees of context
``ctx`` to all ones at the end of the cycle. It is raised when a message
is bound to a context.

A context has finished when every bank's row pointer has reached the
model's row count, every deciding pass has merged and every field of the
model's feature mask has landed. ``score_req_o`` is presented
combinationally from the scheduler's registers in the cycle after the
last merge. Only the oldest unscored context of a tenant is offered,
whether it holds a record or a token, and only while the tenant has
output-queue credit, so records and tokens keep message order. Every
tenant has its own request, ``score_req_o[t]``, and ``urgent`` is set
while the tenant owns wheel slots, its queue holds no entry, the
context's descriptor slot fits the tenant's slots, the context is not a
token, and no earlier context of the tenant admitted without urgency
waits for its release (one flag per context, set at such an admission
and cleared by ``release_i``). The score unit raises an older job to the
urgency of a younger job of its tenant, so without that flag a job on an
oversized model, admitted before a commit, would be raised by the first
job on the new model. Tokens are never urgent, because the tokens of a
frame that closes bad are timed by the close and not by wheel slots.
``ud_sched_fit`` registers, for every bank and tenant, the fewest slots
the tenant owns in any eight consecutive wheel slots, from pair, quad
and eight-slot window sums and a tree of minimum compares, and whether
the tenant owns the same slots in every bank. It then registers one fit
bit per tenant and descriptor slot from these and the descriptor's row
counts and tree-slot parities.

An urgent request is presented only in a cycle aligned with its tenant's
slots (``ud_sched_urgency``). A registered table gives every slot of bank
0's wheel an alignment owner, the slot's owner or, for a slot that no
tenant owns, the owner of the nearest owned slot before it. A four-stage
delay line carries the alignment owner of the slot that the wheels stand
at, so that a request is aligned in cycle *n* when the decision of cycle
*n* - 4 used a slot aligned for its tenant. Four cycles is the path from
a grant decision through the grant register, the compare and the merge
to the completion that offers the context. A context whose last row was
granted in an own slot is therefore offered in the cycle it completes,
and one whose last row was a deficit grant, or whose completion waited
for a field of the feature mask to land, waits for the tenant's next
aligned cycle. A request that is not urgent is presented at once. Each
cycle is aligned for one tenant at most, so two tenants' urgent requests
never meet at admission, and because a fitting model needs one cycle of
each leaf sub-bank, of the adder and of the output, they never meet
behind it either. A bursting tenant whose rows are granted by deficit
round robin in other tenants' slot cycles therefore waits for one of its
own before its urgent message is admitted.

The score
unit takes the request at the end of a cycle with ``score_ready_o[t]``
high, and takes any number of tenants' requests in one cycle. The request
carries the tree set of the context's descriptor slot, looked up per
tenant from registers, so that no descriptor is indexed on the path to the
score unit's job registers.

``ud_score`` presents ``exit_req_o[b][h][r]`` from its registers, only for
trees whose slot parity is *h*, and
``ud_leafvec`` answers on ``exit_rsp_i[b][h][r]`` in the next cycle with the
lowest set bit of that vector. Each sub-bank serves the highest ranked
job that has a tree there, and read 0 takes that job's lowest pending
tree and read 1 its highest, when that is another tree. Every sub-bank
keeps two copies of its leaf RAM, one for each read. Slot 63 of a leaf vector is never cleared,
because no node has it in its left subtree, so a vector is never zero.
The leaf address is formed and the leaf RAM read in the cycle of the
answer. Per-bank partial sums register the four leaves a bank can return
in a cycle, the first leaf of each job and class adding the others of
that job and class, which are matched one cycle earlier beside the RAM
read. When a slot's
last leaf has been summed, its eight partial sums go through a two-stage
cross-bank adder with the base scores and saturation to ``sums_o``.
Records of one tenant leave ``ud_score`` in admission order.

``ud_score`` holds two jobs for each tenant (``ud_score_jobs``).
``score_ready_o[t]`` is high while one of tenant *t*'s jobs was idle at
the start of the cycle, so it depends on that tenant's two job flags
alone, and a job that enters the adder takes a new request from the next
cycle. A job latches ``urgent`` at admission, and that flag ranks it at
every leaf sub-bank and at the entry to the cross-bank adder. Urgent jobs
go first and the oldest job goes first among equals. Jobs admitted in the
same cycle take their age from a round-robin order over tenants, kept in
the same age matrix. An older job takes the urgency of a younger job of
its tenant, because it must leave first. The number of outputs and the
base scores are read from the job's descriptor slot at the adder entry,
which cannot change while the slot has messages in flight.

A token (``tag.token`` set) is admitted like a record, but its tree set
is taken as empty. It reads no leaf, so it cannot raise a leaf fault, and
it is done in the cycle after its admission. It then waits for the older
jobs of its tenant and enters the cross-bank adder like a record, with
its tag unchanged. A bad frame close does not set ``void_msg`` on a
token, because the token already carries its cause.

Drops and retire order
~~~~~~~~~~~~~~~~~~~~~~

Every subscribed message of a tenant retires once, at the head of that
tenant's output queue in ``ud_egress``, and the drop counters step there.
Records and tokens enter the output queue in tenant order, so you see a
tenant's records and drop counts in message order. The scheduler counts
no drop itself, except a fault drop that has nothing older to wait for.

A message dropped upstream travels as a token, a scoring request with
``tag.token`` set and ``tag.cause`` giving the drop. The scheduler keeps
the first cause that applies to a message. Truncation and a bad frame
close in the same cycle give truncated, and a fault marks only messages
that have no cause yet. The table gives where each drop is decided.

.. list-table::
   :header-rows: 1

   * - Drop
     - Decided
     - Leaves as
   * - Truncated
     - At the message end, when a field of the model's feature mask is
       absent
     - Token from its context or queue entry
   * - Void
     - At a bad frame close, for a message with rows left
     - Token. A message with every row issued stays a record with
       ``void_msg`` set and is dropped at the output-queue head.
   * - Fault
     - While the tenant is faulted, for every message not yet admitted
     - Token, or counted at once by the scheduler (below)
   * - Overflow
     - When a full queue pushes out its oldest entry
     - Gap on the tag of the next message bound from the queue

A dropped context keeps its place in the in-order offer. It is offered
when it is the tenant's oldest unscored context, its passes in flight have
merged and the tenant has an output credit, and it takes that credit like
a record. ``ud_score`` reads no leaves for a token, ``ud_decide`` passes
it on, and ``ud_egress`` releases its context when it writes the token
into the output queue, as for a record.

A queue entry dropped as truncated, void or faulted stays in the queue
with its cause. It binds to a context in its turn, without its vector and
with no rows to issue, and is offered as a token by the same rule as a
dropped context, once it is the tenant's oldest unscored context and an
output credit is free. An entry pushed
out by an overflow counts as an overflow whether it was marked or not.

Each tenant keeps a 32-bit overflow hold of entries pushed out since the
last bind. The oldest entry is always the one pushed out, so those drops
are older than every entry still queued and younger than every bound
message. A bind copies the hold into the context as its gap and restarts
the hold from the drops of its own cycle, which are younger than the
bound entry. The gap rides on ``tag.gap`` of that message's record or
token, and ``ud_egress`` adds it to ``DROP_OVERFLOW`` at the head, just
ahead of the message's own outcome. The hold is non-zero only while the
queue holds an entry, because a message binds straight from the lanes
only while the queue is empty.

The queue reports each cycle's overflow count from a register, a cycle
late. The hold register therefore lags by that count, and a bind takes
the sum of two registers, so no adder sits behind the bind select or the
scoring request.

A message that starts while its tenant is faulted is counted at once
(``evt_o[t].drop_fault``) when the tenant has no busy context, an empty
queue and every output credit back, because then nothing older can retire
after it. Otherwise it is queued or bound already marked and leaves as a
token.

The tenant logic is split by job into ``ud_sched_tenant`` (lanes,
binding, the queue and the issuing context), ``ud_sched_context`` (context
state, causes and pass counts) and ``ud_sched_retire`` (in-order offer,
overflow hold and output credit).

Decide and egress
~~~~~~~~~~~~~~~~~

``ud_decide`` takes ``sums_o`` and presents ``dec_o`` two cycles later
from a register. It never stalls, because the scheduler admits a context
only with a reserved output-queue entry. Records and tokens leave it in
the order the adder sends them. A token passes with its tag unchanged,
with no fire rule and no fault. ``ud_egress`` writes
records and tokens into the tenant's output queue, a head register with
a store behind it, in the order they arrive. A token is a message dropped
upstream, and carries its cause in its tag. A record is loaded into the output
register straight away when the tenant's queue is empty and the register
is free or being emptied, and otherwise queues. Every entry retires once
at the head. A record retires when it is loaded into the output register
or when it is dropped at the head (void or fault). A token retires in the
cycle it stands at the head, without the arbiter, the token bucket or
``tready``. ``evt_o[t]`` reports each retirement from a register, at most
one per tenant a cycle, with the overflow gap that the entry's tag
carries, and ``ud_regs`` counts from it.

Every output-queue entry keeps the ``urgent`` bit of its decision. A
tenant goes first at the output arbiter (``ud_egress_arbiter``) while its
next decision is urgent and it has no cancels to send. ``release_o``
frees the context in the cycle its record or token is written, with
``dropped`` set for a token. ``out_credit_o[t]`` returns one credit when a
record of tenant *t* leaves the output register, and when a token or a
dropped record of tenant *t* leaves the head.

Latency budget
--------------

The budget covers a 32-tree model whose eight rows in one bank all wait
on the last referenced beat, with four trees per bank.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Cycle of the result
   * - Feed input register
     - 1
     - 1
   * - Field extraction to ``ing_o``
     - 1
     - 2
   * - Readiness and first grant
     - 1
     - 3
   * - Seven more grants in the busiest bank
     - 7
     - 10
   * - Node RAM read and operand vector select
     - 1
     - 11
   * - Field select and compare
     - 1
     - 12
   * - Clear masks, merge and row done
     - 0
     - 12
   * - Completion and scoring admission
     - 1
     - 13
   * - Exit-leaf request and leading-one finder
     - 2
     - 15
   * - Leaf reads, two trees per sub-bank, one cycle
     - 1
     - 16
   * - Per-bank partial sums
     - 1
     - 17
   * - Cross-bank sum, base scores, saturation
     - 2
     - 19
   * - Top-two network, margin, fire rule
     - 2
     - 21
   * - Output register through an empty queue
     - 1
     - 22
   * - Forced host row claim in the busiest bank, at most one
     - 1
     - 23

Without a claim the record is presented in cycle 22, two cycles inside the
24-cycle target, as the top-level ``latency`` test of ``make test``
measures. A row settled by its prefix pass finishes one cycle earlier
than its full pass would, unless the tenant's message is urgent and that
cycle is not aligned with the tenant's slots.

A forced row claim stops the wheels of all banks for one cycle, so a
message whose rows are waiting for a later slot in any bank, or for a
grant in the claimed bank, gets them, and its record, one cycle later.
In the other banks the current slot's owner keeps its slot for a second
cycle. Forced claims of the whole block are at least
256 cycles apart, because the load port holds one table write at a time
and every claim, row or leaf, follows at least 254 lost cycles of its own
write. A message takes far fewer cycles than that, so it meets at most
one claim, and its latency stays within the target and at most one cycle
above the tenant's worst case alone. A message that arrives after a claim finds
the wheels at another phase. Its latency is then that of the
tenant alone at that phase, which can differ from a run alone at the
original phase by more than one cycle either way. In the top-level
tests of ``make test``, ``review_claim_isolation`` had one record 3
cycles later than its counterpart alone, while the worst case rose from
21 to 22 cycles, and ``isolation_seven``, with a table load beside seven
saturating tenants, measured 24 cycles against 23 alone.

This needs one condition beyond the usual fit. The cycle that a claim
moves must have been made up before the next claim of the block, so in
every bank where the tenant owns slots, at least one of those slots in
every 256 consecutive cycles must find the tenant without a ready row. A
tenant whose rows fill every one of its slots without a break would
carry the lost cycle into all its later messages and add one more with
each claim. The interface specification lists this condition in its fit
rule.

The registers added for timing add no cycle to this path. The operand
vector is registered in the cycle of the node read, and the queue writes
a vector a cycle after its message ends, off this path. The queue decodes its overflow and
next pointers from flags of its registered count and the cycle's pop, so a
full queue that binds its head while one new message starts drops nothing,
and the bound head is never counted as an overflow. Its drop counts are taken
from registered drop masks, so neither the readiness outputs nor the queue
RAM enables depend on the queue's arithmetic in the same cycle. A message
bound in the cycle its row becomes ready tests that row against its
lane's landed fields beside the context's test, and the bind picks the
result last.

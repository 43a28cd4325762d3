Uppsala-DTE interface specification
===================================

Uppsala-DTE evaluates decision-tree ensembles on a market-data payload
stream. You feed it UDP payload bytes, it parses the messages packed in
them, evaluates the model of every tenant that subscribes to each
message's type, and sends one decision record per subscribed message to
the order gateway. Tenants load their models through a write-only AXI4
port and control the block through APB4.

This document specifies everything that is visible at the ports. It is
the authority for the RTL, the reference model and the tests.

Clock and reset
---------------

The block has one clock, ``clk``, at 390.625 MHz, and one active-low
asynchronous reset, ``rst_n``, whose release is synchronized upstream.
All ports are synchronous to ``clk``. The host ports arrive already
synchronized.

While ``rst_n`` is low, every output is held at its reset value:
``dec_tvalid``, ``apb_pready``, ``apb_pslverr``, ``load_awready``,
``load_wready``, ``load_bvalid`` and ``irq`` are low. Every other output
is zero, apart from ``dec_tlast``, which is always high. No port accepts a
transfer while the block is in reset. Feed beats presented during reset
are ignored.

Reset clears every control register, counter, queue, context, field-table
entry, descriptor, partition and wheel entry to zero. The one exception
is the active slot of every tenant, which reads 1 (see `Commit`_). Node
rows, row headers, tree-table entries and leaf words are not cleared, so
you must reload every table before you enable a tenant after a reset. The staging
buffer (see `Table load port`_) is cleared to invalid lanes.

After reset the message parser is out of frame. It ignores every feed beat
up to and including the next beat with ``feed_tlast`` set, and parses from
the beat after it. A frame in progress when reset is released is
therefore discarded without being counted. The first cycle after reset,
cycle 0, is the one that ends with the first rising edge of ``clk`` at
which ``rst_n`` is high. In that cycle ``apb_pready`` and
``load_awready`` are high, while ``dec_tvalid``, ``load_wready``,
``load_bvalid`` and ``irq`` are still low. That cycle
takes an APB setup phase or an AXI write address as usual. An APB access
phase in that cycle whose setup phase fell in reset is refused (see
`Write protection`_).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``feed_tvalid``
     - in
     - 1
     - Feed beat valid. There is no ``tready``, so every valid beat is
       taken.
   * - ``feed_tdata``
     - in
     - 64
     - Payload bytes. Byte *i* of the beat is ``feed_tdata[8i+7:8i]`` and
       comes before byte *i+1* in the payload.
   * - ``feed_tkeep``
     - in
     - 8
     - Byte enables
   * - ``feed_tlast``
     - in
     - 1
     - Last beat of a UDP payload (a frame)
   * - ``feed_tuser``
     - in
     - 1
     - Sampled on the ``tlast`` beat only. High marks the frame bad.
   * - ``dec_tvalid``
     - out
     - 1
     - Record valid
   * - ``dec_tready``
     - in
     - 1
     - Gateway ready. The gateway may hold it low for any time.
   * - ``dec_tdata``
     - out
     - 64
     - Record, see `Decision records`_
   * - ``dec_tlast``
     - out
     - 1
     - Always high. Every record is one beat.
   * - ``dec_tuser``
     - out
     - 6
     - Class and flags
   * - ``dec_tdest``
     - out
     - 3
     - Tenant
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write strobes. A write with any strobe low is refused with
       ``pslverr``.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - High in every access phase out of reset. The block adds no wait
       states.
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, see `Registers`_
   * - ``load_aw*``
     - in/out
     - 
     - AXI4 write address: ``awvalid``, ``awready``, ``awaddr`` (20),
       ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awid`` (4)
   * - ``load_w*``
     - in/out
     - 
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata`` (64),
       ``wstrb`` (8), ``wlast``
   * - ``load_b*``
     - in/out
     - 
     - AXI4 write response: ``bvalid``, ``bready``, ``bresp`` (2),
       ``bid`` (4)
   * - ``irq``
     - out
     - 1
     - Level interrupt, see ``IRQ_STATUS``

The load port has no read channels.

Feed and messages
-----------------

A frame is the sequence of beats up to and including one with
``feed_tlast``. On every beat but the last, ``feed_tkeep`` must be all
ones. On the last beat it must be contiguous from byte 0 and not zero. Any
other pattern makes the frame malformed (see `Errors in the feed`_). Beats
with ``feed_tvalid`` low are ignored, and gaps of any length may appear
anywhere, within a frame or between frames.

The payload of a frame holds messages back to back, starting at payload
byte 0, at any byte offset within a beat. A message has this header:

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 7:0
     - Total message length in bytes, 8 to 255, header included
   * - 1
     - 3:0
     - Message type, 0 to 15
   * - 1
     - 7:4
     - Reserved, must be zero

The next message starts at the byte after the last byte of the previous
one. Every message that starts (its header is complete and well formed)
takes the next value of a 32-bit per-port sequence number, which starts at
zero after reset and wraps. Every frame takes the next value of a 16-bit
frame tag. Within a frame, messages are numbered from zero in order.

Fields and comparison keys
~~~~~~~~~~~~~~~~~~~~~~~~~~

The field table has 16 types by 32 fields. Entry *(y, f)* describes field
*f* (its feature index) of messages of type *y*:

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 7:0
     - ``offset``
     - Byte offset of the field's first byte within the message, 0 to 255
   * - 9:8
     - ``width_m1``
     - Width in bytes minus one
   * - 10
     - ``signed``
     - Two's complement when set
   * - 11
     - ``big_endian``
     - The first byte is the most significant when set
   * - 12
     - ``valid``
     - The field exists for this type

Each field becomes a 32-bit comparison key. An unsigned field is
zero-extended. A signed field is sign-extended and then bit 31 of the
result is inverted, so that every comparison is a single unsigned compare.
Thresholds use the same encoding.

A field has landed when every one of its bytes has arrived within the
message. A valid field whose bytes extend past the message length, or past
the point where the message was cut short, never lands, and neither does a
field that is not valid for the message's type. A field that has not
landed when its message ends is absent for that message. The fields a
model references are those of its ``feature_mask``. A tenant whose model
references an absent field gets no record for that message, and the
message is counted in ``DROP_TRUNCATED``. This holds even when no node
of the model tests that field, because a context is not scored before
every field of its ``feature_mask`` has landed.

When a message starts, the parser takes a copy of its type's 32 field
entries and uses that copy until the message ends. A field-table write
never changes a message already being parsed.

Errors in the feed
~~~~~~~~~~~~~~~~~~

* A message cut by ``feed_tlast`` before its length ends at the last byte
  of the frame. It counts as truncated. Its fields that have not landed are
  absent.
* A length below 8 or a nonzero reserved field is malformed. No message
  starts. The rest of the frame is skipped.
* A header cut by ``feed_tlast`` after its length byte is malformed and
  starts no message.
* A ``feed_tkeep`` pattern other than those allowed makes the frame
  malformed from that beat on. A message in progress ends at the last byte
  before that beat and counts as truncated, and the rest of the frame is
  skipped.
* ``feed_tuser`` high on the ``tlast`` beat closes the frame bad.

A malformed frame is counted once in ``MALFORMED``. A frame ends at its
``tlast`` beat whatever its content.

Models
------

A model is a set of up to 128 binary decision trees of depth 0 to 6
stored across eight banks. Tree id *t* lives in bank *t* mod 8 as tree slot
*t* div 8 of that bank.

Nodes
~~~~~

A bank holds 32 rows of 32 lanes. A lane holds one node:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``threshold``
     - 32-bit comparison key
   * - ``feature``
     - Field index, 0 to 31, of the message type
   * - ``pos``
     - Position of the node in its tree as a heap index, 1 to 63. The root
       is 1, and the children of node *n* are 2\ *n* (left) and 2\ *n*\ +1
       (right).
   * - ``tree_sel``
     - Which of the row header's four tree entries the node belongs to
   * - ``valid``
     - The lane holds a node

A row header names up to four trees of the bank, each as a valid bit and a
tree slot 0 to 15. A lane whose selected header entry is not valid has no
effect. Each tree named in a header must belong to the tenant that owns
the row.

A node is true when its field's key is less than or equal to its threshold
(unsigned, in key encoding), and false otherwise. A true node sends the
evaluation left, a false one right. A node of a tree that the path does
not reach has no effect on the result, so all nodes of a tree may be
evaluated in any order.

Leaves
~~~~~~

The leaves of a tree are numbered in depth-6 order. The 64 leaf slots 0 to
63 are the positions 64 to 127 of a complete depth-6 tree. For each false
node at position *n* of depth *d* (the root has depth 0), the leaf slots
of its left subtree are removed. The exit slot is the lowest slot that no
false node removes. This is the leaf that the usual root-to-leaf walk
reaches.

A tree-table entry gives the tree's ``depth`` *D* (0 to 6), its output
class ``cls`` and its ``leaf_base``. The tree's leaf value is the 16-bit
signed word at address ``leaf_base + (exit_slot >> (6 - D))`` of leaf
sub-bank *s* mod 2 of its bank, where *s* is its tree slot. A tree of
depth *D* therefore has 2\ :sup:`D` leaf words. A leaf that an unbalanced
tree reaches above depth *D* must be written to every word beneath it.
Nodes of a tree of depth *D* must have positions below 2\ :sup:`D`.

Descriptors
~~~~~~~~~~~

Each tenant has two model descriptors, slot 0 and slot 1. One of them is
active once the tenant has committed a model. A descriptor holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``type_mask``
     - Message types the model subscribes to, one bit per type
   * - ``nout``
     - Number of output classes, 1 to 8
   * - ``feature_mask``
     - Fields the model references, one bit per field index
   * - ``rows[b]``
     - First row and row count (0 to 32) of the model in bank *b*
   * - ``trees[b]``
     - Tree slots of the model in bank *b*, one bit per slot
   * - ``base[c]``
     - Base score of class *c*, 24-bit signed
   * - ``fire_classes``
     - Classes that may fire, one bit per class
   * - ``fire_min_score``
     - Minimum winning score to fire, 24-bit signed
   * - ``fire_min_margin``
     - Minimum margin to fire, 16-bit unsigned

A model's rows in bank *b* are rows ``first`` to ``first + count - 1``.
Every valid lane of those rows must belong to a tree in ``trees[b]``, and
every valid tree in their headers must be in ``trees[b]``. Every node's
feature must be in ``feature_mask``. No row or tree slot may be used by
the models of two tenants.

Evaluation and decisions
------------------------

A message of type *y* is subscribed by tenant *t* when, at the message's
start, the tenant is enabled, has an active model, and that model's
``type_mask`` has bit *y* set. A subscribed message that starts while the
tenant is faulted is dropped and counted in ``DROP_FAULT`` (see
`Faults`_). A commit that was accepted before
the start counts as done for this test (see `Commit`_). The message is then
evaluated with that model, whatever commits follow.

For each subscribed message the block computes, for every class *c* below
``nout``:

``sum[c] = base[c] + the sum of the leaf values of the model's trees of
class c``

The sum is exact and is saturated once, at the end, to the 24-bit signed
range [-2\ :sup:`23`, 2\ :sup:`23`-1]. A tree whose class is not below
``nout`` contributes nothing.

The winner, runner-up and margin are taken from the saturated sums. The
winning class is the class with the highest sum, the lower class index
winning a tie. The runner-up is the highest of the remaining classes, again
the lower index winning a tie. The margin is the winner's sum minus the
runner-up's, saturated to 65,535. A model with one output has margin
65,535. The fire flag is set when ``fire_classes`` has the winning class
set, the winning sum is at least ``fire_min_score`` (signed) and the margin
is at least ``fire_min_margin``.

Every subscribed message yields exactly one decision record or one counted
drop. A tenant's records leave in the order of its messages' sequence
numbers. Records of different tenants may interleave in any order.

Each subscribed message of a tenant retires once, at the head of the
tenant's output queue, and a tenant's messages retire in sequence order.
A record retires when it is loaded for presentation on ``dec_tvalid``. A
message that is dropped retires when it reaches the head, whatever the
output stream is doing, and steps the drop counter of its cause. A record
that reaches the head after its frame closed bad or while its tenant is
faulted is dropped there, and counted in ``DROP_FAULT`` if both apply.
A message dropped before it reaches the head keeps the first cause that
applied to it. A truncation and a bad close in the same cycle count as
truncated, a bad close and a fault in the same cycle count as void, and a
fault never replaces an earlier cause.
Messages dropped because the tenant's feature-vector queue was full are
counted in ``DROP_OVERFLOW`` when the next message to leave that queue
for a context retires, in the same update as that message's own count,
so one retirement can add several overflow drops. ``DECISIONS`` and the four drop counters
step two cycles after the retirement, so at any time they cover a prefix
of the tenant's subscribed messages in sequence order, apart from the
overflow drops behind the last retired message. A message that starts
while its tenant is faulted and has no earlier message outstanding is
counted in ``DROP_FAULT`` at once. Take the cycle in which the beat
carrying the message's type byte is taken as *X*. ``SUBSCRIBED``, and
``DROP_FAULT`` for a message counted at once, include the message from
cycle *X*\ +5 on.

Each tenant's output queue holds 16 entries, one for each record or
dropped message. A message is admitted to scoring only while its tenant
has a free entry, so the output queue never overflows. While
``dec_tready`` is low, a tenant's work backs up into its contexts and its
feature-vector queue, and any overflow drops that follow are the tenant's
own.

Decision records
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Bits
     - Field
   * - ``dec_tdata``
     - 63:40
     - Sequence number, low 24 bits
   * - ``dec_tdata``
     - 39:16
     - Winning sum, 24-bit signed
   * - ``dec_tdata``
     - 15:0
     - Margin, 16-bit unsigned
   * - ``dec_tuser``
     - 2:0
     - Winning class
   * - ``dec_tuser``
     - 3
     - Cancel
   * - ``dec_tuser``
     - 4
     - Fire
   * - ``dec_tuser``
     - 5
     - Saturated: a sum of a class below ``nout`` was saturated
   * - ``dec_tdest``
     - 2:0
     - Tenant

A cancel record carries the sequence number of the decision it cancels,
with the sum, margin, class, fire and saturated fields zero.

Late frame errors
~~~~~~~~~~~~~~~~~

A record counts as sent once ``dec_tvalid`` presents it. A record that
is presented stays presented until ``dec_tready`` takes it, as AXI4-Stream
requires. When a frame closes bad, every record of that frame that was
sent is followed by a cancel record. Take the cycle in which the ``tlast``
beat is taken as cycle *X*. A record of the frame that is first presented
in cycle *X*\ +2 or earlier counts as sent and is cancelled. No record of
the frame is first presented in cycle *X*\ +3 or later. Messages of the
frame whose records were not sent are dropped and counted in
``DROP_VOID``. A tenant's cancels go
out in ascending sequence order, in that tenant's own turn at the output
and ahead of its later decisions. Cancels are not held by the tenant's
token bucket, but they count against its ``OUT_WEIGHT``. A tenant that
faults still sends the cancels of records it had sent.

A decision of the open frame whose message number within the frame is
256 or more waits in its queue until its frame closes.

Latency
~~~~~~~

Latency is counted in clock cycles from the cycle in which the feed beat
carrying a message's last referenced byte is taken to the cycle in which
``dec_tvalid`` first presents its record, with ``dec_tready`` high. The
last referenced byte is the last byte of the model's referenced fields to
arrive. For a tenant whose model has up to 32 trees and fits its reserved
share (see `Sharing the comparator array`_), the latency is at most 24
cycles while the other seven tenants saturate the block.

The other tenants saturate the block when each is subscribed by every
message at line rate with a model larger than its share, so that each is
backlogged, with frames that may close bad, and while the host loads
tables of another tenant. The tenant runs alone when every other tenant
is disabled and the host loads nothing. Its worst-case latency with the
others saturating is at most two cycles above its worst case alone, and
its records are the same bit for bit.

Sharing the comparator array
----------------------------

Every bank grants one row per cycle. A row occupies all 32 comparators of
its bank for that cycle however many of its lanes are valid, so
comparator share is counted in rows.

Each bank has a wheel of 32 slots that advances one slot per cycle, and
``WHEEL[b][i]`` names the tenant that owns slot *i* of bank *b*. Every
wheel starts from slot 0 after reset. Every wheel stands still in a cycle
that a host row write claims in any bank (see `Host writes`_), so all
wheels always stand at the same slot. In each cycle a bank grants, in
this order:

#. The owner of the current slot, when it has a ready row in this bank,
   whether it is backlogged or not.
#. Otherwise the owner's prefix pass (see `Prefix passes`_), when the
   owner is not backlogged.
#. Otherwise a backlogged tenant with a ready row, chosen by deficit round
   robin among backlogged tenants. Each round gives a tenant ``WEIGHT``
   rows (a weight of 0 counts as 1), and every grant costs one row.

A tenant that is not backlogged is granted only in its own slots, even
when the bank is otherwise idle, so its timing does not depend on what
other tenants do. A tenant that owns no slot of a bank counts as
backlogged on that bank. A row is ready when every field of its feature
mask has landed in the message of the tenant's issuing context.

A tenant is backlogged while its feature-vector queue holds an entry that
is not dropped, or
while two or more of its contexts hold messages that have fully arrived
and still have rows to issue. Each tenant has four contexts and a 16-entry queue. A
message that finds every context busy, or older messages waiting, is
queued. When the queue is full its oldest entry is dropped and counted in
``DROP_OVERFLOW``, so an overloaded tenant loses only its own work. An
entry bound to a context leaves the queue before the cycle's new messages
are counted, so a full queue that binds its oldest entry in the cycle in
which a new message starts takes that message and drops nothing. An entry
is never both bound and dropped for overflow. A queued message that is
dropped as truncated, void or faulted keeps its entry until it binds in
its turn. If an overflow pushes it out first, it is counted as an
overflow drop.

Backlog timing
~~~~~~~~~~~~~~

Cycles here are counted from cycle 0 as `Clock and reset`_ defines it.
The arbiters of all banks decide in every cycle, and the decision of
cycle *n* uses slot (*n* - *k*) mod 32 of every wheel, where *k* is the
number of cycles before cycle *n* that a forced row claim took in any
bank since reset (see `Host writes`_). A row whose
last field lands with a feed beat taken in cycle *X* can be granted in
cycle *X*\ +2 at the earliest.

The decision of cycle *n* sees each tenant's backlog as it stood at the
end of cycle *n*\ -1. The table gives the first decision that sees each
event, where *X* is the cycle in which the feed beat is taken, *m* the
cycle of a decision and *c* the cycle of a bind.

.. list-table::
   :header-rows: 1

   * - Event
     - First decision that sees it
   * - A message is queued with the beat that carries its type byte
     - *X*\ +3
   * - A message fully arrives with the beat that carries its last byte,
       or the ``tlast`` beat that cuts it short
     - *X*\ +3
   * - A frame closes bad with its ``tlast`` beat, which voids its queued
       messages and drops its contexts with rows left
     - *X*\ +3
   * - The last row of a context is granted
     - *m*\ +2
   * - A prefix pass settles the last row of a context
     - *m*\ +4
   * - The oldest queued entry is bound to a context and leaves the queue
     - *c*\ +1

The decision of cycle *m*\ +1 therefore still counts a context whose last
row was granted in cycle *m*. A message that is truncated or voided when
it ends never counts as fully arrived. A bound entry no longer counts as
queued, but its message can still count as one of two fully arrived
contexts.

A context is freed in the cycle in which its record reaches the output
stage, and *R* is the cycle after it. When the tenant's output queue is
empty and ``dec_tready`` is high, *R* is the cycle in which ``dec_tvalid``
first presents the record, and otherwise the record is presented later.
The context can take a bind from cycle *R* on, and the oldest queued entry
is bound in cycle *R*. The entry is bound in cycle *R*\ +1 instead when its
message ended with a beat taken in cycle *R*\ -3, because its vector is
written to the queue in cycle *R*. While the queue is empty, a message
whose type byte arrives with a beat taken in cycle *R*\ -2 or later can be
bound to the freed context at once, and one whose type byte arrives
earlier is queued when no other context is free.

Neither the grants nor the backlog are visible at the ports, so you see
this rule only through latency. For example, give a tenant one slot of an
otherwise idle bank and a one-row model in that bank. Its first message
waits for that slot while the tenant is not backlogged. When a second
message ends in cycle *X* with rows left, the first is granted in cycle
*X*\ +3 by deficit round robin instead of in its slot, which shortens its
record's latency by the cycles it would have waited. A test that moves
*X* by one cycle at a time pins the rule.

Prefix passes
~~~~~~~~~~~~~

A big-endian field whose leading bytes have arrived has a known prefix.
When the head row of a bank waits only on fields that have landed or have
a known prefix, its owner may compare it early, in one of its own slots,
while it is not backlogged. This is a prefix pass. Each lane compares the
known bytes from the most significant one and settles when they differ
from the threshold's. When every lane of the row settles, the row is done
and its message can finish without the full pass. Otherwise its full pass
follows once the row is ready. A full pass granted while the prefix pass
is still in the pipeline changes nothing when the prefix pass settles the
row. A row gets at most one prefix pass per message. Every grant counts
in ``ROWS`` and ``COMPARES``, prefix passes and redundant full passes
included. Results never differ from those of full passes.

Fitting a reserved share
~~~~~~~~~~~~~~~~~~~~~~~~

The latency and isolation targets are stated for a tenant whose model
fits its reserved share. A model fits when all of these hold:

* In every bank and every window of eight consecutive wheel slots, where
  windows wrap from slot 31 to slot 0, the tenant owns at least as many
  slots as the rows that its subscribed messages need in that bank, over
  the messages whose last referenced bytes arrive within any eight
  consecutive cycles.
* Each leaf sub-bank holds at most two of the model's trees.
* The tenant's messages never fill its contexts, so its queue stays
  empty. Two fully arrived contexts with rows left can still make such a
  tenant backlogged for a few cycles.
* In every bank where the tenant owns slots, at least one of them in
  every 256 consecutive cycles finds the tenant without a ready row, so
  the cycle that a forced row claim moves is made up before the next
  claim.
* The tenant owns the same slots in every bank. Its urgent messages then
  ask for scoring only in cycles aligned with its own slots, in which no
  other tenant's urgent message asks (see `Other shared stages`_).

The last condition is needed because the output sends one record a
cycle. When the slots of tenants differ between banks, up to eight
tenants that meet the other conditions can finish a message in the same
cycle, and the last of their records waits seven cycles. Host row claims
keep the condition, because they hold the wheels of all banks together.

A model stored in 64 full rows, eight per bank, meets the throughput
target of 2,048 nodes per 64-byte message. A model set that leaves rows
partly empty needs more rows and can overload the array at line rate.

Fairness
~~~~~~~~

Under oversubscription every tenant with work is backlogged, and deficit
round robin divides the cycles that slot owners leave unused. Share is
measured per bank over those cycles, among the backlogged tenants with a
ready row in that bank. Each such tenant's share is within 5% of its
weight divided by the sum of their weights, over every window of 10,000
feed messages. When no tenant owns a wheel slot and every model spreads
its rows evenly over the banks, the ``ROWS`` counters summed over the
banks give the same figure.

Host writes
~~~~~~~~~~~

Host writes into node rows and leaf words take cycles that their memory
would otherwise spend idle. A bank's node rows take at most one write in
64 cycles. A leaf sub-bank takes a write in any cycle in which it reads no
leaf, and the leaf claims described below are at least 64 cycles apart.

A row write waits for a cycle in which its bank grants no row. Once the
spacing allows the write, it counts the cycles that the bank spends on
tenants, and after 256 of them it claims the bank's next cycle, whichever
tenant would have had it. The bank grants nothing in the claimed cycle,
and its deficit counters stand still for that cycle. The wheels of all
banks stand still too, so every tenant's slots in every bank move one
cycle later together and no reserved slot is lost. In the other banks
the current slot is decided as usual in the claimed cycle, and its owner
keeps it for the next cycle too. The write lands in the claimed cycle. The bound below
therefore holds whatever the tenants do. A claim adds at most one cycle
to the worst-case latency of a tenant that fits its share. A single
record can differ by more against a run without claims, because the
tenant's slots have moved against the feed.

A leaf write that has lost 254 cycles to leaf reads takes the next read
cycle of its sub-bank, whichever tenant the read belongs to, and reaches
the memory two cycles later. It therefore loses at most 256 cycles to
reads, whatever the tenants send. The held read moves by one cycle.

The table gives the cycles from the handshake of the W beat that
completes a write, which is cycle 0, to the first cycle in which
``load_bvalid`` presents the burst's response, when that beat is the
burst's last. When it is not, the same count ends in the first cycle in
which ``load_wready`` is high for the next beat. The port takes no other
beat in between.

.. list-table::
   :header-rows: 1

   * - Write
     - Fewest cycles
     - Most cycles
     - Case of the most
   * - Row commit
     - 2
     - 320
     - The previous row write went to the same bank in cycle -1. The
       spacing holds the write until cycle 63, it loses cycles 63 to 318
       to grants, claims cycle 319 and lands there.
   * - Leaf word
     - 2
     - 318
     - The previous leaf write's claim left up to 60 cycles of spacing
       after the port took this beat. The write then loses 256 cycles to
       reads and is taken by its claim.
   * - Staging lane, tree entry or refused beat
     - 1
     - 1
     - These writes never wait.

Other shared stages
~~~~~~~~~~~~~~~~~~~

Behind the banks a message passes scoring admission, the leaf reads, the
cross-bank adder, the top-two network and the output. A message is
urgent when all of these hold in the cycle in which it is admitted to
scoring:

* Its tenant owns wheel slots and its tenant's feature-vector queue is
  empty.
* The model it runs on fits the tenant's slots (see below).
* It is not a dropped message passing as a token.
* Every earlier message of its tenant that was admitted without urgency,
  other than a token, had its record written into the output queue in an
  earlier cycle.

Urgent messages go first at every one of these stages.

A model fits its tenant's slots when all of these hold:

* In every bank, ``rows[b].count`` is no more than the fewest slots that
  the tenant owns in any eight consecutive slots of that bank's wheel,
  where windows wrap from slot 31 to slot 0.
* In every bank, at most two of the tree slots in ``trees[b]`` are even
  and at most two are odd, so each leaf sub-bank holds at most two of the
  model's trees.
* The tenant owns the same slots in every bank, so ``WHEEL[b][i]`` names
  the tenant for the same *i* in every bank *b*.

These are the first two and the last condition of the fit rule (see
`Fitting a reserved share`_) for a message that arrives alone. They are
evaluated from the ``WHEEL`` registers and the descriptor, and a write to
either counts for admissions from the third cycle after the write on.

A message asks for scoring once it has finished its comparisons, when it
is the oldest message of its tenant not yet admitted and an entry of the
tenant's output queue is reserved for it. An urgent message asks only in
cycles that are aligned with its tenant's slots. Every slot of the wheel
is aligned for one tenant: a slot that a tenant owns for that tenant, and
a slot that no tenant owns for the owner of the nearest owned slot before
it, where slot 31 comes before slot 0. Cycle *n* is aligned for a tenant
when the arbiters' decision of cycle *n* - 4 used a slot aligned for that
tenant (see `Backlog timing`_), which is the first cycle in which a
message whose last row that decision granted can ask. A message whose
last row was granted in a slot of its own therefore asks without
waiting. One whose last row was granted by deficit round robin in a slot
that another tenant owns, or whose finish waited for a field of its
feature mask to land, waits for the next aligned cycle, whatever the
other tenants do. Because every cycle is aligned for one tenant at most,
urgent messages of different tenants never ask in the same cycle. A
write to ``WHEEL`` reaches the alignment one cycle after it reaches the
arbiters.

Each tenant has two scoring jobs of its own, and any number of tenants
are admitted in one cycle. A message is admitted in a cycle in which it
asks unless both of its tenant's jobs are busy, so other tenants never
delay its admission. An urgent message that finds both jobs busy asks
again in its tenant's next aligned cycle. A job is busy from its
admission to the cycle in which its message enters the cross-bank adder,
and takes a new message from the cycle after that.

Each leaf sub-bank serves one message a cycle and reads up to two of its
trees in that cycle, so a message whose model fits its slots needs one
cycle of each sub-bank. The cross-bank adder takes one message a cycle.
At both, urgent messages go first, and so do the older messages of their
tenant in scoring, which must leave before them. Among equals the
earliest admission goes first. Messages admitted in the same cycle are
ordered by tenant in round robin, from the tenant after the one that came
first in the last cycle with an admission. A tenant's messages enter the
adder in admission order. The top-two network takes messages in the
order the adder sends them.

At the output, a tenant goes first when its next decision is urgent and
it has no cancels to send, in round robin among such tenants. Its next
decision is the head of its output queue, or the record that arrives in
its empty queue. The other tenants share the remaining cycles by
weighted round robin with ``OUT_WEIGHT`` records a round (a weight of 0
counts as 1).

A message that is not urgent never goes ahead of an urgent one, so a
tenant with a model larger than its slots, with a queued burst or with
different slots in different banks never delays a tenant inside its
share at these stages. Urgent messages are admitted in different cycles,
and each needs one cycle of each stage, so they meet only when one of
them waited at a stage for an older message of its own tenant, or behind
a token that a younger urgent message of its tenant raised.

A tenant's records are also gated by its token bucket when
``BUCKET_RATE`` is not 0. The bucket is held full while ``BUCKET_RATE``
is 0, gains ``BUCKET_RATE``/256 of a record each cycle up to
``BUCKET_DEPTH`` records (a depth of 0 counts as 1), and a decision
record is presented only while the bucket holds at least one whole
record, which it then spends. Cancels are neither held nor charged by
the bucket.

Registers
---------

The APB registers are 32 bits wide. A read returns the value that the
register held in the cycle of its setup phase. Reads of write-only bits
return zero. Bits outside the listed fields read as zero and ignore
writes. An access to an address not listed here completes with
``pslverr`` high, and a write there has no effect. Writes to read-only
registers complete with ``pslverr`` high and no effect. A write to
``FAULT`` completes without ``pslverr``, and only a 1 in bit 31 acts.
Reset values are zero unless given.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5544_5445
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0001_0000
   * - 0x0010
     - ``IRQ_STATUS``
     - RO
     - Bit *t* set while tenant *t* has a latched fault or a rejected
       commit
   * - 0x0014
     - ``IRQ_MASK``
     - RW
     - Bit *t* enables tenant *t* onto ``irq``
   * - 0x0020
     - ``FRAMES``
     - RO
     - Frames ended
   * - 0x0024
     - ``BAD_FRAMES``
     - RO
     - Frames ended with ``tuser`` high
   * - 0x0028
     - ``MALFORMED``
     - RO
     - Malformed frames
   * - 0x002C
     - ``MESSAGES``
     - RO
     - Messages started
   * - 0x0030
     - ``TRUNCATED``
     - RO
     - Messages ended before their length
   * - 0x0400 + 4·(32·\ *b* + *i*)
     - ``WHEEL[b][i]``
     - RW
     - Reservation wheel slot *i* of bank *b*: bits 2:0 tenant, bit 3
       valid
   * - 0x1000 + 4·(32·\ *y* + *f*)
     - ``FIELD[y][f]``
     - RW
     - Field-table entry, bits 12:0 as in `Fields and comparison keys`_

Counters are 32 bits and wrap. ``irq`` is registered. It is high in the
cycle after one in which ``IRQ_STATUS & IRQ_MASK`` is not zero.

Tenant registers
~~~~~~~~~~~~~~~~

Tenant *t* has a block at 0x2000 + 0x400·\ *t*. Offsets:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - Bit 0 enable
   * - 0x004
     - ``STATUS``
     - RO
     - Bit 0 model valid, bit 1 active slot, bit 2 commit pending, bit 3
       slot 0 drained, bit 4 slot 1 drained, bits 10:8 result of the last
       commit (0 accepted). Reset value 0x0000_001A.
   * - 0x008
     - ``COMMIT``
     - WO
     - Writing 1 to bit 0 requests a commit of the shadow slot
   * - 0x010
     - ``ROW_RANGE``
     - RW
     - Bits 4:0 lowest row, bits 12:8 highest row
   * - 0x014
     - ``SLOT_RANGE``
     - RW
     - Bits 3:0 lowest tree slot, bits 11:8 highest tree slot
   * - 0x018
     - ``LEAF_RANGE``
     - RW
     - Bits 8:0 lowest leaf word, bits 24:16 highest leaf word
   * - 0x020
     - ``WEIGHT``
     - RW
     - Bits 7:0 comparator weight in rows per round
   * - 0x024
     - ``OUT_WEIGHT``
     - RW
     - Bits 7:0 egress weight in records per round
   * - 0x028
     - ``BUCKET_RATE``
     - RW
     - Bits 15:0 egress token rate in 1/256 record per cycle, 0 for no
       limit
   * - 0x02C
     - ``BUCKET_DEPTH``
     - RW
     - Bits 15:0 bucket size in records
   * - 0x040
     - ``FAULT``
     - RO, W1C
     - Bits 2:0 cause, bit 31 latched. Writing 1 to bit 31 clears it.
   * - 0x044
     - ``FAULT_ADDR``
     - RO
     - Address of the faulting access
   * - 0x080
     - ``SUBSCRIBED``
     - RO
     - Subscribed messages
   * - 0x084
     - ``DECISIONS``
     - RO
     - Decision records sent
   * - 0x088
     - ``CANCELS``
     - RO
     - Cancel records sent
   * - 0x08C
     - ``DROP_OVERFLOW``
     - RO
     - Messages dropped because the tenant's queue was full
   * - 0x090
     - ``DROP_TRUNCATED``
     - RO
     - Messages dropped because a referenced field was absent
   * - 0x094
     - ``DROP_FAULT``
     - RO
     - Messages dropped because the tenant was faulted
   * - 0x098
     - ``DROP_VOID``
     - RO
     - Messages dropped because their frame closed bad
   * - 0x09C
     - ``ROWS``
     - RO
     - Rows granted to the tenant
   * - 0x0A0
     - ``COMPARES``
     - RO
     - Valid lanes compared for the tenant, lanes whose header entry is
       not valid included
   * - 0x100 + 0x80·\ *s*
     - ``DESC[s]``
     - RW
     - Descriptor slot *s*, below

Descriptor slot offsets, relative to ``DESC[s]``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``TYPE_MASK``
     - Bits 15:0
   * - 0x04
     - ``NOUT``
     - Bits 3:0, 1 to 8
   * - 0x08
     - ``FEATURE_MASK``
     - Bits 31:0
   * - 0x0C
     - ``FIRE_CLASSES``
     - Bits 7:0
   * - 0x10
     - ``FIRE_MIN_SCORE``
     - Bits 23:0
   * - 0x14
     - ``FIRE_MIN_MARGIN``
     - Bits 15:0
   * - 0x20 + 4·\ *b*
     - ``ROWS[b]``
     - Bits 4:0 first row, bits 13:8 row count
   * - 0x40 + 4·\ *b*
     - ``TREES[b]``
     - Bits 15:0 tree-slot mask
   * - 0x60 + 4·\ *c*
     - ``BASE[c]``
     - Bits 23:0

Write protection
~~~~~~~~~~~~~~~~

Some writes are refused with ``pslverr`` high and have no effect:

* a write to ``DESC[s]`` while slot *s* is active, is the target of a
  pending commit, or has messages in flight;
* a write to ``FIELD[y][f]`` while a message of type *y* is being parsed,
  or while a descriptor that is active, pending or in flight subscribes to
  type *y*;
* an APB access whose setup phase fell in reset.

For these rules, commit code 6 and the drained bits of ``STATUS``, a
message is in flight on its descriptor slot from its start until its
record or drop is written into the tenant's output queue. A queued
message that is already dropped does not count.

The field-table test sees the feed two cycles late. Take the cycle of
the write's access phase as *A*. The write is refused when a message of
type *y* had bytes in a beat taken in cycle *A*\ -2, or was in progress
after the last beat taken up to that cycle. A message whose type byte
arrives with the beat taken in cycle *A*\ -1 does not refuse the write
and copies the entry as it was before the write. One whose type byte
arrives later copies the new entry.

Faults
~~~~~~

A fault stops the offending tenant alone. Its work in flight and its
later messages are dropped and counted in ``DROP_FAULT`` until the host
clears ``FAULT``. Work in flight means every message of the tenant that
has not yet retired at the head of its output queue, on either model, so
which earlier messages still get their records depends on timing. A
record that reaches the head while ``FAULT`` is set is dropped there, and
one that reaches it after the host cleared ``FAULT`` is sent. Dropped
messages of a faulted tenant wait in its feature-vector queue for their
turn, so a burst can fill the queue, and the messages it pushes out are
counted in ``DROP_OVERFLOW`` like any overflow. Once the tenant's work has
retired, its records and drops add up to the subscribed count.
``DROP_FAULT`` can step by two in one cycle, for a message counted at its
start and a retirement. A message that starts
while the tenant is faulted and has nothing older outstanding (no message
bound or queued, and no record or drop waiting in its output queue) is
counted by the scheduler without passing the output queue. Otherwise it
retires in its turn like any other drop. The first fault's cause and address are latched:

.. list-table::
   :header-rows: 1

   * - Cause
     - Meaning
     - ``FAULT_ADDR``
   * - 1
     - A granted row lies outside the tenant's row range
     - 32·\ *b* + *r* of bank *b*, row *r*
   * - 2
     - A row header names a tree slot outside the tenant's slot range
     - 32·\ *b* + *r*
   * - 3
     - A leaf address lies outside the tenant's leaf range or past word
       511
     - Bits 13:11 bank, bit 10 sub-bank, bits 9:0 the computed word
   * - 4
     - A node or a row of the model uses a field outside the model's
       ``feature_mask``
     - 32·\ *b* + *r*

A row's feature mask is checked when the row becomes the next row of its
bank, before it waits for its fields, so a row that can never become
ready still faults.

Writing 1 to ``FAULT`` bit 31 clears the cause and ``FAULT_ADDR`` too. A
fault that arrives in the cycle of the clear is latched. When several
faults of one tenant arrive in one cycle, the one from the lowest source
wins. The sources rank in this order: the comparator banks 0 to 7,
then the scheduler (cause 4 of a row's feature mask), then the leaf reads
by bank, then by sub-bank. Within a sub-bank the read of the lower tree
slot wins, because a sub-bank serves one message a cycle and reads its
lowest pending tree and its highest pending tree together.
Leaf faults of several tenants in one cycle are passed on one tenant a
cycle, in turn, so a tenant's leaf fault can reach ``FAULT`` up to seven
cycles later than a lone one. Row feature-mask faults of several tenants
are passed on one tenant a cycle too, the lowest tenant first.

Commit
~~~~~~

After reset a tenant has no model, its shadow slot is slot 0 and
``STATUS`` reads model valid 0, active slot 1. Before the first accepted
commit neither slot is active, so both descriptors can be written. You
write the model's tables through the load port, write the shadow
descriptor, and write 1 to ``COMMIT``. An accepted commit is pending
until the next message start, where the shadow slot becomes active and
the old active slot becomes the shadow. A message that started before
that start finishes on the old model. With no message starts, a commit
stays pending. Writing ``COMMIT`` while a commit is pending has no
further effect.

In port terms, take the cycle of the ``COMMIT`` write's access phase as
*A*. A message whose type byte arrives with a feed beat taken in cycle
*A*\ -2 or earlier starts on the old model. The first message whose type
byte arrives with a beat taken in cycle *A*\ -1 or later makes the
commit active and runs on the new model. A ``CTRL`` write takes effect
for subscriptions at the same boundary.

A commit is checked when ``COMMIT`` is written. A rejected commit leaves
the active model in force, sets the tenant's ``IRQ_STATUS`` bit until the
next accepted commit, and writes its reason to ``STATUS`` bits 10:8. When
several reasons apply, the lowest code is reported.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - 0
     - Accepted
   * - 1
     - A row range with a nonzero count leaves the tenant's row range, or
       runs past row 31
   * - 2
     - A tree slot lies outside the tenant's slot range
   * - 4
     - A feature in ``feature_mask`` is not a valid field of every
       subscribed type
   * - 5
     - The shadow model's rows or tree slots overlap the active model's
   * - 6
     - The shadow slot still has messages in flight

Leaf words are checked at run time only, because the commit check does
not read the tree table. The check does not test ``nout`` either. A
``nout`` outside 1 to 8 is accepted, and the records it gives are not
defined.

Table load port
---------------

The load port is an AXI4 slave with write channels only. It takes bursts
of type FIXED or INCR with ``awsize`` 3 (eight bytes). Each beat writes
one table entry at its address. A beat with ``wstrb`` other than 0xFF, an
``awsize`` other than 3, a WRAP or reserved burst type, an address that
is not a multiple of eight, or an address outside the map below is
refused: it writes nothing, and the burst's response is SLVERR. Otherwise
the response is OKAY. The port has one outstanding burst and answers
bursts in order. ``load_wready`` stays low until the burst's address has
been taken, and ``load_awready`` stays low from then until the burst's
response has been accepted. The burst ends with the beat that has
``wlast`` set, which must agree with ``awlen``. The B response of a burst
is held until every row and leaf write of the burst has reached its
memory, so a ``COMMIT`` written after the response never overtakes a
table write.

.. list-table::
   :header-rows: 1

   * - Address
     - Entry
     - Data
   * - 0x00000 + 8·\ *l*
     - Staging lane *l*, 0 to 31
     - Node word
   * - 0x08000 + 8·(32·\ *b* + *r*)
     - Row commit, bank *b*, row *r*
     - Row header
   * - 0x10000 + 8·(16·\ *b* + *s*)
     - Tree table, bank *b*, slot *s*
     - Tree entry
   * - 0x20000 + 8·(512·(2·\ *b* + *h*) + *w*)
     - Leaf word *w* of sub-bank *h* of bank *b*
     - Bits 15:0 leaf value. Other bits are ignored.

Node word: bits 31:0 ``threshold``, 36:32 ``feature``, 45:40 ``pos``,
49:48 ``tree_sel``, 63 ``valid``. Other bits are ignored.

Row header: tree entry *k* (0 to 3) in bits 5\ *k*\ +4 to 5\ *k*, as bit
5\ *k*\ +4 valid and bits 5\ *k*\ +3 to 5\ *k* tree slot.

Tree entry: bits 8:0 ``leaf_base``, 18:16 ``cls``, 26:24 ``depth``.

A row is written in two steps. You write the nodes of up to 32 lanes into
the staging buffer, then write the row header to the row-commit address.
The commit writes the header and all 32 staged lanes into the row in one
cycle, and then clears every staging lane to invalid. Lanes you did not
stage since the last commit are therefore written invalid.

Host writes into node rows and leaf words share their memories with the
datapath, as `Host writes`_ describes, so a write may take some cycles to
complete when the block is busy. It is never reordered with other writes
of the port.

You must not write rows, tree entries or leaf words that a model in use
references. The outcome of evaluation during such a write is not defined.

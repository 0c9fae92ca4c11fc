Tag protocol
============

Every frame that a ring launches is tracked by a tag from launch until it
retires. The tag tracker owns the records, the free list and the deadlines.
The return processor reads a record when a copy of the frame returns and
writes it back when the copy has been checked. The redundancy manager decides
which copies a frame expects, and the receive buffers hold the returned copies
until the return processor takes them. This page gives the rules that these
units follow between them and what the two Murphi models in
``dv/protocol_model`` check of them.

Tag lifecycle
-------------

A tag is either free or live. A free tag sits in the free list with the
generation that its next allocation will use. A live tag has a record and one
current deadline entry.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - From
     - Event
     - Result
   * - free
     - allocation by the builder
     - live, generation incremented, copies expected set, nothing returned,
       deadline queued
   * - live
     - copy with hop count N accepted
     - retired complete, later copies are stale
   * - live
     - every expected copy accepted
     - retired complete
   * - live
     - partial P copy of a frame launched on P alone
     - still live, marked forwarded, new deadline queued
   * - live
     - its current deadline entry reaches the head and is due, with every
       copy it awaits stored in a receive buffer (or one with hop count N)
     - still live, held, no deadline left
   * - live, held
     - an update drops a copy that held it (length or structure)
     - retired lost
   * - live
     - its current deadline entry reaches the head and is due
     - retired lost
   * - retired
     - retirement taken by the return processor
     - free, at the tail of the free list

A tag retires exactly once per allocation and is never allocated while live.
A cyclic frame refused a tag or a deadline entry has no tag. It passes the
retirement queue once, marked ``no_tag``, so that its cycle counts it and its
status word is written, and it frees nothing.
A cycle is closed when the pacer has passed its last slot and complete when it
is closed, every frame launched in it has retired, and no receive queue head
holds a copy of it. Cycles complete in order. On completion the input image
swaps.

Ownership
---------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - State
     - Written by
     - Read by
   * - live bit, generation, cycle, slot
     - tracker at allocation and retirement
     - return processor at lookup, deadline check
   * - copies expected
     - tracker at allocation, from the redundancy manager
     - return processor at lookup
   * - copies returned, forwarded
     - return processor through its update
     - return processor at lookup, deadline check
   * - deadline entries
     - tracker at allocation and at forwarding
     - deadline check at the head
   * - status word and zeroing of a lost frame
     - return processor, when its cycle is the fill cycle
     - cores after the swap
   * - node output cycle
     - each node
     - each node

Between the read of a record and its write-back the record has exactly one
owner (see Record pipeline).

Returns
-------

Each receive buffer has a main queue and a forwarded queue, and the return
processor serves the four heads of its ring. A copy whose cycle number is
later than the fill cycle waits at the head of its queue, and its queue is
passed over. Every other copy is looked up.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Copy
     - Outcome
   * - cycle number older than the fill cycle
     - dropped and counted
   * - tag not live (including a copy after its frame completed or was lost)
     - dropped and counted
   * - generation other than the record's
     - dropped and counted
   * - cycle number other than the record's
     - dropped and counted
   * - copy not expected, or already returned
     - dropped and counted, and an error in the models because it cannot
       happen
   * - partial P copy of a frame launched on P alone, returned on P
     - forwarded out of S, new deadline, not written to the image
   * - copy of the fill cycle with hop count N
     - written into the image over anything written before, returned bit
       set, frame complete
   * - any other copy of the fill cycle
     - written into the image, merged with the first copy if one was
       written, returned bit set
   * - copy that arrives on its launch port with hop count below N
     - as above, and a break event for the redundancy manager

A forwarded copy is processed by the nodes past the break and normally comes
back complete. Only the forwarded return is written, so no datagram is merged
with its own earlier data. The forwarding decision is taken for a partial P
copy of any cycle, because forwarding writes no image, and the forwarded
return then waits for its cycle like any other copy.

Deadlines
---------

A deadline entry names the tag, its generation and which of the tag's
deadlines it is (launch or forwarding). The head is compared every core cycle.
A head whose tag is not live, has another generation, or now has a later
deadline is discarded at once. A due head retires its tag lost. Entries are
pushed in the order they are set, so a deadline behind a later one is honoured
late, never early.

The FIFO holds every entry pushed since the oldest live entry, that is, every
launch and forwarding within the longest timeout, and not only one entry per
tag. An entry behind a live head is discarded only once it reaches the head.

A frame that retires lost is marked in its status. Its areas are written with
zero only when its cycle is the fill cycle, because a frame of a later cycle
shares its image areas with the frame of the fill cycle in the same slot.

Nodes and cycle numbers
-----------------------

Every cyclic frame carries its cycle number in the fieldbus header. A node
skips the writes of a frame whose cycle number is older than the one it last
applied, but still inserts its inputs and counts the WKC. This happens when a
forwarded frame reaches the nodes past the break after the S copy of the next
cycle, and during healing when an old S copy turned back at the repaired
segment reaches a node after a new frame.

Healing
-------

Both ports at a repaired segment stay closed until the redundancy manager
opens them at a cycle boundary. From then on every frame is launched on one
port (P in normal mode, S in reversed mode), and the opening times make every
frame launched before the boundary keep the turned-back path and every frame
launched after it pass the repaired segment. The direction is chosen so that
a new frame reaches each node after the last old copy, and a new copy
therefore never overtakes an old one in a receive queue. The manager opens the
ports only when no frame launched on one port alone is still in flight, so no
forwarded frame meets an open segment.

Record pipeline
---------------

The return processor's lookup reads the record, the check stage streams the
copy into the image using that read, and the update writes the record back
some cycles later. The deadline check and the builder's allocation use the
same record array, which has one read port and one write port. A read sees the
array as it stood at the start of its cycle.

These rules make the pipeline equivalent to handling each copy whole at its
update:

- A lookup is held while the check or update stage holds a copy of the same
  tag. The copy in update writes at the end of its cycle, so the held lookup
  reads the new record in the next one.
- The deadline check does not read a tag that the return processor holds in
  check or update, and a lookup is held while the deadline check holds the tag
  between its read and its retire write. The deadline is then honoured late.
- The read port serves the lookup first, and the write port serves the
  update, then the deadline retire, then the allocation. A write that loses
  waits one cycle.

No bypass is needed. The lookup stall costs at most two cycles, and only when
the two copies of one tag follow each other. Allocation of a tag in the cycle
after its retire write needs no rule, because the retire write has landed and
no other operation can own a free tag with the current generation.

Decisions
---------

- The forwarded P copy is not written to the image, and the forwarded return
  is written whole.
- A node that skips the writes of an older cycle still counts the WKC, so the
  forwarded frame completes and its inputs land in their own cycle.
- The return processor also compares the copy's cycle number with the
  record's. The generation alone lets a stale copy through when a tag is
  reused as often as its generation wraps while the copy waits.
- A cycle does not complete while a queue head holds a copy of it. Such a copy
  is either written or dropped first, so a stale copy never outlives its
  cycle and its numbers cannot wrap onto a later allocation.
- The models take the timeout registers to be longer than the ring's round
  trip, so no copy is on the ring when its deadline passes, and a tag or a
  cycle number is not reused while a copy of its previous use is on the ring.
  The specification must state both as limits on the timeout registers.

Models
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Contents
   * - ``bdc_tag_messages.m``
     - one ring of 2 nodes and 3 segments, 2 tags with a 1-bit generation,
       cycle numbers modulo 4, at most 2 cycles incomplete, one slot per cycle,
       one break in any segment at any moment followed by its healing, copies
       on FIFO wires per segment and direction, a main and a forwarded queue
       per receive buffer, the deadline FIFO, the arrival marks (generation,
       cycle number and hop count N per tag and copy bit) with the held
       state, a queue of the cyclic frames refused a tag, which count in their
       cycle until the return processor takes them, the image as a cycle
       label and a set of nodes per slot, and each node's last output cycle
   * - ``bdc_tag_pipeline.m``
     - one rule per core cycle, 2 tags with a 1-bit generation, the lookup,
       check and update stages with a check that can hold for any number of
       cycles, the deadline check in two stages, allocation, one read and one
       write port, and arbitrary copies and due deadlines as inputs

The message model chooses its deadline mode at reset. In the first mode a
deadline passes only when no copy of its frame is on the ring, waits to be
forwarded, or is a caught copy not yet handed to forwarding. A frame is then
lost only by a break, and every frame that was not on the ring when a break
happened must retire complete, so a frame whose copies wait in a receive queue
at its deadline must be held by its arrival marks. In the second mode a
deadline may also pass while a copy waits to be forwarded. Rumur's deadlock
detection (``--deadlock-detection stuck``) reports any state with no enabled
rule, which includes a held frame whose copy never comes.

A receive buffer writes the mark of every frame it queues, stale or not, when
it queues it, and the model writes it at once where the design queues the
report. A mark is cleared only when its copy is handed to forwarding, and not
at allocation or retirement. The design also clears both marks of a tag at
its allocation ("Tag tracker", Arrivals), which the model leaves out. The
constant ``MARKS`` set to 0 leaves the marks out and lets a deadline pass in
the first mode only once no copy is stored, which is their effect. That form
keeps the state space small enough for the full run.

The message model checks:

- a tag retires once per allocation and is allocated only when free;
- a copy is accepted only for the live allocation of its tag, and is written
  only in the cycle being filled;
- no node processes a frame twice and no node applies older outputs;
- a cycle completes only when closed with every frame retired, and every
  image area then holds that cycle;
- the per-cycle counts of frames in flight match the live tags and the
  refusals not yet taken, every live tag that is not held has its current
  deadline queued, every held frame has a copy stored, and no queue or FIFO
  overflows;
- no deadlock.

The pipeline model checks that every update finds the record as its lookup
read it (the same acceptance, first-copy and retire decisions), that a
deadline retires only a live tag of its generation, that no tag retires twice
or is allocated while live, and that every tag is live or free exactly once.

Left out of the models:

- acyclic and DC engine frames, their release at the gate and the reserved
  tags;
- the queues of arrival reports (a mark is written when its copy is queued),
  the clear of both marks at allocation, and a held frame whose stored copy
  is dropped for its length or structure;
- the queue of retirements shared by tagged frames and refusals (a tag is
  freed at once, and only refusals wait in a queue of their own);
- the return of a held frame's caught copy: its hand-off clears the mark and
  retires the frame lost, and the model then drops the copy, where the design
  still sends it and drops its return as stale;
- more than one break, a break during healing, FCS errors, truncation other
  than the loss of the copies in a broken segment, and full receive buffers,
  so no copy is lost while a stale mark of its tag and copy bit is valid,
  which the clear at allocation rules out in the design;
- WKC values, datagram structure and the merge of partial copies by WKC (the
  image holds the set of nodes that processed each slot);
- the pacer's timing (it waits while two cycles are incomplete), the timeout
  values, the deadline extension of a normal-mode frame caught by a break,
  and the time of the opening (its effect is modelled as a frame order);
- the redundancy manager's break position, port status reads and the choice
  between normal and reversed healing (both are allowed);
- in the pipeline model, forwarding, launch reports, the free list order
  beyond FIFO, and the data path.

A full run with two slots per cycle, on an earlier version of the message
model, had not finished after 15 minutes and 42 million states. The full run
therefore uses one slot and no marks. The run with the marks is bounded at a
depth of 40 rules, and two slots, with the marks, are run to a depth of 30.

Results
-------

Each run of ``make model`` must finish within five minutes on the checker's
threads, one per core. The times exclude compiling the checkers, which takes
one to five minutes each on an idle machine. The runs of the message model
below were made one at a time through the model's run script, each with the
constants and bound that ``make model`` gives it, on the 8-core machine while
a ``make ci`` of the block ran on it, so their times are well above those of
an idle machine. The two-slot checker, which the script had first run at the
lowest priority until its time limit, was run again as built at normal
priority. The pipeline model has not changed since its last run, which is
given as it was measured on a machine loaded about eight times over its cores.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - States
     - Rules fired
     - Time
   * - ``bdc_tag_messages``, no marks
     - 858,787
     - 3,014,041
     - 190 s
   * - ``bdc_tag_messages``, depth 40
     - 872,897
     - 2,711,715
     - 185 s
   * - ``bdc_tag_messages``, two slots, depth 30
     - 2,569,014
     - 8,849,594
     - 32 s
   * - ``bdc_tag_pipeline``
     - 1,445,684
     - 11,191,368
     - 100 s

The run without marks reaches the same states as the message model did before
the marks and the refusals were added: with one slot a frame is never refused
a tag, because the pacer waits while two cycles are incomplete.

``make model-counterexamples`` switches each rule off on a copy of its model
and passes only if the checker reports the counterexample again. Every rule
but ``ARRIVAL_HOLD`` is switched off in the model without marks, in which it
was found.

Counterexamples
---------------

Each rule above was added after the checker found the trace below. The
constant names the switch in the model.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Constant
     - Trace
     - Rule
   * - ``ARRIVAL_HOLD``
     - A frame is launched after a break and before the ring is broken. Its
       copy waits in a receive queue when its deadline passes, and the frame
       retires lost.
     - a due deadline holds a frame whose awaited copies are marked arrived
   * - ``RX_QUEUES``
     - A break in the middle segment. The P copy of cycle c returns partial
       and is forwarded. The S copy of cycle c+1 returns on S first and waits
       at the head, and the forwarded return of cycle c waits behind it.
     - forwarded returns in their own queue per buffer
   * - ``HEAL_ORDER``
     - A break in the segment at P heals to normal mode. The first P copy
       after the opening reaches S after one pass of the ring, before the last
       S copy, which is turned back at node 1 and crosses the ring twice. The
       new copy waits at the head of S's main queue with the old one behind it.
     - heal in the direction in which new frames reach every node after the
       old ones
   * - ``OLDER_OUTPUTS_IGNORED``
     - A forwarded frame of cycle c reaches node 2 after the S copy of cycle
       c+1 (also found during healing, where an old S copy is turned back at
       node 1 after a new P copy has passed it).
     - nodes skip writes of an older cycle and still count the WKC
   * - ``STAGGERED_OPENING``
     - The two ends of a repaired segment open at independent moments. A
       frame forwarded before the opening finds port 0 of node 2 open, passes
       to P unprocessed by node 2, and is flagged although it was launched
       after the break. With queues of four entries the run first overflows
       a queue, because both copies of a dual launch can then return on one
       port, so this run uses eight.
     - timed opening at a cycle boundary, with launches on one port after it
   * - ``DEADLINE_MARK``
     - A frame is forwarded and its launch deadline reaches the head first and
       retires it lost while the forwarded copy is on its way.
     - deadline entries name which deadline they are, and an outdated one is
       discarded
   * - ``DEFERRED_ZERO``
     - A frame of cycle c+1 is lost while cycle c is filled. Zeroing its area
       at once labels the slot with cycle c+1, and cycle c swaps an image
       holding both cycles.
     - a lost frame is zeroed when its cycle is the fill cycle
   * - ``OPENING_AFTER_FORWARDING``
     - The ports open while a partial P copy waits to be forwarded. The
       forwarded copy passes the repaired segment and returns to P
       unprocessed by node 2.
     - open only when no frame launched on P alone is in flight
   * - ``DRAIN_BEFORE_COMPLETION``
     - A copy waits unserved in S's queue while its tag retires at its
       deadline. Four cycles complete, the tag and the cycle number wrap, and
       the copy is accepted into the new allocation. In other runs the stale
       copy, now seen as a later cycle, holds its cycle number, and the pacer
       waits for it forever (a deadlock).
     - a cycle completes only when no queue head holds a copy of it
   * - ``CYCLE_CHECK`` (with two slots)
     - A tag retires at its deadline with a copy waiting, is reallocated
       twice within two cycles, and the waiting copy matches its generation.
     - the lookup compares the cycle number too
   * - ``RETURN_INTERLOCK``
     - Two copies of one tag follow each other. The second lookup reads the
       record before the first update, and both are accepted as the first.
     - a lookup is held while check or update holds the tag
   * - ``DEADLINE_INTERLOCK``
     - A copy is looked up and its deadline is read while the copy streams.
       Either the update retires the tag complete and the deadline retires it
       again, or the deadline retires it lost and the update finds it gone.
     - the deadline check does not read a tag that the return processor
       holds

Two faults were in the first drafts of the message model and not in the
protocol, and the drafts were changed as follows. Copies of retired tags
collected on the wires until a queue overflowed, because a tag was reused
while copies of it were still travelling. The launch now waits for that
(the timeout limit above). The deadline FIFO overflowed while outdated heads
were left in place, which led to the rule that the head is compared every
cycle and to the sizing rule under Deadlines.

Test cases from the models
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Name
     - Scenario
     - Expected outcome
   * - ``tag_forwarded_behind_later``
     - Break in a middle segment with frames in flight, so that a forwarded
       return of cycle c arrives on S after S copies of cycle c+1.
     - Cycle c completes before its deadline, c+1 follows, no frame launched
       after the break is lost.
   * - ``tag_heal_direction``
     - Break next to P, then healing, with cycles back to back.
     - The ring heals to reversed mode, no cycle is lost, no copy waits past
       its deadline.
   * - ``tag_forwarded_older_outputs``
     - Break in a middle segment. A forwarded frame of cycle c reaches nodes
       past the break after cycle c+1.
     - The nodes keep cycle c+1 outputs, the forwarded frame completes with
       full WKCs.
   * - ``tag_heal_older_outputs``
     - Healing with S copies still turned back at the repaired segment.
     - No node output goes back to an older cycle.
   * - ``tag_heal_timed_opening``
     - Healing with frames launched on every slot around the opening.
     - Every frame launched after the break retires complete, none is
       processed twice by a node.
   * - ``tag_forwarded_first_deadline``
     - Forwarded frame whose launch deadline passes while it travels.
     - Not lost at the launch deadline, retires complete.
   * - ``tag_lost_later_cycle``
     - A frame of cycle c+1 is lost while cycle c is filled.
     - Cycle c's image holds only cycle c, the lost frame's area is zero in
       cycle c+1's image.
   * - ``tag_heal_with_forwarding``
     - Healing seen while frames are still being forwarded.
     - The ports open only after the last forwarded frame retires.
   * - ``tag_stale_copy_wrap``
     - A copy held in a receive queue while its frame is lost and the tag is
       reused.
     - The copy is dropped and counted, never accepted.
   * - ``tag_stale_generation_wrap``
     - A tag reused 16 times, with a copy of its first use injected at a
       queue head.
     - Dropped for its cycle number, counted.
   * - ``tag_back_to_back_copies``
     - Both copies of one frame at the queue heads in the same cycle.
     - One merge, one retirement.
   * - ``tag_deadline_during_check``
     - A deadline falls due while a copy of its tag is in check.
     - The copy's update lands first, the tag retires once.
   * - ``tag_reuse_after_retire``
     - A tag retires and is reallocated in the next cycle with a stale copy
       of it in lookup.
     - The stale copy is dropped, the new record is unchanged.

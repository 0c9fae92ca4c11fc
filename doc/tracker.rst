Tag tracker
===========

Each ring has one ``bdc_tag_tracker``. It hands out the ring's tags, keeps a
record per tag from allocation to retirement, holds the deadlines, retires
every tag exactly once and counts the cyclic frames of each cycle and table
bank still in flight. Its record pipeline follows the rules of "Tag
protocol", section Record pipeline, and its deadlines those of "Architecture",
section Deadlines.

The unit runs on the core clock ``clk`` with the asynchronous reset
``rst_n``. A valid/ready pair transfers on a cycle with both high, and a sender
holds its valid and payload until the transfer. A response marked "no ready"
is high for one cycle and must be taken.

The tracker is built from one module per stage. The top module holds the
record array and the queues, and decides which stage reads or writes a record
in each cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``bdc_tag_tracker``
     - record array, clear after reset, free list, retirement queue, the four
       deadline queues, the read and write ports with their order, the turn
       of the changers, and the tag counts
   * - ``bdc_tag_alloc``
     - allocation requests, with their grant or refusal
   * - ``bdc_tag_lookup``
     - lookups and updates of the return processor and the two tags it owns
   * - ``bdc_tag_change``
     - the read and write of a record for a launch report, release or start
   * - ``bdc_tag_deadline_check``
     - choice of a queue head, its check against the record and the arrival
       marks, and the missing event
   * - ``bdc_tag_arrivals``
     - arrival queues and the arrival marks of each copy
   * - ``bdc_tag_deadline_queue``
     - one deadline queue and the due flag of its head
   * - ``bdc_tag_time``
     - steady time, from ``bdc_steady_time``, and the shift of each of the
       last four epochs
   * - ``bdc_tag_cycles``
     - frames in flight per cycle and per bank, and cycle completion

Records and free list
---------------------

The records sit in one ``bdc_ram_1r1w`` of ``Cfg.tags`` words. A word holds
``bdc_tag_rec_t`` with the tag's live bit, its generation, whether the frame
was extended, whether a due deadline was dropped because its copies had
arrived (held), and the serial number of its current deadline entry.

The free list is a ``bdc_fifo`` of tag and generation. After reset the unit
writes every record as free and pushes tags 0 to ``Cfg.tags`` - 1 in order
with generation 0, one a cycle, and raises ``ready`` after the last push.
Until then every ready output is low. A retired tag rejoins
the tail of the list, with its generation incremented, in the cycle its
retirement is taken at the ``retire`` port. The first allocation after reset
therefore gets tag 0, and the order of later tags follows from the order of
retirements.

A cyclic request is granted only while more than ``Cfg.reserved_tags`` tags
are free, and any other kind while one is. A request that is not granted is
answered with ``ok`` clear. A cyclic request refused for want of a tag or of
room in its deadline FIFO also pushes a retirement with ``no_tag`` set, tag
and generation zero, no copy expected and the request's kind, slot, cycle and
bank, so that the return processor writes its ``NOT_LAUNCHED`` status word.
The refusal waits for a cycle in which the retirement queue has room and no
other retirement is pushed. Such a retirement frees no tag, and the frame
counts in its cycle from the response until the retirement is taken.

Record pipeline
---------------

Every change to a record is a read of it followed by a write. A tag is owned
from the read until the write, and while it is owned no other operation reads
it. The return processor owns a tag from its lookup to its update, a launch
report and the deadline check each from their read to their write. The read
port serves a lookup first, then a launch report, then the deadline check.
The write port serves an update first, then the deadline check, then a launch
report, then an allocation, and a write that loses waits.

The readies of the lookup, the launch reports, the release and the start are
registered, so that no input reaches an output in the same cycle. Each grant
is decided in the cycle before it from the offers of that cycle, which every
sender holds until its transfer, and from every owner that the granted cycle
can have: the owners of the deciding cycle and those that start in it. A
lookup that waits gets ready once its tag has no such owner and one of the two
lookups can be outstanding. A new lookup gets ready in the cycle after one in
which no tag is owned, no record is being changed and no changer that needs a
read waits. A changer is therefore taken one cycle after it is first offered
at the earliest.

Launch reports, releases and starts share one stage that takes one of them
at a time. Its five changers are served in turn in this order: the report of
the builder, the reports of the muxes of copies P and S, the gate's release
and the start of a forwarded frame. After a take the turn passes to the
changer after the one taken. The changer granted is the first at or after
the turn among those offered and not taken in the deciding cycle, and while it
cannot be taken no other changer is taken either. A changer that stays offered is therefore taken within five takes,
at most four of them of other changers, which an assertion checks. A release
is offered only while its launch entry fits its queue in the deciding cycle. A report that changes
nothing is taken without a read, in any cycle in which it is picked.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Effect
   * - allocation
     - writes the record, live, with the request's fields, the generation from
       the free list and nothing returned, clears both arrival marks of the
       tag, and queues the launch deadline of a cyclic frame
   * - release
     - gives a non-cyclic frame its launch time and epoch (those of the
       release) and queues its launch deadline in the normal or broken FIFO by the ring's
       mode
   * - start
     - queues the forwarding deadline of a frame handed to forwarding; a
       frame not marked forwarded is left as it is
   * - launch report
     - a copy reported with ``launched`` clear is no longer expected. A frame
       with no copy left expected retires as not launched, and one whose
       expected copies have all returned retires complete. A report with
       ``no_tag`` or ``launched`` set is taken without a read, and one whose tag
       is not live with its generation is dropped.
   * - lookup
     - reads the record for the return processor
   * - update
     - sets the returned copies, and retires the tag complete when
       ``complete`` is set or every expected copy has returned. With
       ``forwarded`` set the frame is marked forwarded and gets its hand-off
       deadline. The copies in ``unarrive`` lose their arrival mark, and a held
       frame whose update clears a mark and completes nothing retires lost.
       An update of a tag that is not live with its generation clears no
       mark.
   * - deadline check
     - discards a head that is not the tag's current entry, leaves a head that
       is not due, and holds, moves or retires the frame of a due head. A due
       launch deadline of a cyclic frame built before a step that kept
       frames (its epoch is ``step_epoch`` and its cycle is ``step_cycle`` or
       earlier, with ``step_keep`` set) is instead taken again once: the
       record gets the present epoch and a new serial, and a deadline from its
       launch time in the present epoch plus the timeout of its mode goes into
       its own queue, or the present steady time when that deadline has
       passed (see Deadlines). A frame of the step cycle is taken too,
       because it can wait behind a kept frame in its launch queue past its
       old deadline
   * - retirement
     - clears the live bit and pushes ``bdc_tag_retire_t`` into a queue of four
       towards the ``retire`` port

Deadlines
---------

Deadlines are kept in four queues, each a ``bdc_fifo`` behind a two-stage
adder that adds the timeout to the base time and then shifts it into steady
time.

Steady time (``bdc_steady_time``, inside ``bdc_tag_time``) is a 32-bit count
of nanoseconds that follows the advance of ``now_ns`` from tick to tick but
ignores a step: the tick in which ``epoch`` changes advances it by 2 ns. A step therefore moves no
deadline, and steady time falls behind the true time by less than 1 ns per
step, so a deadline is honoured late by that much and never early. Every
deadline lies less than 2\ :sup:`31` ns from the time, so steady time is
kept modulo 2\ :sup:`32`. For each of the last four epochs the unit keeps
the difference between steady time and ``now_ns``, and a base given in system
time (the launch time of an allocation, or the record's launch time for an
extension) is shifted by that of its own epoch. A release and a start take
steady time directly.

A deadline taken again after a step reads the record's launch time in the
present epoch, although the frame was launched in the old time, and so does
the extension of a frame whose record is in the present epoch. After a
forward step of 2\ :sup:`31` ns or more such a deadline lies that far
behind the time and would read as ahead in the queue. The deadline check
therefore compares the launch time plus the timeout with the 64-bit
``now_ns`` before it writes the record. When the deadline has passed, the
entry is set at the present steady time, so it is due as soon as it is the
head. Otherwise it is shifted as above. Only a step that keeps frames leads
to a refresh, and such a step is forward or back by less than
``RING_FAST_CYCLE`` plus 1,024 ns, so a deadline that has not passed lies
less than 2\ :sup:`31` ns ahead, which an assertion checks. The compare
takes two register stages, each with one 32-bit subtraction (the low half,
then the high half with the borrow and the low half against both
timeouts), on the record as read. A due head that may need it waits until
it has settled in the present epoch, so such a check takes two cycles
more, and the tag stays owned by the check meanwhile.

The check takes ``epoch``, the step record and the two timeouts through
registers at the tracker's input, so it judges a due head on their values of
the cycle before. The step record reaches the check a cycle after the epoch,
because the scheduler records a step a cycle after ``epoch`` changes, so a due
head of a cyclic frame of another epoch that is read in the two cycles after
the check's epoch changes waits until they have passed. A refresh gives the
record the check's epoch.

.. list-table::
   :header-rows: 1
   :widths: 18 22 42 18

   * - Queue
     - Set at
     - Deadline
     - Entries
   * - normal
     - allocation of a cyclic frame or release of another, ``broken`` clear
     - launch time + ``timeout_normal_ns``
     - ``Cfg.tags``
   * - broken
     - the same with ``broken`` set
     - launch time + ``timeout_broken_ns``
     - ``Cfg.tags``
   * - extension
     - due normal head with a copy missing, while the ring is broken or
       ``detect`` is set
     - launch time + ``timeout_broken_ns``
     - ``Cfg.tags``
   * - forwarding
     - update with ``forwarded`` set (hand-off), then each ``start`` of the
       frame or of one of its pieces
     - time of the update or start + ``timeout_broken_ns``
     - 2 x ``Cfg.tags``

An entry holds the tag, its generation and a 16-bit serial number, which the
record keeps for its current entry. The distance of each queue's head from
steady time is registered before its sign is taken, so its due flag settles
two cycles after the head changes. The check reads a head's record when the head is new, when its
record has been written since the last check, or when it is due. A head whose
tag is not live, or whose generation or serial differs from the record's, is
discarded. A due head whose frame has every copy that it still awaits marked
arrived, or one arrived with hop count N, is dropped and the frame is marked
held (see Arrivals). A due head of the normal queue whose frame has not been
extended and still misses a copy moves the frame to the extension queue when
``broken`` or ``detect`` is set. While ``broken`` is clear it also pulses
``missing_valid`` with the first such copy, because a missing return is a
break event only on a ring that is not yet broken. Any other due head retires
its tag lost.

An entry that does not fit its queue is not set. A cyclic request whose launch
entry does not fit is answered with ``ok`` clear, retires as not launched and
``deadlines_full`` pulses. A release waits at its port until its entry fits.
A frame whose extension, hand-off or start entry does not fit retires lost at
once and ``deadlines_full`` pulses.

Arrivals
--------

Each receive buffer reports a frame of the ring when it releases it to its
queue (``arrival``: tag word, low 16 bits of the cycle number, hop count). The
report is queued, eight deep per port, and written without a read of the
record into one ``bdc_ram_1r1w`` per copy bit, as a mark of the generation,
the cycle number and whether the hop count equals N. The clear after reset
writes every mark invalid, and the reports that come during it are dropped,
because no tag is in flight.

A queue never holds more than four reports, which an assertion checks. A
receive buffer gives at most two reports in a row and then one per 15 core
cycles, the shortest good frame at one MAC word a cycle. A queue is served
in every cycle in which its copy's mark array is free: an update clears marks
in at most two cycles in a row, and the P queue takes the array first when
both heads name one copy, so the P queue is served at least once in three
cycles and the S queue at least once in four. An update clears the marks of its ``unarrive``
copies, which the return processor sets for a copy dropped for its length or
structure and for a copy handed to forwarding.

An allocation clears both marks of its tag in the cycle in which it writes
the record, so that a mark left by an earlier holder of the tag never counts
once the generation comes round again. The grant waits for a cycle in which
both queues are empty and no update clears a mark, and then takes both
arrays. It never takes an array from a report, so the service of the queues
above is unchanged. The wait is short, because a queue holds at most four
reports and is served at least once in four cycles. A report queued before
the grant is written first and cleared with the others. A report of an
earlier holder that comes after the grant writes a mark of its own
generation, which cannot count for the new holder, and the next allocation
clears it. A mark can therefore count for a later holder only when the copy
of a holder 16 allocations earlier is released after all of them, the same
limit under which a lookup tells generations apart.

The deadline check reads the two marks beside the record. A mark counts when it
is valid, its generation is the record's, its cycle number is the record's for
a cyclic frame, and its copy is expected and not yet returned. The check does
not start while an arrival report is at an input or in a queue, so a copy
released before its deadline is marked before its head is read. Because the
due flag of a head settles two cycles after the time passes it, a copy
released in the cycle before its deadline is still counted.

A held frame has no deadline left. It retires when the return processor
updates its last copy, or lost when an update drops one of the copies that held
it.

Pieces
------

A caught frame forwarded in pieces ("Architecture", Forwarding in pieces)
keeps four more fields in its record: the pieces sent, the pieces taken, the
first index expected of the next returned piece and whether the last piece
has been sent. Each ``start`` names the piece's first index and whether it is
the last, increments the pieces sent and sets a new forwarding entry, so the
deadline is renewed by every piece. A lookup of a returned piece answers with
the expected first index. An update of a piece whose first index is the
expected one increments the pieces taken and moves the expected index past
the piece's datagrams. Any other update of a piece changes nothing.

An arrival report of a frame with F set carries its first index and last
mark from byte 11. The arrival mark of a piece counts toward holding the
frame only when the piece is the last and every earlier piece has been taken,
that is when the pieces taken are one fewer than the pieces sent and the last
piece has been sent. The update of the last piece completes the frame only on
the same condition. A frame whose start has not been taken yet can only
come back whole, with first index 0, and then its arrival holds it and its
update completes it as well. A lost or cut piece therefore leaves the frame unheld,
and it retires lost at the forwarding deadline set by its last start.

Cycles and banks
----------------

The tracker counts the cyclic frames in flight per cycle, in 32 counters
addressed by the low bits of the cycle number, and per table bank. A frame is
counted from its allocation response until its retirement is taken at the
``retire`` port. A cycle completes when the scheduler has closed it
(``cycle_closed``) and its counter is zero, and ``cycle_complete`` pulses with
its number two cycles after the last retirement is taken or three cycles after
the closed event, whichever is later, because the closed event is registered
at the input. Only the oldest incomplete
cycle is looked at, so cycles complete in order. A frame must belong to a
cycle that is not yet closed and within 32 cycles of the oldest incomplete
one, which an assertion checks.

After reset, and whenever the ring is disabled with no cyclic frame in
flight and every closed cycle complete, the next cyclic allocation request or
closed event sets the first cycle number to follow. Cycle numbers wrap at
2^32.

Contract with the return processor
----------------------------------

- Every accepted lookup is followed by exactly one update, in lookup order,
  whether it was answered valid or not. An update with ``returned``,
  ``complete``, ``forwarded`` and ``unarrive`` clear releases the tag and
  changes nothing.
- At most two lookups are outstanding. ``lookup_ready`` is low for a tag that
  the return processor, a launch report or the deadline check owns, and in
  the first cycle of a lookup unless no tag was owned in the cycle before
  (see Record pipeline). The return processor holds a lookup until it is
  taken.
- ``lookup_rsp`` follows the transfer by exactly one cycle. ``live`` is set
  when the tag is live, ``valid`` when it is also of the generation asked for,
  and ``rec`` is the record as read.
- An update applies to the record as its lookup read it. Only copies that the
  record showed expected and not yet returned may be set.
- ``update_ready`` is high while the update's lookup has been answered and
  the retirement queue has room, whatever the update holds.
- Retirements leave in the order they happen, at most one a cycle. The return
  processor must take them without waiting for its own updates, or an update
  that retires can wait for ever.

Meeting points
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - a lookup and a due deadline of one tag
     - The one that reads the record first owns the tag. A lookup that comes
       first holds the deadline until its update, which is honoured late. A
       deadline check that comes first retires the tag, and the lookup, held
       meanwhile, is answered not valid.
   * - a launch report and a lookup of one tag
     - The report waits while the return processor owns the tag, and the
       lookup waits while the report is applied.
   * - lookup, deadline check and launch report in one cycle
     - A lookup that waits is granted ahead of a launch report. A launch
       report granted for a cycle reads in it, and the deadline check waits.
   * - update and another write in one cycle
     - The update writes, and the deadline check, report or allocation waits
       one cycle.
   * - a retirement and an allocation
     - A tag is granted no earlier than the cycle after its retirement is
       taken.
   * - a lookup and the allocation of its tag in one cycle
     - The lookup reads the record before the allocation writes it, so it is
       answered not live, as the lookup of a free tag.
   * - the last retirement of a cycle and its closed event
     - The cycle completes two cycles after the retirement is taken or three
       after the closed event, whichever is later.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``ctrl``
     - in
     - ring settings, of which ``enable``, ``timeout_normal_ns`` and
       ``timeout_broken_ns`` are used
   * - ``now_ns``
     - in
     - system time
   * - ``epoch``
     - in
     - step epoch of the time base, which changes in the tick of a step
   * - ``step_keep``, ``step_epoch``, ``step_cycle``
     - in
     - the scheduler's record of the last step
   * - ``broken``
     - in
     - ring in broken mode, for the extension and the queue of a release
   * - ``detect``
     - in
     - ``RED_CTRL.DETECT``, for the extension of a missing return
   * - ``ready``
     - out
     - the clear after reset has ended
   * - ``alloc_valid/ready``, ``alloc``
     - in
     - ``bdc_tag_alloc_req_t``, one outstanding
   * - ``alloc_rsp_valid``, ``alloc_rsp``
     - out
     - ``bdc_tag_alloc_rsp_t``, no ready, two cycles after the transfer
       unless the write port, a full queue or a queued arrival report holds
       it
   * - ``report_valid/ready``, ``report``
     - in
     - ``bdc_launch_report_t``: index 0 from the builder, 1 and 2 from the
       muxes of copies P and S, served in turn
   * - ``lookup_valid/ready``, ``lookup``
     - in
     - ``bdc_tag_lookup_req_t``
   * - ``lookup_rsp_valid``, ``lookup_rsp``
     - out
     - ``bdc_tag_lookup_rsp_t``, no ready, one cycle after the transfer
   * - ``update_valid/ready``, ``update``
     - in
     - ``bdc_tag_update_t``, written in the cycle of the transfer
   * - ``retire_valid/ready``, ``retire``
     - out
     - ``bdc_tag_retire_t``, from one cycle after the write. ``lost`` marks a
       frame whose deadline passed, and a clear ``lost`` with no copy expected
       a frame that was not launched. ``no_tag`` marks a refused cyclic
       request.
   * - ``arrival_valid``, ``arrival``
     - in
     - ``bdc_arrival_t`` of each receive buffer, P then S, pulse
   * - ``start_valid/ready``, ``start``
     - in
     - ``bdc_tag_release_t`` of a forwarded frame that has started on the
       other port
   * - ``release_valid/ready``, ``release_frame``
     - in
     - ``bdc_tag_release_t`` of a non-cyclic frame released at the gate
   * - ``missing_valid``, ``missing``
     - out
     - ``bdc_event_t`` with ``EVENT_MISSING``, pulse, two cycles after the
       check of a due normal head with a copy missing and ``broken`` clear
   * - ``cycle_closed_valid``, ``cycle_closed``
     - in
     - ``bdc_cycle_event_t`` from the scheduler, no ready
   * - ``cycle_complete_valid``, ``cycle_complete``
     - out
     - number of the completed cycle, no ready
   * - ``tags_free``, ``tags_live``
     - out
     - tags in the free list and tags granted and not yet taken as retired
   * - ``bank_outstanding``
     - out
     - cyclic frames in flight per table bank
   * - ``idle``
     - out
     - ready, no tag in flight and every closed cycle complete
   * - ``deadlines_full``
     - out
     - pulse, one cycle after a deadline entry did not fit

Verification
------------

``bdc_tag_tracker_tb`` (``make test TEST=tag_tracker``) plays the builder,
both transmit muxes, the scheduler's closed events and the return processor
against its own model of the records, the free list, the four deadline
queues, the arrival marks and the cycles. The model predicts every grant (tag
and generation from its own free list), every lookup answer and record, and
the outcomes that each retirement may have. A lost retirement is allowed only
once the model's own queue head for the tag is due and its marks do not cover
the frame, and every allowed retirement must come within 20 µs. The testbench's gate releases each non-cyclic frame a few cycles after
its grant, and every refused cyclic request must retire exactly once as not
launched, with its slot, cycle and bank. Cycle completions are checked for order, for the closing condition and
for a lag of at most 16 cycles. The phases cover random traffic in normal and
broken mode with complete, partial, late and forwarded copies and stale
generations, the deadline extension, deadlines out of order after a timeout
is lowered, every tag granted with the last 16 only to non-cyclic frames,
cycles that close late or whose frames return out of order, the pipeline
model's counterexamples (two copies of one tag back to back, a deadline that
falls due during a lookup, a forwarded frame whose launch deadline passes),
the message model's ``ARRIVAL_HOLD`` (a copy stored before its frame's
deadline holds the frame, which retires complete when the copy is taken
after the deadline and lost when the copy is dropped), a stale mark (the S
copy of a tag is marked once, the tag comes round to the same generation 16
allocations later with every other tag in flight, and the new frame's S copy
never comes, so it must retire lost at its deadline),
launch reports that meet a lookup, every changer offered at once and at full
rate, heavy backpressure on every port, a reset in mid-traffic with an
allocation offered in the first cycle after it, and time steps of +40 µs,
+300 µs, +1 s and −40 µs with a 25 µs normal timeout. At each step a frame in
flight either returns 10 µs after its launch and must retire complete, or
never returns and must retire lost 25 µs after its launch, and a frame
requested after the step with the old epoch and time must retire not
launched. A later phase steps by −40 µs after a frame of a cycle before the
step cycle was built, with its copy returning 45 µs after that, and the
frame must retire complete, because its deadline is taken again from its
launch time in the new time. A further phase steps by −40 µs after a frame of
the step cycle was built, which both muxes report not launched 35 µs after
its launch time, and the frame must retire not launched with no missing
return. The last phase steps by +2,505,382,454 ns, which keeps frames,
after a frame of the step cycle was built whose only copy never returns.
The frame must retire lost within 1 µs of its first deadline. In the first
round a frame launched after that deadline, whose copy never returns
either, must retire lost within 1 µs of its own deadline, so the normal
queue is not held. In the second round the ring breaks before the first
deadline, and the extension from the same launch time must retire the
frame lost within the same 1 µs. The model keeps its deadlines in time that the steps do not move. The testbench counts the takes
of other changers while a report or a start is offered and fails past four.
It also runs the checkers of the formal proofs for the turn of the changers
and for the piece rules on its tracker. The formal proofs are described in
"Formal proofs".

Known limits
------------

- A non-cyclic frame has no deadline until its release, so a tag granted to a
  frame that is never released and never reported stays live.
- Steady time keeps the offsets of the last four epochs. A frame whose
  extension is set after four or more further steps is shifted by the offset
  of the current epoch instead of its own, so that deadline can be early or
  late by the sum of the steps since its launch.
- ``deadlines_full`` carries no tag, and the error record is left to the ring.
- A kept frame's deadline is taken again only when its old one is due and
  only while its epoch is the one before the last step, so a frame that meets
  two steps keeps the deadline of its first epoch. Such a frame is not
  launched, so only its not-launched reports retire it. The formal proofs tie
  ``step_keep`` low, so the taking again is checked in simulation alone.
- A frame whose deadline was taken again and whose extension is set after a
  further step is extended from its launch time shifted by the offset of the
  epoch of the refresh. After a first step forward of 2\ :sup:`31` ns or
  more that extension can read as ahead and hold the extension queue.
- The testbench drives arrival reports at the highest rate a port gives, the
  clear after each reset included, each with a generation eight away from
  its tag's present one, and starts of handed-off frames, but no ``detect``.
  Its model keeps the marks, so it predicts the held state, but only the
  directed phases send reports that cover a frame. A mark of a forwarded
  frame's piece and a mark with hop count N are not among them.

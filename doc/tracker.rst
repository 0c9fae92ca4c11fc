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

Records and free list
---------------------

The records sit in one ``bdc_ram_1r1w`` of ``Cfg.tags`` words. A word holds
``bdc_tag_rec_t`` with the tag's live bit, its generation, whether the frame
was extended, and the serial number of its current deadline entry.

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
answered with ``ok`` clear and changes nothing.

Record pipeline
---------------

Every change to a record is a read of it followed by a write. A tag is owned
from the read until the write, and while it is owned no other operation reads
it. The return processor owns a tag from its lookup to its update, a launch
report and the deadline check each from their read to their write. The read
port serves a lookup first, then the deadline check, then a launch report.
The write port serves an update first, then the deadline check, then a launch
report, then an allocation, and a write that loses waits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Effect
   * - allocation
     - writes the record, live, with the request's fields, the generation from
       the free list and nothing returned, and queues the launch deadline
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
       deadline.
   * - deadline check
     - discards a head that is not the tag's current entry, leaves a head that
       is not due, and moves or retires the frame of a due head
   * - retirement
     - clears the live bit and pushes ``bdc_tag_retire_t`` into a queue of four
       towards the ``retire`` port

Deadlines
---------

Deadlines are kept in four queues, each a ``bdc_fifo`` behind a two-stage
adder that forms the deadline in 32-bit halves.

.. list-table::
   :header-rows: 1
   :widths: 18 22 42 18

   * - Queue
     - Set at
     - Deadline
     - Entries
   * - normal
     - allocation, ``broken`` clear
     - launch time + ``timeout_normal_ns``
     - ``Cfg.tags``
   * - broken
     - allocation, ``broken`` set
     - launch time + ``timeout_broken_ns``
     - ``Cfg.tags``
   * - extension
     - due normal head while the ring is broken
     - launch time + ``timeout_broken_ns``
     - ``Cfg.tags``
   * - forwarding
     - update with ``forwarded`` set
     - time of the update + ``timeout_broken_ns``
     - 2 x ``Cfg.tags``

An entry holds the tag, its generation and a 16-bit serial number, which the
record keeps for its current entry. The head of each queue is compared with
the time in 32-bit halves, so its due flag settles two cycles after the head
changes. The check reads a head's record when the head is new, when its
record has been written since the last check, or when it is due. A head whose
tag is not live, or whose generation or serial differs from the record's, is
discarded. A due head of the normal queue whose frame has not been extended
moves the frame to the extension queue when ``broken`` is set. Any other due
head retires its tag lost.

An entry that does not fit its queue is not set. A cyclic request whose launch
entry does not fit is answered with ``ok`` clear and ``deadlines_full`` pulses.
A non-cyclic request waits until its entry fits. A frame whose extension or
hand-off entry does not fit retires lost at once and ``deadlines_full``
pulses.

Cycles and banks
----------------

The tracker counts the cyclic frames in flight per cycle, in 32 counters
addressed by the low bits of the cycle number, and per table bank. A frame is
counted from its allocation response until its retirement is taken at the
``retire`` port. A cycle completes when the scheduler has closed it
(``cycle_closed``) and its counter is zero, and ``cycle_complete`` pulses with
its number two cycles after the last of the two. Only the oldest incomplete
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
  ``complete`` and ``forwarded`` clear releases the tag and changes nothing.
- At most two lookups are outstanding. ``lookup_ready`` is low for a tag that
  the return processor, a launch report or the deadline check owns.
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
     - The lookup reads, and the others wait.
   * - update and another write in one cycle
     - The update writes, and the deadline check, report or allocation waits
       one cycle.
   * - a retirement and an allocation
     - A tag is granted no earlier than the cycle after its retirement is
       taken.
   * - the last retirement of a cycle and its closed event
     - The cycle completes two cycles after the later of the two.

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
   * - ``broken``
     - in
     - ring in broken mode, for the extension
   * - ``ready``
     - out
     - the clear after reset has ended
   * - ``alloc_valid/ready``, ``alloc``
     - in
     - ``bdc_tag_alloc_req_t``, one outstanding
   * - ``alloc_rsp_valid``, ``alloc_rsp``
     - out
     - ``bdc_tag_alloc_rsp_t``, no ready, two cycles after the transfer
       unless the write port or a full queue holds it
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
       a frame that was not launched.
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
     - pulse when a deadline entry did not fit

Verification
------------

``bdc_tag_tracker_tb`` (``make test TEST=tag_tracker``) plays the builder,
both transmit muxes, the scheduler's closed events and the return processor
against its own model of the records, the free list, the four deadline queues
and the cycles. The model predicts every grant (tag and generation from its
own free list), every lookup answer and record, and the outcomes that each
retirement may have. A lost retirement is allowed only once the model's own
queue head for the tag is due, and every allowed retirement must come within
20 µs. Cycle completions are checked for order, for the closing condition and
for a lag of at most 16 cycles. The phases cover random traffic in normal and
broken mode with complete, partial, late and forwarded copies and stale
generations, the deadline extension, deadlines out of order after a timeout
is lowered, every tag granted with the last 16 only to non-cyclic frames,
cycles that close late or whose frames return out of order, the pipeline
model's counterexamples (two copies of one tag back to back, a deadline that
falls due during a lookup, a forwarded frame whose launch deadline passes),
launch reports that meet a lookup, heavy backpressure on every port, and a
reset in mid-traffic with an allocation offered in the first cycle after it.
The formal proof is described in "Formal proofs".

Known limits
------------

- Arrival reports from the receive buffers are not taken. A copy therefore
  counts only when the return processor updates it, so a stored copy that
  waits for its cycle past its deadline is declared lost.
- The extension when ``DETECT`` is set and the due head is itself the missing
  return is not made, and the forwarding deadline at the start of a forwarded
  frame is not set, because neither has a port yet.
- ``deadlines_full`` carries no tag, and the error record is left to the ring.

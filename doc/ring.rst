Ring transmit path
==================

Each ring launches its cyclic frames through three units. ``bdc_sched`` holds
the frame table, keeps the cycle boundaries and paces the frames, issuing a
build request a programmed lead time before each launch. ``bdc_frame_builder``
takes a tag from the tracker, assembles the frame from the descriptors and the
output image into the ring's transmit frame memory, and hands it to the
transmit muxes. One ``bdc_tx_mux`` per port streams the frame to its MAC,
turns the MAC's reports into launch reports and holds the acyclic gate of the
port.

Every unit runs on the core clock ``clk`` with the asynchronous reset
``rst_n``. Every valid/ready pair transfers on a cycle with both high, and a
sender holds its valid and payload until the transfer. A response marked
"no ready" below is presented for one cycle and must be taken.
All times are system time in nanoseconds.

Scheduler
---------

``bdc_sched`` keeps the run control, the merge of the two lists, the lead
point and the cycle events. Its stages are modules of their own:
``bdc_sched_table`` (banks, commit check, gap and copy), two
``bdc_sched_cursor`` (one walk per list), ``bdc_sched_anchor`` (the boundary
search after a time step), ``bdc_sched_request`` (count conversion and
request queues) and ``bdc_sched_gate`` (the next launch of each port, with one
``bdc_sched_launches`` queue per port).

Frame table
~~~~~~~~~~~

The table has 64 slots (``bdc_slot_t``) and 512 datagram descriptors
(``bdc_desc_t``) in each of two banks, the active bank that the pacer runs
from and the shadow bank that the registers edit. The bank is the top address
bit of every table array. ``bdc_sched_table`` holds the arrays, the commit
check, the swap and the copy.

Every reader has its own copy of the arrays, and a write updates all copies
in the same cycle. The slot array has four copies (fast list, slow list,
builder, return processor) and the descriptor array two (builder, return
processor). The copies cost area, but give each read port a fixed latency of
one cycle with no arbiter and no search, and keep the pacer's reads off the
ports that the builder and return processor need at line rate. Each copy is a
``bdc_ram_1r1w`` behind the RAM wrapper, so writes never block a read.

The return processor's copy is shared with register reads and with the
commit engine, in that order of priority. Register reads wait in a queue of
two, so the table port's ready comes from a register. Register writes, the
clear and the copy never meet, because the registers refuse table accesses
while ``BUSY`` is set.

Table requests
~~~~~~~~~~~~~~

The registers reach the table through one valid/ready port
(``bdc_table_req_t``). ``active`` selects the active bank for a read, which
only the enable check uses; every other read and write goes to the shadow.

============  =====  ==========================================================
Kind          Write  Effect
============  =====  ==========================================================
``SLOT``      0, 1   read or write slot ``index``
``DESC``      0, 1   read or write descriptor ``index``
``COMMIT``    1      start the check of the shadow bank
``CLEAR``     1      zero slot ``index`` (below 64) and descriptor ``index`` of
                     the shadow bank, or of the active bank with ``active``
============  =====  ==========================================================

The register block clears both banks after reset with 1,024 ``CLEAR``
requests, the shadow bank first.

Commit
~~~~~~

A commit sets ``BUSY`` and ``PENDING`` and starts the engine. The engine
first forms the slow cycle length from ``fast_cycle_ns`` and
``slow_multiple`` of the settings in force, by shift and add in 16-bit halves.
It then reads every slot of the shadow and, for each valid slot, its
descriptors, and sets one flag per rejection reason of "Interface", section
Table commit. The first reason in the order of that table is reported. One
flop per descriptor marks the descriptors read so far in the check, and a
descriptor read a second time sets the ``OVERLAP`` flag. Each valid slot's
offset and time on the wire go into a launch list of its class, which the
order check keeps sorted.

When the check passes, the engine merges the fast list, repeated in each fast
cycle of the slow cycle, with the slow list, and keeps the longest interval
from the end of a frame (its time on the wire, gap included) to the launch of
the next, with slot 0 of the next slow cycle as the last launch. Overlapping
frames give no interval. This is the new ``RING_GAP``. The engine then raises
``swap_ready``.

A stopped pacer takes the new bank at once. A running pacer takes it at the
first build request of a slow cycle (slot 0 at a slow boundary) after
``swap_ready``. That request carries the new bank, ``PENDING`` clears,
``ACTIVE_BANK`` turns and ``RING_GAP`` takes the new value. The walk bank then
turns and both cursors start again at that boundary, the fast one after
slot 0, which takes about ten cycles, so a frame whose lead point lies within
some 20 ns after slot 0's is requested that much later. Every build request
carries the bank it was walked from, and the builder records it in the tag,
so the return processor reads each frame's own bank.

The old bank stays ``BUSY`` until no request issued before the swap is
unresolved in the scheduler and the tracker reports none of its frames in
flight (``bank_idle``). The engine then copies the active bank into it, one
entry a cycle when the return processor does not read, and clears ``BUSY``,
which raises ``table_event``. A rejected commit clears ``BUSY`` and
``PENDING`` at once and also raises ``table_event``.

The engine keeps the fast cycle and slow multiple that the active gap was
computed with. While it is idle and either setting differs, it runs the same
walk and gap merge on the active bank and writes the result to ``RING_GAP``
alone, without a swap, a copy or a change of ``BUSY`` and the rejection
fields. A commit written during that run sets ``BUSY`` and ``PENDING`` and is
held until the run ends, and its check then starts with the settings of that
moment.

The check takes two cycles a slot read and four a descriptor, and the gap
merge eight cycles for each frame of the slow cycle. A table of 64 fast slots
with a slow multiple of 3 is checked in about 2 µs. A commit whose check ends
after the first request of the next slow cycle swaps at the slow cycle after.

Slot 0 is the system frame. It launches at offset zero of every fast cycle,
and only its valid bit and descriptor range are used. Every other valid slot
belongs to the fast or the slow list by its class. The commit check keeps
each list sorted by offset in slot index order. The pacer checks the order
again as it walks the list: a slot whose offset is not above the last slot
taken from its list, or is not below its cycle length, is skipped and flagged
with ``table_error_valid`` and the slot index. A committed table can only
raise this for a slow slot at offset zero, which the check accepts and which
would collide with slot 0.

Cycles and pacing
~~~~~~~~~~~~~~~~~

The scheduler sees ``ctrl.enable`` through a register, one cycle late, so
that its control logic and queues do not depend on the settings within the
cycle. When the registered enable rises, the scheduler takes ``start_ns``,
``fast_cycle_ns``, ``slow_multiple`` and ``lead_ns`` from the ring settings,
and later changes are ignored until the ring is enabled again. It first adds
up the slow cycle length, one fast cycle a step (``slow_multiple`` steps).
Fast boundary k lies at ``start_ns`` + k x ``fast_cycle_ns`` and every
``slow_multiple``-th fast boundary, starting with boundary 0, is also a slow
boundary. ``bdc_sched_anchor`` (see Time steps) then finds, with no margin,
the first slow boundary whose lead point is not before the time of its start,
a few cycles after the enable, together with its grid index k, which becomes
its cycle number. With ``start_ns`` ahead of the enable by more than
``lead_ns`` this is boundary 0. The lists start there, and later boundaries
are kept by accumulation. The search takes 97 cycles, so a boundary whose
lead point lies that close after its start is requested that much late.

Each list is walked by its own cursor, one slot a cycle, with the launch time
(boundary plus offset) and the lead point (launch time minus ``lead_ns``)
computed in 32-bit halves. A merge passes the two cursors' frames on in order
of launch time, the fast list first on a tie. A frame is requested when
system time reaches its lead point. Its launch count comes from
``bdc_time_to_count`` on the transmit map (``tx_map``) of that cycle, eight
cycles later, because the request and the map are registered before the
conversion. The
copies, broken flag and step epoch are taken from ``launch_copies``,
``broken`` and ``epoch`` at the lead point. A frame whose launch count has no
valid conversion is still requested, with ``no_count`` set, and flagged with
``launch_unmapped``. The builder retires it as not launched, so it resolves
and counts in its cycle like every other request. A frame withdrawn by a
disable (Cycle events) is requested in the same way, without the flag.

Every frame carries the number of the fast cycle in which it launches, slow
frames included.

Time steps
~~~~~~~~~~

The time base changes ``epoch`` in the cycle in which ``now_ns`` first shows
a step or load. The scheduler registers ``epoch`` and, on a change seen while
it runs, keeps ``now_ns`` of that cycle, the first value of the new time.
Requests made before the step carry the old epoch. The scheduler records the
step in ``step_epoch`` (the epoch before it), ``step_cycle`` (the cycle of
the last boundary requested, which is the step cycle) and ``step_keep``, one
cycle after ``epoch`` changes. ``step_keep`` is set then when the ring had a
grid, and cleared three cycles later when the new boundary would lie before
the step cycle's own (below). A request of the old
epoch for a cycle before the step cycle is then kept: the builder builds it,
its launch queue converts its launch time in the new time, and the mux starts
it at its decision point in the new time. The builder, the launch count and
the tracker's deadline check all judge this with ``kept_over_step`` of the
package. The builder drops every other request of an old epoch that it still
holds, and the mux drops those handed to it and not yet started. Both compare
``epoch`` one cycle late, to meet the record. A kept frame whose launch time
has passed, or is too close, is dropped by the builder's deadline, dropped by
its mux when its launch time comes before its count (Transmit mux), or
reported late by the MAC.

A kept frame launches before the step cycle's boundary. The new boundary is
the first grid point at or after the first value of the new time plus
``lead_ns`` and 1,024 ns, so it lies at or after the step cycle's boundary
exactly when the boundary before that one lies below this target. The
scheduler records each boundary it requests, and two stages subtract the fast
cycle, ``lead_ns`` and 1,024 ns from it (a negative floor keeps). Two cycles after
the step it compares the time kept at the step with this floor, and one
cycle later clears ``step_keep`` when the time is not above it. Until then
``step_keep`` stands, which is harmless because the launch count has no count
for a frame of an old epoch in the first eight cycles of a new one, and the
search of the new boundary waits for the decision.

The cycle still open at the step (between the request of its boundary and
the choice of the next) is then recorded. The merge goes on taking the items
of that cycle up to the next fast boundary, and requests each at once,
whatever its lead point, with the epoch before the step and no need of a
valid launch count. The builder takes a tag for each and drops it, so the
slot retires not launched with zero inputs through the tracker's usual path.
These requests go through the request queue of four like any other, so the
recording lasts as long as the builder takes to drop all but the last four.
When the next boundary reaches the head of the merge, the pacer stops: both
cursors are stopped and emptied, the item waiting for its lead point is
dropped, and the launches of the step cycle, the youngest of each launch
queue, are taken out of it. The launches of earlier cycles stay, because
those frames launch in the new time and the acyclic gate must not release a
frame into them. When ``step_keep`` is clear, every launch of the queue is
taken out, because none of those frames is launched and a launch left in
the queue would hold the gate's next launch past the new grid's first.

``bdc_sched_anchor`` then finds the new boundary. It adds ``lead_ns`` and a
margin of 1,024 ns to the time kept at the step, subtracts ``start_ns``,
and takes the result modulo the slow cycle and that rest modulo the fast
cycle, each by restoring division one bit a cycle (64 and 24 cycles). The
divider takes the slow cycle as 24 bits and the fast cycle as 20 bits, which
is enough for the longest cycles that ``ENABLE`` accepts. The first fast
boundary at or after the target and its position in the slow cycle follow
from the two rests, and so does the next slow boundary. A target before
``start_ns`` gives ``start_ns`` itself. The search takes 97 cycles from its start to the new
boundary, which the margin covers when the step cycle is recorded within
about 380 cycles. A longer recording only makes the first requests of the new
time late.

The fast cursor starts again at the new boundary, with slot 0, and the slow
cursor at the next slow boundary. The new boundary's cycle number is one above
that of the last boundary requested before the step, and the slow position is
set from the search. A cycle closes only while it is open, that is, between
the request of its boundary and the choice of the next one, so the cycle in
progress at a step closes once, when the new boundary is chosen, and is not
closed again when a boundary chosen before the step is chosen once more. The
launch queues count the requests still untaken at the search start apart, so
a disable later takes back only launches of the new time. While a step is
handled, from the step until the cursors start again, ``next_launch_valid`` is
low on both ports, so the acyclic gate stays closed.

The output image swaps between the last image read of one cycle and the first
of the next. Slot 0's request and the swap event of a cycle are therefore
held until every earlier request has been reported done by the builder
(``build_done``). They are late only when the builder is still busy with an
earlier frame at the lead point.

Cycle events
~~~~~~~~~~~~

Both events carry ``bdc_cycle_event_t`` and have no ready.

=======================  ==========================================================
Event                    Meaning
=======================  ==========================================================
``cycle_swap``           The lead point of fast boundary k has passed and every
                         earlier request is done. ``cycle`` is k and
                         ``slow_boundary`` is set when k starts a slow cycle.
                         This is the swap point of the output image.
``cycle_closed``         The pacer has passed the last frame of cycle k and every
                         request of it is done, so each has a tag or has been
                         reported without one. ``slow_boundary`` is set when k is
                         the last fast cycle of its slow cycle. Cycle k closes
                         after the swap of k and before the swap of k+1.
=======================  ==========================================================

When the ring is disabled, the scheduler requests no further frame at its
lead point. The requests already made are passed on as usual. If a cycle is
open, the cursors walk on to its next fast boundary, and each frame before it
is requested at once with ``no_count`` set, so the builder retires it as not
launched and no slot of the last cycle keeps the data of the cycle before.
Such a request raises no ``launch_unmapped`` and takes no place in the launch
queues. The run ends once the builder has taken every request. The scheduler
then waits until the builder has reported each of them as done, gives a
closed event that was still waiting, and closes the cycle in progress (the
cycle of the last swap) with ``slow_boundary`` set, because its slow cycle
ends with it. A ring
disabled before its first swap closes nothing. The ``draining`` output is set
from the first disabled cycle until then, and keeps ``DRAINING`` of
``RING_STATUS`` set. A ring enabled again during the drain starts its run only
once the drain has ended and no count conversion of the old run is in
flight, because their done pulses and responses would otherwise be counted
in the new run and hold its first boundary.

The return processor fills the oldest incomplete cycle. During a run that
fill cycle follows the input swaps, and it starts at the cycle of the first
swap of each run. That swap is taken even while acyclic or DC engine frames
hold tags, because an enable is accepted only once nothing of the earlier
run is left. A later swap sets the fill cycle only while the ring is quiet
(the tracker idle and no completion or input swap pending).

Next cyclic launch
~~~~~~~~~~~~~~~~~~

For each copy port, ``next_launch_ns`` is the earliest launch that has been
requested for that port and whose time has not yet passed. When there is none,
it is the launch time of the frame waiting for its lead point, for either port,
because its copies are only fixed at the lead point. ``next_launch_valid`` is
low while no frame is known, which closes the gate. The launch queues are
kept when the ring is disabled, because the frames that the builder has
already taken are still launched. Each port counts the launches it holds
whose requests the builder has not yet taken. These are the youngest of the
queue, and in the first cycle after a run ends the queue's write pointer is
moved back over any left, so a dropped request never holds the gate. A
request withdrawn by a disable is never queued. A disabled ring
reports the head of its queue while it holds a launch, and otherwise the
later of ``start_ns`` and the system time plus ``lead_ns`` of the settings,
from the second cycle after ``ctrl.enable`` falls. The sum and the compare
take three cycles, which only makes the value earlier. In the two cycles
before, it still shows the last enabled value, which can only keep the gate
closed. Both outputs leave through registers. The gate is closed from the second enabled cycle until a launch is
known. In the first enabled cycle the gate still sees the disabled
ring, which is the same as a frame released in the last disabled cycle. The value is never later than the true next launch
on the port, because frames are requested in order of launch time, and may
lag the time by up to three cycles.

Ports
~~~~~

===========================  =====  ================================================
Port                         Dir    Use
===========================  =====  ================================================
``ctrl``                     in     ring settings (``bdc_ring_ctrl_t``)
``now_ns``                   in     system time
``tx_map``                   in     transmit map of the ring's P port
``launch_copies``            in     copies of a frame requested now
``broken``, ``epoch``        in     recorded in each build request, and a new
                                    ``epoch`` starts a search for the boundary
``step_*``                   out    the last step: epoch before it, step cycle,
                                    and whether it keeps the earlier cycles
``table_req_*``              in     register access, valid/ready, ``bdc_table_req_t``
``table_rsp_*``              out    register read data, one cycle after the
                                    transfer, no ready
``build_read_*``             in     builder read, ``bdc_table_read_t``, always ready
``build_data_*``             out    ``bdc_table_rsp_t`` one cycle after the read
``return_read_*``            in     return processor read, always ready
``return_data_*``            out    ``bdc_table_rsp_t`` one cycle after the read
``build_req_*``              out    build requests, valid/ready, ``bdc_build_req_t``
``build_done``               in     pulse per build request done by the builder
``cycle_swap_*``             out    swap event, no ready
``cycle_closed_*``           out    closed event, no ready
``next_launch_valid``,       out    per copy port, for the acyclic gate
``next_launch_ns``
``table_error_*``            out    slot out of order or out of its cycle, pulse
``launch_unmapped``          out    launch without a valid count, pulse
``draining``                 out    the builder holds requests of the last run
``grid_valid``,              out    first boundary after a step and its position
``grid_ns``,                        in the slow cycle, pulse, to the sync outputs
``grid_position``
``bank_idle``                in     per bank, no frame of it in flight (tracker)
``table_bank``, ``_busy``,   out    ``RING_TABLE_STATUS`` fields and ``RING_GAP``
``_pending``, ``_reason``,
``_rejected``, ``_gap``
``table_event``              out    commit ended or rejected, pulse
===========================  =====  ================================================

The table port is ready unless two register reads wait. A read response
comes at least two cycles after the transfer and holds only the slot or the
descriptor, by the kind of the read, and zero in the other field.

Timing
~~~~~~

A build request leaves the scheduler 12 to 13 core cycles (at most 27.1 ns)
after system time reaches its lead point: two cycles for the split compare,
eight for the count conversion with its registered request and two for the
queues. Every sum in the
cursors is split into 16-bit halves over two stages, and every other sum and
compare of the scheduler is at most 32 bits between registers. Up to four requests
can wait for the builder. With more waiting, the pacer stops and later
requests are late. Each port queue holds 30 requested launches, so
``lead_ns`` must stay under 30 minimum frames (20 us).

Frame builder
-------------

The builder works through its build requests in order, in four stages that
overlap across frames: tag allocation with the slot read, descriptor fetch,
image line requests and frame assembly. Assembly writes 32 bits a cycle into
the transmit frame memory (``Cfg.tx_memory_bytes``, 2,048 words), which
covers back-to-back minimum frames on both ports of the ring many times over.

Each request first sends one ``bdc_tag_alloc_req_t`` (kind cyclic, slot,
cycle, bank, launch time, epoch, expected copies, broken) and reads the slot.
A response without ``ok`` gives no frame. The builder then reports one
``bdc_launch_report_t`` per copy with ``no_tag`` set and ``launched``
clear. A request with ``no_count`` set takes its tag but builds nothing and
fetches no descriptor. It is reported once per copy with ``launched``,
``late`` and ``aborted`` clear, and the tracker retires the tag as not
launched.

A frame is written whole from a word boundary, and frames follow each other
round the memory with wrap-around. Assembly starts only when 379 words (a
1,514-byte frame) are free. It writes the Ethernet and fieldbus header with
copy P and hop count zero, each datagram header, the output bytes from the
image at any byte alignment, zero for every input byte and WKC, and zero
padding to 60 bytes. The header word holding the area length is written again
at the end, once the length is known. A frame that grows past 1,514 bytes is
not written past that point, is not launched, is reported with ``aborted``
set and is flagged by ``frame_too_long``.

A frame must be complete 256 ns before its launch time, which covers the
transmit mux, the MAC FIFO and the clock crossing. The builder forms this
deadline when it takes the frame and compares it with ``now_ns`` every cycle,
and it also compares the frame's epoch with ``epoch``. A frame whose deadline
passes, or whose epoch is no longer the current one, is dropped as soon as
this is seen: no further word of it is written, its remaining descriptors and
the image lines already requested for them are taken without being written,
a whole line a cycle, and a frame that had not yet found room in the memory
does not wait for it. A dropped frame is not launched. It is reported with
``late`` set, one report per copy, with its tag, and the tracker retires the
tag through its normal path. Otherwise the
builder writes one ``bdc_launch_t`` to each mux in the frame's copies, with
the frame's epoch. Every request ends with one ``build_done`` pulse, in
request order, after its image reads.

The launch queue of each copy converts the launch time of its head through
``tx_map`` again on every cycle (``bdc_launch_count``) and gives the mux the
answer to the request of eight cycles before, with ``count_valid`` set. The
count handed to the MAC is therefore about 20 ns older than the hand-off, and
a rate change before then reaches it. While the map is not valid the head
keeps the last count converted for it, or the count of its request, until the
epoch changes. A head that has neither in the present epoch has
``count_valid`` clear. The conversion answers only for a time within 2^17 ns
of the map's anchor, which lies near the present time, so a kept head
further away than that has no count. One ahead of the time gets its count
as its launch comes near, and one behind it never does.

The time datagrams of a system frame hold the egress time of the P copy: the
system time of the launch count of its request on ``tx_map``, plus 64 ns to the first byte
after the SFD and ``tx_latency`` of P, rounded to ns. The builder computes the
egress time of the S copy in the same way with ``tx_latency`` of S and hands
it to the muxes in ``secondary_egress_ns`` of ``bdc_launch_t``.

The memory space of a frame is freed when every copy has been released by
its mux. Each mux releases its frames in order, so a count of releases per
port is enough.

=============================  =====  ==============================================
Port                           Dir    Use
=============================  =====  ==============================================
``ring``                       in     ring index, sent in the tag word
``ctrl``                       in     addresses and EtherType
``now_ns``                     in     system time, for the launch deadline
``epoch``                      in     step epoch, against that of each request
``step_*``                     in     the last step, from the scheduler
``tx_map``, ``tx_latency``     in     transmit map and the latency of each copy's
                                      port, for the launch counts and egress times
``time_dgs``, ``ref_address``  in     time datagrams in the system frame
``build_req_*``                in     build requests, valid/ready
``build_done``                 out    pulse per request done
``tag_req_*``                  out    tag allocation, valid/ready
``tag_rsp_*``                  in     allocation response, no ready
``table_read_*``               out    slot and descriptor reads, valid/ready
``table_data_*``               in     read data, no ready
``image_req_*``                out    output image line reads, valid/ready
``image_rsp_*``                in     line data, no ready
``launch_valid/ready/launch``  out    one ``bdc_launch_t`` port per copy
``report_*``                   out    frames not launched, valid/ready
``frame_read_*``               in     one memory read port per copy, word address
``frame_data_*``               out    read data one cycle after the transfer
``frame_release``              in     pulse per copy of a frame streamed or dropped
``frame_too_long``             out    pulse per frame past 1,514 bytes
=============================  =====  ==============================================

The units around the builder must keep these rules.

- The tracker answers each accepted allocation with exactly one response, at
  least one cycle after the request and in order. Only one allocation is
  outstanding at a time.
- The table answers a read exactly one cycle after it is accepted.
- The image memory reads the front bank of the output image and answers every
  read in request order, at any latency, with no ready. The builder never has
  more than eight reads outstanding. A swap applies to reads accepted after the
  swap event.
- The two memory read ports are served round robin, one word a cycle in all.

Transmit mux
------------

The mux takes one launch at a time and reads its words from the frame memory,
at most four ahead of the MAC. Each word goes to the MAC as ``bdc_mac_tx_t``
with the launch count, ``timed`` set and a sequence number as ``id``. The mux
of the S port sets the copy bit of the tag word (bit 14 of bytes 14-15) and,
in a system frame with time datagrams, writes ``secondary_egress_ns`` into
the time of both datagrams (bytes 32-39 and 52-59). The frame's memory is
released as soon as its last word has been read, because the words then sit
in the mux and the MAC FIFO.

A cyclic launch is started 256 ns before its launch time, or later once
``count_valid`` is set, and its words carry the count of that cycle. The
start is decided one cycle ahead from the mux's registered state and the
launch seen in that cycle, so ``launch_ready`` comes from a flop. The
builder holds a launch until it is taken, which this relies on. No start is
decided while the gate gives or holds an open answer (below), which delays
a launch by at most three cycles. A launch
that the mux marks at its start (below) does not wait for the count. A launch
with ``stale`` set was built before a step for the step cycle or a later one.
It is taken at once, without waiting for that point, as soon as no frame is
being read, released without a read and reported with ``launched`` clear and
``late`` set. It never counts in the busy-until time. The mark is set by the
launch queue two cycles after a step and registered again in the mux, and
``count_valid`` stays clear for a launch of an old epoch until a count of the
new time is known, so none starts on the new time with a count of the old.
The launch queue takes the count and ``count_valid`` from flops, so in the
cycle in which the epoch changes they still follow the previous epoch. The
mux decides no start in that cycle, because its shift of the new epoch is
valid only three cycles later, and from the next cycle on no count of the
previous epoch is valid. A launch whose
launch time comes while ``count_valid`` is still clear is dropped in the same
way four cycles after that time, and reported with ``late`` set only where
the port sends this copy in the present mode, as the MAC reports a copy that
reaches it late. The stale mark of a step reaches the mux three cycles after
the epoch changes, no later than that drop, so a frame of the step cycle
whose launch time lies before the new time is still dropped as stale.

The MAC reports its frames in order. Each report is matched to its frame by
``id`` and turned into a ``bdc_launch_report_t`` with the frame's tag, slot and
cycle, the port's copy, ``launched``, ``late``, ``aborted`` and the SFD count.
The MAC's reports have no backpressure, so the mux takes every one of them
(``mac_report_ready`` is held high) into a queue of eight, which is as deep as
its queue of frames handed to the MAC and not yet reported. A stalled
``report_ready`` therefore delays the launch reports but loses none of them.

While the MAC's ``tx_domain_ready`` is low the mux sends nothing to the MAC
and empties its word queue. The mux takes ``tx_domain_ready`` through a flop
and sees a transmit reset one cycle late, in which cycle the MAC itself
refuses every word. The MAC reports none of the frames that its
transmit FIFOs held, so every frame after the last MAC report is marked, and
so is every launch that the mux takes while the transmit side is not ready.
A marked frame is still read from the frame memory and released, but never
reaches the MAC, and is reported with ``aborted`` set in its place among the
reports, exactly once. A frame cut by the reset is marked in the same way, and
the first word after the reset is the ``sof`` of a new frame. The acyclic gate
answers closed while ``tx_domain_ready`` is low, so acyclic frames wait at the
gate through a transmit reset.

After a transmit reset the transmit count restarts. The mux marks every
launch whose time is earlier than the last cycle of the reset plus
``lead_ns``, because its lead point lay before the end of the reset, which
"Interface" (Transmit reset) gives as not launched although its count is now
converted again at the hand-off. This cutoff is held in the mux's steady time
(``bdc_steady_time``, a 32-bit time that a step or load does not move), so it
stays the same instant across a step. Each cycle it is brought back to the
present epoch with the epoch's shift and compared with the low half of the
launch time. No launch is marked while no shift is valid, which lasts three
cycles after a step, and the cutoff is dropped once it lies 2^30 ns behind
the steady time, so it never wraps into the future.

The mux has a source select in which only the cyclic source is wired. The
acyclic and forwarding sources join it there.

Acyclic gate
~~~~~~~~~~~~

The mux keeps the port's busy-until time, in its submodule
``bdc_tx_mux_gate`` together with the gate's decision pipeline. A cyclic launch moves it to the
later of itself and the launch time, plus the frame's wire time. A committed
acyclic frame moves it to the later of itself and the time of the commit,
plus the frame's wire time. The wire time of a frame of n bytes without FCS is
(max(n, 60) + 24) x 8 ns, which counts the FCS, the preamble with SFD and the
gap.

The busy-until time is held in steady time, so it marks the end of the
port's frame as the same instant across a step or load. A launch time is
taken into steady time with the shift of the cycle in which its start was
decided, and the time of a commit with the present shift. An assertion
checks that a launch starts only with a valid shift, which the mux ensures
by deciding no cyclic start while no shift is valid. A commit in the three
cycles after a step, when no shift is valid, is based on the steady time
plus 8 ns, which lies after the instant of the commit. After a core reset
the gate takes no commit until the steady time runs (three cycles). The
update takes four cycles, each with at most one 32-bit add: the base into
steady time, the signed distance from the busy time, the later of the two,
and the wire time added. The busy time is dropped as passed once it lies
2^30 ns behind the steady time, so it never wraps into the future. For the
decision it is brought back to the present epoch with the present shift and
taken as a distance from now, as is ``next_launch_ns``, so both compare in
system time. No gate answer is open while no shift is valid.

A request (``gate_req_valid`` with the frame length) is answered
``gate_rsp_open`` exactly five cycles later, from the values sampled in the
request cycle and the updates that follow it. The gate opens when all of
these hold:

- ``next_launch_valid`` is set,
- max(busy-until, now + 8 ns) + wire time + ``guard_ns`` is not after
  ``next_launch_ns``,
- no launch or commit was accepted in the request cycle, the four cycles
  before it or the four cycles after it, while the busy-until time is
  updated,
- no committed frame waits in the mux in the cycle before the answer.

An open answer holds for a commit exactly two cycles after it. The 8 ns
are one transmit slot. They cover the system time of those two cycles
(4.17 ns), by which a frame on an idle port is committed later, and the
slot boundary that its start on the wire can then miss. The mux decides no cyclic start
in the cycle before the answer, in the answer cycle or in the cycle after,
so it starts none until the commit, and ``gate_commit_ready`` is then high.
The arbiter commits in that cycle and in no other (see "Redundancy",
Acyclic frames). ``guard_ns`` must cover the time from the commit to the
start of the frame on the wire.

That time is bounded at 100 ns from the instant whose time the decision
samples to the first preamble byte on ``gmii_txd`` of an idle port. A DMA
frame is answered in the fifth cycle after the request, committed two cycles
later, started, read from the slot memory and pushed through the word queue,
so its first word enters the MAC's FIFO 14 core cycles (29.2 ns) after that
instant. The transmit side captures the write pointer within one
``gmii_tx_clk`` cycle and drives the first preamble byte three transmit
cycles later (the second synchronizer stage, the pointer register and the
start), which gives at most 62 ns. The slot memory
grants its reads to the lowest port first, so three other ports starting
acyclic frames in the same cycles can add about 31 ns. The 100 ns round this
up. The bound is derived from the design and was not measured.

The same stages give, every cycle, the room that a forwarded piece may take:
``room_ns`` is the time from max(busy-until, now + 8 ns) to ``guard_ns``
before ``next_launch_ns``. It is valid when it is positive, while
``next_launch_valid`` is set and no launch or commit was accepted in the
sampling cycle or the four cycles before it. The forwarder cuts pieces against it ("Receive path",
Forwarder), and the gate still decides on each piece.

A forwarded frame or piece is sent with F set and with the piece field of
its commit (``first`` and ``more`` of ``bdc_acyclic_start_t``) in byte 11. Its
time datagrams become NOP only when ``first`` is 0.

==========================  =====  ===============================================
Port                        Dir    Use
==========================  =====  ===============================================
``copy``                    in     0 on the P port, 1 on the S port
``now_ns``, ``guard_ns``    in     system time and guard band
``epoch``                   in     step epoch of the system time
``launch_*``                in     cyclic frames from the builder, valid/ready
``frame_read_*``            out    frame memory reads, valid/ready
``frame_data_*``            in     read data one cycle after the transfer
``frame_release``           out    pulse when a frame has been read
``lead_ns``                 in     lead time, for launches after a transmit reset
``tx_domain_ready``         in     transmit side of the MAC out of reset
``mac_valid/ready/mac_tx``  out    words to the MAC
``mac_report_*``            in     MAC reports, always taken
``report_*``                out    launch reports, valid/ready
``next_launch_*``           in     from the scheduler
``gate_req_*``              in     gate requests, one a cycle, no ready
``gate_rsp_*``              out    decision five cycles later
``gate_commit_*``           in     frame released through the gate, two cycles
                                   after an open answer
``room_valid``,             out    room for a forwarded piece, each cycle
``room_ns``
==========================  =====  ===============================================

Verification
------------

The unit testbench ``bdc_ring_tx_tb`` (``make test TEST=ring_tx``) connects the
scheduler, the builder and both muxes to models of the tag tracker, the output
image, the transmit map and two MACs. It writes a random table of fast and
slow slots, descriptors and image, and checks every frame byte against its own
frame model, including the two time datagrams of every system frame, whose
time it computes from its transmit map and the latency of the copy's port
(the two ports' latencies are 16 ns apart after rounding), every build request and launch count against its own schedule,
the request time against the lead point, every cycle event, every report, and
every gate decision against the rule above. Its phases cover dual launches,
tag exhaustion, an image stall that makes a frame late, a transmit reset
with a frame held in the MAC model and a launch inside the reset (each
reported aborted exactly once, and no frame requested before the end of the
reset on the wire), a disable in mid-cycle (the cycle in progress closed once
with the slow flag, no build request after it), and a reset in mid-traffic
with a table access in the first cycle after it. A sweep disables the ring in
mid-cycle and enables it again after 0 ns to 4 µs, every other time with the
builder held by an image stall. It checks that the old run drains, that the
new run swaps its first boundaries, that the disabled ring's next launch is
not held by a dropped request and is never later than the next run's first
launch. Every handshake
into the units has random backpressure, and a cycle watchdog ends a hung run.
Its tables pass the commit check, and on odd seeds the first commit is
rejected for slot order and the corrected table is committed.

``ring_tx`` ends with three time steps on a table of four fast slots, the
last of which launches after the lead point of the next cycle. The first two
are made while that frame waits at both muxes in broken mode, after that lead
point, so the step keeps it. A step of +1,007,589 ns on a 31.25 µs cycle
leaves it 1 ms before the new time, and both muxes must report it late. A
step of -150,000 ns on a 200 µs cycle leaves it 153 µs ahead of the new time,
and it must be sent on both ports at its offset in the new time. The third,
+1,007,589 ns in normal mode, is made while slot 0 of the step cycle waits at
both muxes, and both must report it late. Only the muxes are put into normal
mode for it. The scheduler and the builder stay in broken mode, so that frame
is handed to both ports, and no frame may be sent on S after the step. In all
three, every frame of the step cycle must be reported late, by the builder or
by its mux, and the two cycles from the first boundary whose build
time lies 1,040 ns or more after the new time must be sent at their
boundaries plus their offsets in the new time, numbered on from the step
cycle, on both ports in broken mode and on P in normal mode.

A fourth step follows a transmit reset. On a table of four fast slots (0,
3,000, 5,500 and 8,000 ns) at 31.25 µs, in broken mode, the transmitters are
reset for 1 µs from 3 µs after the last launch of a cycle, and the time steps
by -76,533 ns 2 µs after they are ready again, within ``RING_LEAD`` of the
release. Every frame of the first two cycles of the new grid must then be
sent once on each port. The gate reference is not run across any of the
four steps.

The testbench ``bdc_tx_gate_tb`` (``make test TEST=tx_gate``) runs one mux
with random launches, requests and commits under the guard band checker, and
ends with three directed cases. In each, a launch of 1,514 bytes makes the
port busy for about 12 µs, the time then steps by -73,860 ns, is loaded back
by 3 s, or steps by +2,505,382,454 ns, and three requests follow in gaps of
the new grid: one that fits well before the next launch, one that would end
in the guard band and one with 208 ns to spare after the end of the launch in
the new time. Each answer must match the rule above, with the end of the
launch moved by the step.

The testbench ``bdc_sched_tb`` (``make test TEST=sched_table``) runs the
scheduler alone at the fastest cycle (31.25 µs, slow multiple 3) with its own
model of both banks, the commit check, the gap and the schedule. It commits a
table for each rejection reason and one with two reasons, checking ``REASON``,
the unchanged banks and gap, and one ``TABLE`` cause each. With the ring
stopped it changes both cycle settings and checks ``RING_GAP`` against the
model's gap of the active table for the new settings, then changes them back
and commits while that gap is computed again. It then commits
four random tables while the ring runs, with frames of the old bank in flight
for up to 62 µs after their launch, and checks that every build request
follows the schedule of its bank, that the bank changes only at slot 0 of a
slow boundary, that ``RING_GAP`` changes to the model's value at the swap,
that ``BUSY`` clears no sooner than 512 cycles after the last old frame, and
that register and return processor reads of either bank match the model,
the copy included. A rejected commit is made while the ring runs. It then
steps the time (with a new epoch and the transmit map's origin moved with
it) by +12,345 ns, -20,000 ns, +3 and -3 fast cycles, +1,000,000,007 ns and
-1,000,000,000 ns, each at a random point of the slow cycle, and checks that
the first request of the new epoch is slot 0 at the model's boundary with the
next cycle number, and that every later request follows the schedule of the
new grid, the rest of the slow cycle with its fast slots alone. The requests
of the old epoch after a step must be, in order, the launches that the model
still expected at the step, and every one of them up to the end of the step
cycle must come before the first request of the new epoch. Eight backward
steps (-400, -1,000, -1,020, -1,023, -1,030 and -120,000 ns, and two placed
12 ns either side of the rule of Time steps) are then taken just after the
lead point of a boundary while a launch of the cycle before is still ahead.
After every step the testbench checks ``step_epoch`` and ``step_cycle``, and
``step_keep`` against that rule, and that every launch of a cycle
before the step cycle still ahead in the new time lies before the model's new
boundary when ``step_keep`` is set. The next launch that the scheduler gives
the acyclic gate for P must be no later than the first kept launch still
ahead, and from the first request of the new grid until its launch, no later
than that launch. Last, it
enables the ring again long after ``start_ns`` and checks that the first
request is slot 0 at the first slow boundary whose lead point follows the
enable, numbered by its grid index.

Copies of the units with deliberate test bugs, each applied to a copy
outside the repository, were run to see that the testbenches fail. They are
not part of the test suite. The first four were run on the three seeds of
``sched_table`` under Verilator, the last two on seed 1 of their test under
the four-state simulator.

=============================================  ============================================
Deliberate test bug                            Result
=============================================  ============================================
last rejection reason reported, not the first  reason mismatch on each seed
swap at any fast boundary                      bank change inside a slow cycle on each seed
frame time on the wire left out of the gap     ``RING_GAP`` mismatch on each seed
copy without waiting for the tracker           the unit's assertion on the copy, each seed
step cycle not recorded after a step           ``sched_table``: slots of the step cycle not
                                               requested
S mux keeps the egress time of P               ``ring_tx``: byte 32 of the S copy's system
                                               frame 16 ns off
=============================================  ============================================

Known limits
------------

- A dropped frame still takes the image lines that were requested for it,
  so an image memory that stalls holds the frames behind it as well.
- A frame whose launch time lies within 256 ns after a step may already have
  been started by its mux, and then leaves at its launch count of the old
  time, away from its offset in the new time by the step.
- A step cycle with many slots still to record holds the first requests of
  the new time until the builder has dropped all but the last four of them.
- A frame requested before a transmit reset is never launched, even when its
  launch time lies 2.048 us or more after the release. Its launch count would
  need a new conversion on the restarted transmit count, which the mux does
  not make.
- The testbench keeps its transmit map valid through a transmit reset, so the
  restarted count is not exercised there. The map is made invalid on its own
  around one lead point to exercise a request without a count.
- The gap merge takes eight cycles for each frame of a slow cycle, so a
  table of 63 fast slots at a slow multiple of 320 takes about 340 µs to
  check, and the swap then comes some slow cycles later.
- The acyclic and forwarding sources of the mux are not wired.

Redundancy manager
==================

Each ring has one ``bdc_redundancy``. It keeps the ring's mode (normal,
broken or reversed) and the open state of the ring's two ports, turns break
events into broken mode, finds the break position, runs the healing sequence
and tells the DC engine whenever a node's path changes. Beside it,
``bdc_redundancy_gate`` chooses the acyclic frame that goes next to the gates
of the two transmit muxes, and each ``bdc_tx_mux`` decides at launch whether
its copy of a cyclic frame is sent. ``bdc_regs_red`` holds the ring's
redundancy registers. The rules these units follow are those of
"Architecture", section Redundancy, and "Interface", section Redundancy.

The units run on the core clock ``clk`` with the asynchronous reset ``rst_n``.
A valid/ready pair transfers on a cycle with both high. Pulses are high for
one cycle and have no ready.

The waits of these units are counted in steady time (``bdc_steady_time``),
which a step or load of the system time does not move. These are a caught
copy's wait for a gap, the isolation wait of a second break and the settle
time after a healing, so each lasts its length in elapsed time whatever the
steps in it. Boundaries, switch points, launch times and the window of
overtaken launches are instants of the cycle grid and stay in system time,
because a step moves the grid with the time.

Mode and ports
--------------

The manager registers the effective link of P and S and takes its first
sample after reset without an edge. A port closes on a falling link. A
rising link opens it again unless the ring is broken, in which case it stays
closed until a healing opens it or the ring is enabled. Setting ``ENABLE``
opens every port with link and puts the ring in normal mode.

The state goes to the other units of the ring in ``bdc_red_state_t``, one
cycle after it changes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``mode``
     - ``MODE_NORMAL``, ``MODE_BROKEN`` or ``MODE_REVERSED``
   * - ``open``
     - per port, P then S: link and open, so a copy may be sent on it
   * - ``settling``
     - per port: left out of the mode of the last healing, and not yet
       given acyclic frames (see Acyclic frames)
   * - ``detect``
     - ``RED_CTRL.DETECT``, for the tracker's extension rule
   * - ``closed``
     - the ring is broken but a copy crossed it whole
   * - ``position_valid``, ``position``
     - the break lies in segment ``position``

The scheduler takes ``mode == MODE_BROKEN`` as the mode of each build
request, which picks the timeout of the launch deadline. The tracker takes
the same bit and ``detect``.

Break events
------------

Each of these enters broken mode when ``DETECT`` is set and the ring is
enabled and not already broken (or broken but found closed):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Source
   * - link down on P or S
     - falling effective link, seen by the manager itself
   * - truncated return
     - ``EVENT_TRUNCATED`` from the receive buffer of either port, outside
       its receive and transmit reset windows
   * - missing return
     - ``EVENT_MISSING`` from the tracker, when a normal-deadline head falls
       due with a copy missing while the ring is not broken, unless the
       receive buffer of the port that the copy was expected on has its
       receive reset window open
   * - WKC shortfall of a partial copy
     - ``EVENT_WKC_SHORT`` from the return processor
   * - copy back on its launch port
     - a copy seen by the return processor with its port equal to its copy
       bit and F clear
   * - hop count below N
     - a copy seen with a hop count below N and F clear

The last two come from the copy report ``bdc_copy_seen_t`` rather than from
the return processor's own events, because they count only for a frame sent
on one port and built in normal or reversed mode (``broken`` clear). A copy of
a frame sent on both ports comes back partial by design, before and after
detection, and the frames of the last broken cycles still return that way
after a healing or a return to normal. While the ring is broken with one port
of the block closed (a break in segment 0 or N, repaired or not), a frame goes
out on the other port alone and comes back on it, and the last of these
frames return after the switch of a healing. A frame built in broken mode
therefore never counts by its port or its hop count. The frames of the first
cycle after a healing that were built before the switch are judged by the
port status reads of step 6 and by the frames built after it. The return
processor's ``EVENT_WRONG_PORT`` and ``EVENT_SHORT_HOP`` are shown in
``RED_EVENTS`` but decide nothing.

``FORCE_BROKEN`` enters broken mode whatever the events. Every entry counts
in ``RED_BREAKS``, raises the ``BREAK`` cause and sends ``PATH_BREAK`` to the
DC engine. An event on a closed ring clears ``CLOSED`` and the position and
sends ``PATH_BREAK`` as an entry does, but it neither counts nor raises the
cause, because the ring was still broken. Every event kind sets its bit of ``RED_EVENTS`` when seen, whether
``DETECT`` is set or not.

Position and closed ring
------------------------

While broken, a copy that came back home with F clear gives the position:
the hop count k of a P copy, or N minus the hop count of an S copy, limited
to 0 to N. The manager takes it from the arrival reports of the two receive
buffers, because a copy can wait in its buffer behind a cut frame until that
frame retires at the broken-mode timeout. It also takes it from the copy
report of the return processor, because the copy that shows a break can
arrive before the ring is broken. One copy is taken a cycle, the arrival on
P first, then that on S, then the copy report. Once a P copy has given the position, S copies no longer change
it until the ring leaves broken mode or breaks again, so a second break on
the S side of the first leaves the position at the first. Until a copy has
given one, a port without link gives 0 (P) or N (S), so a break next to the
main device is placed at once rather than after a copy has crossed the whole
ring. P without link gives 0 even after a copy has given a position, because
no P copy can come home any more. A new or changed position sends
``PATH_POSITION``, except while the ring has two breaks (below). A copy of a
frame sent on both ports that returns on the other port with F clear and hop
count N sets ``CLOSED`` and sends ``PATH_CLOSED``, and from then on no
position is taken. A closed ring returns to normal mode at the next
fast-cycle boundary unless ``FORCE_BROKEN`` is set, which counts in
``RED_HEALS`` and raises the ``HEALED`` cause.

Second break
------------

Beside the position, the manager keeps the break nearest P (near, from the P
copies) and the break nearest S (far, N less the hop count of the S copies).
P without link sets near to 0 and S without link sets far to N. While both
are known and near is below far, the nodes near+1 to far are reached by
neither copy and the ring has two breaks (split).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Step
     - What the manager does
   * - split starts
     - counts in ``RED_BREAKS`` and raises ``BREAK``, sends no path event. A
       position moved by the second break is not sent to the DC engine,
       because it names nodes that nothing reaches
   * - split lasts 2\ :sup:`21` ns
     - the nodes between are taken as isolated ("Fieldbus protocol", Closed
       ports and timed opening). The second break came before the copies
       showed it, so they have then received no frame for 2\ :sup:`21` ns
   * - join
     - see below
   * - split ends
     - counts in ``RED_HEALS``, raises ``HEALED`` and sends
       ``PATH_POSITION`` with the position of that moment. The healing unit
       starts again, and the remaining break is healed as a first one

The split ends when the copies show near and far in the same segment again.
It is cleared without a count when the ring leaves broken mode, breaks again
(an event on a closed ring) or is enabled. At ``PATH_POSITION`` the DC
engine rewrites nodes k+1 to N for their path through S, which covers a join
at the far break. After a join at the near break the nodes that the P copies
now reach keep the delay they last had, which is that of their path through
S when the S copies reached them before the second break. The engine's
interface has no event that rewrites them ("Known issues").

``bdc_redundancy_heal`` reads, while split, node k (the position) and node
far+1, the first node reached from each side, with the same list as at a
healing. It joins under the conditions of a healing (``HEAL`` set and a
ring that the DC engine has measured). It joins a break once the nodes
between are taken as isolated, the port of the near node at that break
reported no link in a read whose copy was launched after that time and now
reports link, and the node at the other break reports no link. A read
launched earlier may have reached the node before the isolation, so it does
not count. The port has then gained link while the node past it was
isolated, so that node has opened its own port, and nothing passes the other
break. A join of node k (port 1) or node far+1 (port 0) is one ``CFG_WR`` of
14 bytes at ``PORT_CONTROL`` to that node alone, with the ARM bit of the port
at the break and an ``OPENING_TIME`` of zero, which opens the port at the
next frame. A join at segment 0 or N opens P or S of the block at once. No copy can straddle a
join, because it only lengthens the line from one side. After the write the
unit waits eight boundaries for the split to end, and then reads again.

A port that already reports link in the first read launched after that time
is never joined, because the node past it may have kept its own port closed.
The ring then stays split until it is enabled again.

Boundaries
----------

Mode changes that wait for a fast-cycle boundary take effect 512 ns before
it. The manager learns each boundary from the build request of the cycle's
slot 0, whose launch time is the boundary, at least the lead time ahead.
512 ns lies after the decision point of the last frame of the cycle before
(at least 928 ns before the boundary, because launches on a port are at
least 672 ns apart) and before that of the boundary's own slot 0 frame
(256 ns before it).

Healing
-------

``bdc_redundancy_heal`` runs while the ring is broken with a position, is not
found closed, and ``HEAL`` is set, and only once the DC engine has finished a
measurement since reset (``DC_STATUS.DONE`` seen), because the choice of
direction comes from the DC node table.

1. In every system frame it queues, on the builder's ``SYS_RED`` port, a NOP
   at address 0x0030FFFF whose 4 bytes of data hold the low word of the
   latest boundary (the launch time of the system frame), a ``CFG_RD`` of
   ``PORT_STATUS`` (2 bytes) to node k and to node k+1, and a ``CFG_RD`` of
   the low word of ``SYSTEM_TIME`` (4 bytes) to the same nodes. For k = 0
   the link of P stands in for node k, and for k = N that of S for node k+1,
   and the main device's node has no reads. A result counts only from the
   copy whose WKC is not zero, so each node is read through the copy that
   reaches it. The time read less the launch time of its copy is the node's
   arrival a_k (node k) or a_(k+1) (node k+1): its path time plus its own
   time error. The arrivals are taken until the HOLD answer of step 3, each
   with the launch time of its copy. While the ring has two breaks the step
   does not go on (see Second break).
2. When port 1 of node k and port 0 of node k+1 report link and both
   arrivals are known, it asks the DC
   engine for s_P, f_k, s_S and r_(k+1) of segment k (``heal_query``) and
   chooses normal mode when s_P + f_k >= s_S + r_(k+1), otherwise reversed
   mode. The choice goes to the DC engine as ``PATH_HEAL_NORMAL`` or
   ``PATH_HEAL_REVERSED``, and ``HEALING`` is set.
3. It waits for the engine's answer to the HOLD request of the choice (the
   HOLD writes of the nodes whose path changes have returned). Every
   ``PATH_HEAL_NORMAL``, ``PATH_HEAL_REVERSED`` and ``PATH_RETURN_PREPARE``
   carries a new request identifier (``hold_id``, counting modulo 4), and
   the manager takes only the answer (``dc_hold_answer``) that carries the
   identifier of its one pending request. An answer with ``ok`` set lets the
   sequence go on. An answer with ``ok`` clear, given when the engine's HOLD
   writes have failed four times, gives the healing up with
   ``ABANDON_HOLD``. The unit then offers no datagram and the ring stays
   broken until a new break, until ``HEAL`` is cleared and set again, or
   until the ring is enabled.
4. It takes t0 as three fast cycles after the latest announced boundary and
   offers one ``CFG_WR`` of 14 bytes at ``PORT_CONTROL`` to each node: the
   ARM bit of the port at the break, four bytes over the read-only
   ``ERROR_COUNTERS``, and ``OPENING_TIME``, which is t0 + a_k - 336 ns for
   node k and t0 + a_(k+1) - 336 ns for node k+1 (see "Architecture",
   Healing). The node applies both fields of
   one datagram together. When either arrival comes from a copy launched
   more than 560 µs before t0, nothing is written and the sequence starts
   again at step 1 with new reads, because the node's time error can have
   moved by more than the 336 ns margin. The write is offered to the frames
   of the next two
   boundaries only, so it never leaves in a frame launched at t0. If the
   builder has not taken it by then, the sequence starts again at step 1.
5. At the switch point of t0 the mode becomes normal or reversed, both ports
   open, the port left out of the new mode settles, ``HEALING`` clears,
   ``RED_HEALS`` counts and ``HEALED`` is raised.
6. It goes on queuing reads of the two nodes, now four bytes long
   (``PORT_STATUS`` and ``PORT_CONTROL``), so that no read queued before the
   switch is taken for the answer. It stops when port 1 of node k and port 0
   of node k+1 both report open. A port that reports closed is a break event
   of kind ``EVENT_WRONG_PORT``, because the frames would come back on their
   launch port. A break or a disabled ring ends the step. The reads are
   offered to eight system frames at most, after which the unit waits 32
   boundaries for their answers and then gives the healing up with
   ``ABANDON_UNANSWERED``, so reads of a node that never answers do not
   queue until the next break.

A list of datagrams that the builder has started taking is held until its
last datagram and data word, so a change of step never splits a list.
Node j is addressed with the configured address ``REF_ADDRESS`` + j - 1
(``DC_CTRL``), the same rule as the DC engine's.

Reversed mode and the return to P
---------------------------------

Node 1 is reached first from P and last from S, so its difference
s_S - s_P is the largest path difference Δ of the ring. Each time the ring
is reversed the manager asks the DC engine, on the healing query port, for
segment 0 (whose s_S is that of node 1) and then for segment 1 (whose s_P is
that of node 1). A healing waits while such a question is open, because both
share the engine's answer. The manager takes the launch time and step epoch
of every build request, and at each boundary the idle time is the boundary
less the launch time of the request before it, the last frame of the cycle.
When the two requests carry different epochs a step lies between them, and
the boundary has no idle time.

In reversed mode ``RED_CMD.RETURN``, or an idle time at least Δ before the
next boundary, sets ``RETURNING`` and sends ``PATH_RETURN_PREPARE``. Once
the engine has answered that request with ``ok`` set and Δ is known, the ring returns to normal mode at
the switch point of the first boundary where the return was ordered or is
allowed, and sends ``PATH_RETURN_DONE``. A return by itself counts the
boundaries announced after the HOLD answer, and when ``slow_multiple`` of
them (at least one) have passed without a return it is ordered, so it takes
place at the switch point of the last of them. The schedule repeats every
slow cycle, so no later boundary would allow it, and the nodes would stay
held. A break while reversed is handled as any other. An answer with ``ok`` clear gives the return up: ``RETURNING``
clears, ``ABANDONED`` is set with ``ABANDON_HOLD`` and the ring stays
reversed. It does not return by itself again until ``RETURN`` is written or
the mode changes.

The P copy launched at that boundary t1 reaches node 1 ahead of every S copy
launched after t1 - Δ, so those frames are flagged ``OVERTAKEN``. At the
switch the manager hands the return processor the window of such launch
times, and the retirement sets ``OVERTAKEN`` on a frame that was sent on S
alone, was launched after t1 - Δ and before t1, and did not retire lost.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - ``overtake_valid``
     - a window is set, from the last return until about 2\ :sup:`30` ns
       after t1, well before the low word of the launch time wraps
   * - ``overtake_from``
     - t1 - Δ + 1, low word of the launch time
   * - ``overtake_span``
     - Δ - 1, or zero when Δ is not positive. A launch time L is in the
       window when L - ``overtake_from``, taken modulo 2\ :sup:`32`, is below
       ``overtake_span``

A return by itself at a boundary that allows it needs an idle time of at
least Δ, so its window holds no launch and no frame is flagged.

Copies at launch
----------------

Every cyclic frame is built for both ports and handed to both muxes. A mux
holds the frame at the head of its launch queue until now reaches its launch
time less 256 ns, its decision point, compared over three pipeline stages.
It then sends the copy when its port is open and the mode allows the port
(normal P, reversed S, broken both). A copy not sent is reported to the
tracker at once with ``launched`` clear, its frame memory is released, and it
never takes a frame id, so the reports of the copies that are sent stay in
order with the MAC's. Every cyclic launch updates the port's busy time for
the gate, sent or not.

A mux patches the frames that pass it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Frame
     - Patch
   * - cyclic, DC engine or DMA frame
     - copy bit (bit 14 of bytes 14-15) set to the mux's port
   * - cyclic frame with ``time_dgs``
     - command byte 22, or 42, made NOP when the DC engine's ``time_form`` of
       that copy has the source, or main-time, bit clear
   * - forwarded frame
     - F (bit 14 of bytes 18-19) set, copy bit kept, command bytes 22 and 42
       made NOP when the caught frame carries the time datagrams

Acyclic frames
--------------

``bdc_redundancy_gate`` serves, in this order, the caught copy at the head of
the return processor's catch stream, the DC engine's frame and the DMA's
frame. A caught copy leaves by the port it did not come back on, a DC engine
frame by the port it names, and a DMA frame by the ports of the mode (each
open port while broken). A candidate whose port is not open, or settles,
waits. The arbiter asks the gate of every port the frame leaves by. When
every answer comes back open (five cycles later), the arbiter tells the
source ready in the next cycle and, if the source still offers the frame
then, commits on all of the ports at once in the cycle after. An answer that
is not open, or a source that withdraws its frame, sends the arbiter back to
its pick. A mux answers open only while its busy time is not being updated
and no commit waits in it, and it then starts no cyclic frame until the
commit has had its cycle, so an open answer cannot turn stale and every
commit is taken. Every output of the arbiter comes from a register, so
that the unit has no path from an input to an output within a cycle.

At the switch of a healing the manager marks the port that the new mode
does not launch on as settling, until the time that "Interface",
Redundancy gives. The healing unit computes it once t0 is planned, from the
path times of its decision. The arbiter checks the mark when it picks a
candidate and again in the cycle before it tells the source ready, so a
mark set in the cycle before the commit or in the commit cycle does not
stop it. A new break or an enable ends it.

A caught copy that has waited at the head of the catch stream for one slow
cycle (``RING_FAST_CYCLE`` times the slow multiple, counted in fast cycles
of elapsed time from its arrival at the head) without a commit is drained
unsent. The schedule repeats every slow cycle, so it would never find a gap,
and it would hold the receive buffer behind it. Its length is kept, and a
later caught copy at least as long is drained at once, until a forwarded
frame that long is committed or the ring is disabled. A copy whose wait met
a step or load of the time is drained after the same wait, but its length
is not kept, because the wait saw parts of two grids and can have missed the
largest gap. The tracker retires a drained frame lost at its hand-off
deadline, and its status word has ``LOST`` without ``OVERTAKEN``. The piece
unit gives a frame up after the same wait for room for its next piece.

A committed frame waits in its mux for the frame being streamed and goes
ahead of the next cyclic one. DMA and DC engine words are read from their
memories at most four words ahead of the MAC queue. A forwarded frame's
words are taken from the catch stream one a cycle into a queue of two
words in the arbiter, which the mux of the outgoing port reads. The commit
of a DMA or DC engine frame gives the tracker its release (launch deadline), and that of a
forwarded frame the start of its forwarding deadline, both with the copies
sent, through queues of four entries. The arbiter asks only while both
queues have room.

The DMA's frame needs its tag in the cycle it is taken. The arbiter asks the
tracker for a reserved tag in the cycle after a DMA frame is offered and
keeps it for the next DMA frame taken. When the DMA withdraws its frame (at the gate-wait
timeout) and no other is offered, the arbiter gives the tag back while idle
with a release that names no copy, which the tracker retires as not launched.
The DMA drops that retirement because no frame of its own was launched with
the tag, and the tracker of a disabled ring can reach idle.

Registers
---------

``bdc_regs_red`` answers the ring's redundancy group one cycle after the
access. ``RED_CTRL`` resets to 0x5. ``RED_EVENTS`` keeps an event that arrives
in the cycle of its clear. A write to ``RED_STATUS``, ``RED_BREAKS`` or
``RED_HEALS`` and any access to an unlisted word of the group answer SLVERR.
``RED_CMD`` reads zero.

Verification
------------

The unit testbench (``make test TEST=redundancy``, four seeds) drives
``bdc_redundancy`` against a reference model written from the specification
that works on whole events. It checks each break source alone with
``DETECT`` set and with it clear, that copies of dual launches and forwarded
frames do not break the ring, the position from either copy, from arrival
reports alone and from two arrivals in one cycle, the closed ring
and ``FORCE_BROKEN``, closed ports and their reopening on enable, healing of
segments 0, N, a middle one and one of a four-node ring in both directions
(the list of datagrams, the opening times against the boundary where the
mode actually changes, the switch point and the confirmation reads), a port
that reports closed after the switch, no healing before a measurement, the
return from reversed mode on ``RETURN`` with an idle time short of Δ and by
itself with an idle time of Δ, a step of the time between a cycle's last
launch and its boundary that would make the idle time long enough, a return
by itself whose later boundaries have too little idle time (it takes place
at the third boundary after the HOLD answer, the slow multiple of the
testbench), a break while reversed, and 500 random steps. Each node reports its own time with an error of up to 3 µs either
way, and the opening times are checked against it. It also checks nodes that
never answer the reads after the switch (eight read lists, then
``ABANDON_UNANSWERED``), a HOLD answer with ``ok`` clear for a healing and
for a return, and copies of frames built in broken mode that come back on
their launch port after a healing of segment 0 or N. After each return it
checks the window against launch times on and next to each of its edges, the
cycle's last launch and launches a cycle away. Two breaks are run in all four
orders of breaks and repairs, with a break at segment 0 and one at segment N,
and with a repair before the nodes between are isolated: the second break
counted, the reads of the first node from each side, no join before
isolation, the join write or port, its count, the path event, and the
healing of the remaining break. A healing whose time reads stop for 600 µs
before its HOLD answer writes no opening time, starts again, and opens from
the new reads. After each healing it checks that the port left out of the
new mode settles until the time given in "Interface", Redundancy, from the
path times it answered, and no longer.

A third testbench (``make test TEST=retire_window``, three seeds) runs the
return processor's retirement stage alone. It retires frames sent on P, on S
and on both, lost or not, forwarded or not, with launch times around the
edges of the window of a return and across the cycle, with no window and with
several, and compares every status word with the rule above. Before some
retirements it sends full-buffer and length reports of the frame's own
generation and of an earlier one, apart, in consecutive cycles in either
order, or in the cycle in which the retirement is handed over, and only a
report of the frame's own generation may set ``LENGTH_ERROR``.

A second testbench (``make test TEST=acyclic``, three seeds) runs
``bdc_redundancy_gate`` with both transmit muxes against models of the slot
memory, the DC engine's frame memory, the catch stream, the MAC and the
tracker. In every mode and with either port closed it sends DMA, DC engine
and forwarded frames, with the gates closed for a while in some rounds, and
checks every word on each port (copy bit, F and the time datagram commands),
the launch reports and skip reports, and the release and start records. It
then withdraws DMA frames that find no port and checks that each reserved tag
comes back exactly once as a release with no copy. Last, in normal and in
reversed mode, it marks the port left out of the mode as settling and checks
that DC engine and forwarded frames for that port wait until the mark is
cleared, while DMA frames go by the mode. The arbiter's time stands still in
it.

A fourth testbench (``make test TEST=forward_wait``, three seeds) runs
``bdc_redundancy_gate`` alone against a model of the two gates that answers
closed until a chosen instant, with slow multiples 1 and 2. Without a step
it checks that a copy that finds no gap is drained one slow cycle after its
arrival (not earlier, and at most 100 ns later), that a later copy as long
or longer is drained at once, and that a shorter one is sent. It then meets
a copy's wait with a step back of 73,860 ns, a load about 3 s back, a step
forward of 1 ms (over a slow cycle) and a load 5 s forward. A copy whose gap
comes late in the wait is sent once the gate opens, a copy that finds no gap
is drained exactly one slow cycle of elapsed time after its arrival, and a
later copy of the same length is sent when its gap fits.

Architecture
============

Barito-DC is the main device of two fieldbus rings. It keeps one system time,
launches every cyclic frame of a ring at an exact system-time offset, tracks
each frame by a tag until it returns, checks and merges the returns into
double-buffered process images, and hands the images to the application cores
over AXI. It measures the ring, writes every node's offset and delay and sends
the reference time in every fast cycle. When a cable breaks, each frame is
launched on both ports of the ring and the two returned copies are merged.

The wire format and the node behaviour are defined in "Fieldbus protocol", and
everything visible at the pins and registers in "Interface". This page fixes
the units, what passes between them, the clock domains, the memories, and the
rules for ordering, flow control, redundancy and errors, with the budgets that
follow from them.

.. code-block:: text

              AXI4-Lite          AXI4 images          AXI4 DMA
                  |                   |                   |
              bdc_regs          bdc_image_port         bdc_dma
           (error log, irq)           |                   |
                  |          +--------+--------+   acyclic slots
     bdc_servo -> bdc_timebase        |        |          |
                  |     \      bdc_ring[0]  bdc_ring[1] <-+
                  |   bdc_sync_io   scheduler, builder, transmit mux,
                  |                 receive buffers, return processor,
             time maps              tag tracker, redundancy, DC engine,
                  |                 image memory
                  |                 |      |        |      |
                  +------------ bdc_mac[0] [1]  bdc_mac[2] [3]
                                    |      |        |      |
                                   P0     S0       P1     S1

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Unit
     - Instances
     - Role
   * - ``bdc_mac``
     - 4
     - GMII transmit and receive, preamble, SFD and CRC-32, launch on a
       transmit count, SFD counts, statistics, link synchronizer, one
       asynchronous FIFO each way
   * - ``bdc_timebase``
     - 1
     - system time, rate correction, steps, time maps of the GMII domains
   * - ``bdc_servo``
     - 1
     - PI loop of the main device against the reference node
   * - ``bdc_sync_io``
     - 1
     - two sync outputs and two latch inputs per ring
   * - ``bdc_resets``
     - 1
     - reset synchronizers of the core, transmit and four receive domains
   * - ``bdc_ring``
     - 2
     - one ring, built from the units below
   * - ``bdc_ring_status``
     - 1 per ring
     - error records of launch reports, unmapped launches and lost frames,
       queue of completed cycles, fill cycle, registers of the ring status
   * - ``bdc_sched``
     - 1 per ring
     - frame table with shadow bank, cycle boundaries, pacer, acyclic gate
   * - ``bdc_frame_builder``
     - 1 per ring
     - builds frames from descriptors and the output image into the transmit
       frame memory
   * - ``bdc_tx_mux``
     - 1 per port
     - chooses cyclic, acyclic or forwarded frames, patches the per-copy header
       fields and streams the frame to the MAC
   * - ``bdc_rx_buffer``
     - 1 per port
     - stores each received frame whole, with a main queue and a forwarded
       queue
   * - ``bdc_return_proc``
     - 1 per ring
     - checks returns, merges copies, writes inputs and status words, hands
       partial copies to forwarding
   * - ``bdc_tag_tracker``
     - 1 per ring
     - 1,024 tags, launch records, deadlines, retirement, cycle completion
   * - ``bdc_redundancy``
     - 1 per ring
     - break detection, mode, expected copies, break position, healing
   * - ``bdc_dc_engine``
     - 1 per ring
     - latch rounds, delay computation, offset and delay writes, reference time
   * - ``bdc_image_mem``
     - 1 per ring
     - output and input images, two banks each, swaps and copy
   * - ``bdc_image_port``
     - 1
     - AXI4 subordinate onto the images of both rings
   * - ``bdc_dma``
     - 1
     - acyclic descriptor ring, AXI4 manager, acyclic slot memory
   * - ``bdc_regs``
     - 1
     - AXI4-Lite registers, table access, error log, interrupt

A unit with more than about 600 lines of logic is split into submodules. The
configuration struct, the widths and the structs that pass between units are
in ``bdc_pkg``.

Clock domains and resets
------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 30 18 34

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``clk``, 480 MHz (25/12 ns)
     - ``rst_n``
     - everything except the GMII front ends, including the three AXI ports,
       the sync and latch pins and the interrupt
   * - transmit
     - ``gmii_tx_clk``, 125 MHz, shared
     - ``gmii_tx_rst_n``
     - the four MAC transmitters
   * - receive p
     - ``gmii_rx_clk[p]``, 125 MHz from PHY p
     - ``gmii_rx_rst_n[p]``
     - MAC receiver p

Every reset is asserted asynchronously and released through a reset
synchronizer in its own domain, and no register is cleared by the reset of
another domain. Each MAC joins the core through one asynchronous FIFO per
direction, and either side's reset flushes both sides of the FIFO, the other
side on its own clock. Link status and latch inputs pass through synchronizer
wrappers, and GMII counts cross as Gray code.

A reset of one domain alone has the outcome below. The exact timing is given in
"Interface", section Resets.

Core reset
  Every AXI ready is low and the transmitters send idle, cutting a frame in
  progress short with a transmit error. All core state returns to reset, the
  RAMs are cleared after release, and both rings and the DMA come up
  disabled. Nodes keep their own state, so software clears OUTPUT_CYCLE in
  every node before it restarts cyclic operation. No time is sent until
  software has started a measurement after the restart, and that measurement
  rewrites every node's DC_CONTROL, which clears a HOLD left by a healing that
  the reset cut short.

Transmit reset
  The four transmitters go quiet at once. Queued frames are discarded, and
  every cyclic launch that falls inside the reset, or before the transmit map
  is valid again, is recorded as not launched. A copy cut off by the reset
  counts as not launched on that port, so nothing is expected from it and its
  truncated return is no break event. Acyclic frames wait at the gate.

Receive reset
  The receiver drops its input, and a frame in progress ends as truncated. The
  port cannot receive, so copies expected on it during the reset are lost and
  flagged. Because the cable is intact, the redundancy manager does not count
  this as a break event. Launches continue on the port, and the ring keeps its
  mode. When the receiver is ready again the port receives normally.

Ports and rings
---------------

Ring r uses port 2r as its primary port (P) and port 2r+1 as its secondary
port (S). In normal mode every frame is launched on P, processed by nodes 1 to
N and returned on S. In broken mode every frame is launched in the same
transmit slot on each port whose link is up, and the copies are merged. N is a
register per ring. The hop count of the last intact return is shown beside
it, so software can check the ring it configured.

Transmit path
-------------

The pacer of each ring knows the next cyclic launch. At the ring's lead time
before it, the pacer hands the builder a build request (slot, cycle number,
table bank, launch time, mode, step epoch). The builder takes a tag
from the tracker, reads the slot's descriptors from that bank and the outputs
from the front bank of the output image, and writes the whole frame into the
ring's transmit frame memory. The frame is built once for both ports of the
ring and handed to both transmit muxes, because its copies are decided only at
launch (see Copies at launch). It writes the fieldbus header with C set and the
low 16 bits of the fast cycle number, and a system frame with its two time
datagrams first, at bytes 22 and 42 (see DC engine). A frame not complete at its launch time is not
launched, and its status says so. A cyclic frame never starts late.

The pacer converts the launch time to the nearest transmit count through the
transmit map. The count travels with the frame's first word through the FIFO,
and the MAC starts the preamble on it. The egress timestamp is the system time
of that count plus the fixed latency to the SFD. Into the data of both time
datagrams the builder writes this same value, the system time of the launch
SFD.

Copies at launch
~~~~~~~~~~~~~~~~

The copies of a frame, and so its mode, are decided at its decision point,
256 ns before its launch time, which is when its transmit mux starts it
towards the MAC. Each mux decides for its own port from the ring's mode and
the state of the port at that instant.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - P copy sent
     - S copy sent
   * - normal
     - when P has link and is open
     - never
   * - broken
     - when P has link and is open
     - when S has link and is open
   * - reversed
     - never
     - when S has link and is open

A copy that is not sent is reported to the tracker as not launched and is not
expected, and a frame with neither copy sent is not launched. A frame built
before a break was detected but whose decision point comes after it therefore
goes out on every port with link, and after a break in segment 0 it goes out
on S alone. A frame whose decision point came before detection goes out on P
alone and, if the break catches it, is forwarded like any other caught frame
(see Forwarding). A frame whose decision point falls between a break in segment 0
and its detection goes out on P into the broken cable and is lost, like a frame
that the break cuts. The launch reports reach the tracker within 1 µs of the
launch, before any copy of the frame can return.

Every cyclic frame can go out on either port, so the gate of each port
counts every cyclic launch of its ring as a launch on that port, whatever the
mode.

Patches
~~~~~~~

``bdc_tx_mux`` serves one port from three sources: the ring's transmit frame
memory, the DMA's acyclic slot memory and, for forwarding, the other port's
receive buffer. It patches a few fixed bytes as the frame streams past, and the
MAC computes the FCS over the result.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Frame
     - Patch
   * - cyclic frame sent on P
     - time datagrams as set for the P copy
   * - cyclic frame sent on S, alone or beside a P copy
     - copy bit set; time datagrams as set for the S copy
   * - DMA or DC engine frame sent on S
     - copy bit set
   * - forwarded frame or piece
     - F set; the piece field in byte 11; the area length of a piece; time
       datagrams become NOP in the piece whose first index is 0 only; the
       copy bit is kept
   * - any other frame
     - none

The DC engine sets, per ring and per copy, whether each time datagram goes out
as REF_TIME or as NOP (see DC engine). A datagram keeps its address and
lengths when it becomes NOP, so the frame layout does not change.

Acyclic gate
~~~~~~~~~~~~

An acyclic frame (DMA, DC engine or forwarded) carries no count and starts as
soon as the gate releases it. The gate releases a frame only if its end on the
wire plus the guard band falls at or before the port's next cyclic launch, and
in broken mode on every port it launches on. The release does not count the
time from the gate's decision to the frame's first preamble byte, at most
100 ns, so a frame can end, with its gap, up to 100 ns inside ``RING_GUARD``. Forwarded frames go first, then DC
engine frames, then DMA frames. The gate is the only path for non-cyclic
traffic, so a full acyclic queue cannot delay a cyclic launch.

Receive path
------------

The MAC receiver checks preamble, SFD, FCS and length and marks the frame with
its SFD count. ``bdc_rx_buffer`` stores the frame whole with its status and
passes it on only once it is complete, so data never reach an image before the
FCS has been checked. A frame with a bad FCS, or one cut short, is reported to
the redundancy manager as a truncated return on that port and dropped. A copy
whose generation differs from its tag's is stale, and is counted and dropped.

``bdc_return_proc`` serves the buffers of both ports of its ring. It looks the
tag up, checks ring, tag state, length and datagram structure against the
slot's descriptors in the bank recorded for the tag, and sums and checks the
WKCs. Cyclic data go to the input image, DC engine frames to the DC engine and
acyclic frames back into their slot for the DMA.

Only the oldest incomplete cycle is written into the input back bank. A return
of a later cycle waits at the head of its queue while the other queues keep
being served.

A copy that returns on the port it was launched from, with F clear and a hop
count below N, is a home copy. At the head of a main queue a home copy is
looked up whatever its cycle. If its frame was launched on that port alone and
the other port has link and is open, the copy belongs to a caught frame and is
handed to forwarding at once, without writing the image (see Forwarding). Any
other home copy waits for its cycle. The caught copies of a break reach the
main queue ahead of the home copies of the frames launched after detection,
because they travel the same path in launch order, so a waiting copy never
holds up a caught one.

Forwarded queue
~~~~~~~~~~~~~~~

A forwarded frame returns on S behind copies of later cycles that S launched
after the break, and the cycle it belongs to cannot complete without it. Each
receive buffer therefore keeps, beside its main queue, a forwarded queue that
holds the start of every stored frame with F set. The return processor serves
the head of the forwarded queue even while the head of the main queue waits.
The frame stays in place in the buffer memory and is marked done, and the main
queue skips it when it reaches it, so the memory remains one ring buffer and
its space is freed in arrival order. Forwarded frames leave S in the order
they returned to P, which is their launch order, and come back in that order,
so one queue per port keeps them in cycle order.

A caught copy leaves its receive buffer at hand-off. It is copied whole into
the forwarder's store, which holds one caught frame until its last piece has
left or it is given up, and its space in the buffer is freed like that of any
other popped frame. The next caught copy is put back at the head of its
receive buffer queue and waits there until the store is free, so only the
returns behind it on its own port wait with it.

Receive buffer size
~~~~~~~~~~~~~~~~~~~

In broken mode a cycle completes only when both copies of each of its frames
have returned. The early port's copies of later cycles wait in its buffer for
as long as the other copy takes, which is the copy skew. The longest copy
flight on a ring is that of the copy that crosses the whole ring twice when the
break is next to the other end, R_f + R_r, where R_f is the forward time of the
ring (P to S through every node's processing path) and R_r its return time (S to
P through every node's pass-through path). The skew never exceeds it.

The requirement's flight of 16 cycles at the 31.25 µs minimum is 500 µs. At
full line rate a port delivers one byte per 8 ns, so 500 µs of returns is at
most 62,500 bytes. A frame is stored with an 8-byte status word in place of its
FCS, which is less than its 24 bytes of FCS, preamble and gap on the wire, so a
buffer never fills faster than one byte per 8 ns. Each receive buffer holds
64 KiB, which covers 65,536 x 8 ns = 524 µs of full-rate traffic.

A ring is supported when R_f + R_r is at most 500 µs. The example ring used on
this page has 256 nodes with a forward time of 1,000 ns, a return time of
500 ns and 100 ns segments. Its R_f is 257 x 100 + 256 x 1,000 = 281.7 µs, its
R_r is 257 x 100 + 256 x 500 = 153.7 µs, and R_f + R_r = 435.4 µs.

A copy that finds its buffer full is dropped, ``ERR_BUFFER_FULL`` is logged,
and its frame is flagged and never passed as good. That happens only when the
early port receives more than 64 KiB while a cycle waits, that is, a skew
above 524 µs of full-rate traffic.

Arrival
~~~~~~~

A copy that is stored whole with a good FCS before its deadline is never
declared lost because it then waits for an earlier cycle. When a receive
buffer releases a frame to its queue, it sends the frame's tag word, cycle
number and hop count to the tag tracker as an arrival report. The tracker
marks the copy arrived when the tag is live with that generation and cycle
number and the copy is expected and not yet arrived, and ignores the report
otherwise. A deadline entry whose tag has every expected copy arrived, or one
arrived copy with hop count N, is discarded when it reaches the head of its
FIFO. The tag retires only when the return processor takes the copy. A hand-off
to forwarding clears the arrived mark of the caught copy, so that the
forwarded return counts again.

A copy counts as arrived when its buffer releases it in a core cycle before
its deadline falls due. The tracker acts on a due entry only after it has
applied every arrival report of a copy released before that cycle, which a
fixed delay of the head comparison longer than the report's path achieves. A
copy released in or after the cycle in which its deadline falls due may be
declared lost.

An arrived copy waits in its buffer until its cycle is the one being filled,
that is, until every frame of the earlier cycles has retired. Every frame
retires at the latest at its last deadline, and frames launch in cycle order.
With both timeouts at most 500 µs, and after a break within the break cost
bound, every frame retires within 500 µs of its launch, so an arrived copy is
taken within 500 µs of its own launch, plus the time that the return
processor needs for the copies ahead of it. The 64 KiB buffers hold 524 µs of
full-rate returns, so none is dropped. Outside the bound a caught frame can
hold its cycle open until its hand-off plus twice ``RING_TIMEOUT_BROKEN``, and
a buffer can fill first. The copies that then find it full are dropped and
their frames flagged.

This rule relies on the order of every main queue. A copy that waits for its
cycle never has a copy of an earlier cycle behind it, because copies on one
path keep their launch order, caught copies are served at once, forwarded
returns have their own queue, and the healing direction makes new frames
return after old ones (see Healing).

Tags, loss and cycle completion
-------------------------------

Every frame that enters a ring takes a tag from a free list, whether cyclic,
acyclic or from the DC engine. Sixteen tags are kept for non-cyclic frames.
The two copies of a dual launch share one tag, and a forwarded frame keeps its
own. The generation increments each time a tag is reused. If no tag is free, a
cyclic frame is not launched and gets ``NOT_LAUNCHED``. The tracker keeps per
tag the kind and slot, the cycle number, the table bank, the launch time, the
step epoch, the mode of its build request, the copies expected, arrived and
returned, and whether the frame was forwarded.

The copies expected are the copies that were sent, which the launch reports
of the two transmit muxes give the tracker (see Copies at launch). Nothing is
expected from a port on which the frame was not sent. A copy whose hop count
equals N completes the frame when the return processor takes it, and a copy
that returns after that is dropped.

A tag retires exactly once: when the return processor has taken every
expected copy, or one copy with hop count N, or when its current deadline
falls due with a copy still missing.

Deadlines
~~~~~~~~~

A frame has one current deadline at a time, and each new one replaces the
one before.

.. list-table::
   :header-rows: 1
   :widths: 16 44 22 18

   * - Deadline
     - Set when
     - Value
     - FIFO
   * - launch
     - the frame takes its tag, with its build request (or its release at the
       gate, for a non-cyclic frame) in normal or reversed mode
     - launch + ``RING_TIMEOUT_NORMAL``
     - normal
   * - launch
     - the same in broken mode
     - launch + ``RING_TIMEOUT_BROKEN``
     - broken
   * - extension
     - its normal-FIFO deadline falls due while the ring is broken, or is the
       missing return that makes it broken; once per frame
     - launch + ``RING_TIMEOUT_BROKEN``
     - extension
   * - hand-off
     - a caught copy is handed to forwarding
     - hand-off + ``RING_TIMEOUT_BROKEN``
     - forwarding
   * - forwarding
     - the forwarded frame, or each of its pieces, starts on the other port
     - start + ``RING_TIMEOUT_BROKEN``
     - forwarding

Each ring has the four FIFOs of the table. An entry names its tag, its
generation and a serial number that the tag's record keeps for its current
deadline. Within one FIFO every entry falls due a fixed time after it is set,
so the FIFO is in deadline order and only its head is compared with the time.
The tracker keeps deadlines in a time that steps do not move ("Tag tracker",
Deadlines), so a step makes none of them due early or late.
Two exceptions make an entry fall due after the one behind it, never before:
the launch entry of a non-cyclic frame is set at its release rather than a
lead time ahead, so it can be honoured up to the lead time late, and after a
timeout register is lowered, the entries set after the change can be
honoured late by the decrease.

Every core cycle the head of each FIFO is compared with the time. A head is
discarded when its tag is not live, has another generation or serial, or has
every expected copy arrived (see Arrival). A due head of the normal FIFO whose
frame has not been extended moves the frame to the extension FIFO when the
ring is broken, or when ``DETECT`` is set and the head itself is the missing
return that puts the ring into broken mode. Any other due head retires its tag
lost.

An entry stays in its FIFO no longer than until its deadline, and a port
carries at most one frame every 672 ns. The normal and broken FIFOs hold
1,024 entries, which covers every launch within the timeout plus the lead time
(at most 520 µs, 774 launches). The extension FIFO holds 1,024 entries, which
covers a window of ``RING_TIMEOUT_BROKEN`` less ``RING_TIMEOUT_NORMAL``. The
forwarding FIFO holds 2,048 entries, one for every hand-off and one for every
start of a forwarded frame or piece within ``RING_TIMEOUT_BROKEN``. Hand-offs
and starts are each at least one minimum frame (672 ns) apart, so there are at
most 1,490 of them. These sizes hold with
both timeouts at most 500 µs and the lead time at most 20 µs.

An entry that finds its FIFO full is not set. A cyclic frame whose launch
entry does not fit is not launched, like a frame that finds no free tag, and
logs ``ERR_DEADLINES_FULL``. A non-cyclic frame waits at the gate until its
entry fits. When an extension, hand-off or forwarding entry does not fit, the
frame retires lost at once, is not forwarded, and logs ``ERR_DEADLINES_FULL``.
A frame is therefore never left without a deadline.

A cycle is closed when the pacer has passed its last slot, and complete when it
is closed and every frame launched in it has retired. Cycles complete in order.
On completion the input image swaps, the status words of the cycle's frames
become visible with it, and an interrupt can be raised. A lost frame's input
areas and WKCs are written with zero in the back bank before the swap.

Tag budget
~~~~~~~~~~

A cyclic tag is held from the build request until retirement, that is, for
the lead time, the flight and the time the return waits for its cycle.
1,024 - 16 = 1,008 tags serve cyclic frames. With F frames a fast cycle and a
tag life of C cycles, F x C must not exceed 1,008.

The requirement pairs 64 frames a cycle with 16 cycles of flight, which is
1,024 tags and leaves none for the reserved ones. With the reservation, 16
cycles hold for up to 63 frames a cycle (63 x 16 = 1,008), and 64 frames a
cycle allow a tag life of 15.75 cycles. 64 frames fit a port only in a fast
cycle of at least 64 x 672 ns = 43 µs, where 15.75 cycles are 677 µs, longer
than the 500 µs that the receive buffers allow. At the 31.25 µs minimum a port
carries at most 46 frames, and 1,008 / 46 = 21.9 cycles. The tags therefore
never limit a ring before the receive buffers do.

Timeouts
~~~~~~~~

RING_TIMEOUT_NORMAL must cover the flight of a frame launched on one port,
plus the reception of the longest frame and the return processing. A frame
launched on P crosses the ring in R_f, and one launched on S in reversed mode
in R_r, so the timeout is the longer of the two plus 12.3 µs + 2 µs, rounded
up. A shorter value loses intact frames, and a longer one holds a cycle open
longer after a frame is really lost. For the example ring it is 296 µs.

RING_TIMEOUT_BROKEN must cover the longest copy flight, R_f + R_r, plus the
same 14.3 µs, because the break position is not known when a frame is launched.
For the example ring it is 450 µs. Both must stay at or below 500 µs, because
the returns of later cycles wait in the receive buffers until a lost frame's
deadline has passed. The reset value of RING_TIMEOUT_BROKEN (1 ms) is above
this and is meant to be set by software.

Redundancy
----------

Detection
~~~~~~~~~

A break is suspected on any of these events: a port's link goes down, a copy
returns on the port it was launched from, a copy returns with a hop count below
N, a truncated return, a missing return, or a WKC shortfall on a partial copy.
A copy of a frame sent on both ports comes back partial by design, so its
return on its launch port and its short hop count are no break event.
Events caused by the block's own resets are excluded (see Clock domains and
resets). On the first event the ring enters broken mode, and every frame
launched from then on goes out on each port with link that is open.

The main device keeps an open state for P and S as a node does for its ports.
A port that loses link closes. A port that regains link while the ring is
broken stays closed, so nothing is sent on it and no copy is expected from it,
until the healing opens it at t0. Otherwise the frames sent on it after a
repair of segment 0 would enter node 1 through its closed port 0 and meet the
S copies that node 1 turns back on the path from port 0 to port 1, and both
would be discarded (a repair of segment N does the same at node N). A port
also opens when its ring is enabled.

The break position is the hop count k of a P copy that returns on P, which
puts the break in segment k, between node k and node k+1. Without such a copy
it is N minus the hop count of an S copy that returns on S. A port of the
main device that has lost link puts the break in segment 0 (P) or N (S) at
once, until a copy gives the position, because on a long ring those copies
take longer than two cycles to cross it. It is reported within two cycles.
A second break while broken leaves the position at the break nearest to P,
because the P copies return from it, and S copies no longer move a position
that a P copy has given. It is handled as described in Second break.

A copy of a frame sent in broken mode that returns on the other port, with F
clear and hop count N, has crossed the whole ring, so the ring is closed. This
happens after a break event that was not a break, such as a single bad FCS,
or with ``FORCE_BROKEN`` set. Such a copy gives no position, the S copy keeps
its time datagrams as NOP, and unless ``FORCE_BROKEN`` is set the ring returns
to normal mode from the next fast-cycle boundary, which counts as a healing.
Every node is then reached by its P copy with its own delay, so no delay is
rewritten. While the ring is broken and closed, the S copy of the system
frame returns first with hop count N and completes the frame, so the servo
gets no sample and holds its rate. With ``FORCE_BROKEN`` set on an intact ring
it holds for as long as the bit stays set. A real break that happens while
the ring is found closed is handled as a break in normal mode.

Forwarding
~~~~~~~~~~

A frame launched on one port alone whose copy returns partial on that port is
a caught frame. The break cut its path before it reached the nodes past the
break, so it is forwarded out of the other port, where those nodes complete
it. In normal mode caught frames are launched on P and forwarded out of S,
where nodes k+1 to N process them. A caught copy is handed to forwarding as
soon as it reaches the head of its main queue, whatever its cycle (see Receive
path), because its cycle cannot complete without it. A forwarded frame is
sent as received, whole or in pieces (see Forwarding in pieces), with F set
and its time datagrams turned into NOP, so that nodes past the break take no
stale time. It keeps its tag and its copy bit. Only its forwarded return is written into the image, and the
partial copy never is.

At hand-off the frame's deadline becomes the hand-off time plus
``RING_TIMEOUT_BROKEN``, which covers its wait for a gap on the other port.
When it starts on that port the deadline becomes the start time plus
``RING_TIMEOUT_BROKEN``, which covers its flight through the nodes past the
break. A caught frame that does not start or return within these is lost and
flagged. The schedule repeats every slow cycle, so a caught frame that has
found no gap on the other port for one slow cycle never will. It is then
dropped unsent, which frees its space in the receive buffer, and it is lost
at its deadline. A later caught frame at least as long is dropped at once. A caught copy is not handed off when the other port has no link or
is closed. It then waits for its cycle and is written as the frame's only
copy, and the frame retires with the WKCs of the nodes before the break.

Nodes past the break may already have applied the outputs of later cycles,
carried by copies launched on S after detection. The cycle number in the
header makes them skip the forwarded frame's outputs, while they still insert
their inputs and add to the WKCs, so that the frame completes and no drive is
taken back to an older setpoint. Its WKCs therefore do not show whether its
outputs were applied past the break, and as a rule they were not, because the
copies launched on S after detection reach those nodes before the first
forwarded frame does. Every forwarded frame is therefore flagged ``OVERTAKEN``
in its status word. The flag does not make the frame bad: its inputs and WKCs
are exact, and the outputs it carried were superseded at those nodes by a
later cycle's, which is what the cycle field is for. Software repeats an
output meant for one cycle only when its frame was overtaken.

Forwarding in pieces
~~~~~~~~~~~~~~~~~~~~

A caught frame is not always shorter than the gaps of the other port. A caught
cyclic frame whose time on the wire plus ``RING_GUARD`` exceeds ``RING_GAP``
would never find a gap that holds it whole, so it is forwarded in pieces,
each a frame of its own that carries a run of whole datagrams ("Fieldbus
protocol", Pieces). Every other caught frame, and every DC engine or DMA
frame, waits for a gap that holds it whole as before, because the DC engine
and the DMA take back only whole frames.

The forwarder cuts a piece when the other port has room for at least its
first datagram. It takes from the front of what remains of the caught frame
as many whole datagrams as end, with the piece's framing, ``RING_GUARD``
before the port's next cyclic launch, and at least one. A piece's framing is
its preamble, Ethernet and fieldbus headers, FCS and inter-frame gap, 46 bytes
or 368 ns, and a piece shorter than 60 bytes is padded like any frame. The
room is taken 40 bytes (320 ns) short, which covers the time from the choice
of the piece to the gate's answer, so that the gate does not refuse a piece
chosen a moment earlier. The forwarder finishes one caught frame before it
starts the next, so the pieces leave in datagram order and return in that
order. The time datagrams become NOP only in the piece whose first index is
0, because in every other piece the patched offsets hold bytes of other
datagrams. The system frame is never cut, because the return processor checks
its block area only in a whole copy, and it waits for a gap that holds it
whole.

A caught frame that can never be forwarded is dropped at once rather than
after a slow cycle at the gate, so the caught frames behind it do not wait:
a frame that is not cut and whose time on the wire plus ``RING_GUARD``
exceeds ``RING_GAP``, and a frame to be cut whose longest datagram, as a piece
with the 40-byte margin and ``RING_GUARD``, exceeds ``RING_GAP``. Either
retires ``LOST`` at its hand-off deadline. A piece that finds no room for a
slow cycle gives up the rest of its frame, which retires ``LOST`` at its
forwarding deadline.

The forwarder parses the caught copy once, when it has stored it, and keeps
each datagram's end offset, so it cuts at datagram boundaries without parsing
again. A returned piece is looked
up by its tag like a whole forwarded frame. Its datagram i, counting from 0
within the piece, is checked against descriptor f + i of the slot in the bank
recorded for the tag, where f is the piece's first index, and is merged exactly
as the same datagram of a whole forwarded copy would be. A piece whose
datagrams overrun the slot's descriptors, or do not match them, fails the
structure check.

The tag's record counts the pieces sent and the pieces taken and holds the
first index it expects next. The start of each piece renews the forwarding
deadline to that start plus ``RING_TIMEOUT_BROKEN``. A returned piece is taken
only when its first index is the one expected, which is true only when every
earlier piece has been taken, and the expected index then moves past its
datagrams. Arrival is marked per piece, and only the arrival of the last
piece, with every earlier piece taken, holds the frame from its deadline.
Only the last piece taken with every earlier piece taken completes the frame.
A piece that is lost or cut (truncated, bad FCS, stale or dropped as full)
leaves its later pieces untaken, and the frame retires ``LOST`` at the
forwarding deadline. Its input areas and WKCs, including those already written
by earlier pieces, are then zeroed, so no stale area is passed as good.

The caught copy stays in the forwarder's store until its last piece has left
(see Forwarded queue).

Break cost
~~~~~~~~~~

A break cuts the frames on the broken cable at that instant, which are lost
and flagged. On an ordinary cable that is one frame at most, but a cable whose
delay is a large part of T can hold frames of two cycles. Every caught frame
returns with exact inputs and WKCs, flagged ``OVERTAKEN`` but good, so only
the cycles of the cut frames are flagged, which is the cycle of the break
unless the cable is that long. With the break in
segment k, frames are caught over a window W, from the launch of the first
frame still between P and the break when it happened until the decision point
of the last frame launched on P alone before detection. W is the P copy's
flight to node k and back plus about 13.3 µs to receive and check the first
partial return, so at most R_f + R_r + 13.3 µs. The cycles that hold a caught
frame, at most ceil(W / T) + 1 of them, carry ``OVERTAKEN`` frames, and only
the cycles of the cut frames are flagged as bad. The frames launched
after detection go out on both ports and merge complete.

On the example ring at T = 31.25 µs, a break in segment 1 catches frames for
W of about 15 µs, within its own cycle or the next. A break in segment 255
catches frames for up to 448.7 µs, whose cycles, up to 16 of them, complete
with exact inputs and WKCs and with some outputs overtaken at node 256.

The caught frames must complete within the flight budget B. Three resources
set it, and B is the smallest of their limits:

- Deadlines. A caught frame that does not start within ``RING_TIMEOUT_BROKEN``
  of its hand-off, or of its previous piece's start, is lost, and
  ``RING_TIMEOUT_BROKEN`` is at most 500 µs.
- Receive buffer space. Every byte that reaches the early port while the
  oldest incomplete cycle waits stays in its buffer, and the caught copies
  stay there until their last piece has left. 64 KiB at a cyclic load ρ on
  the wire last 524 µs / ρ.
- Tags. Every frame launched while the oldest incomplete cycle waits keeps its
  tag. With F frames a fast cycle, 1,008 cyclic tags last 1,008 x T / F.

For the rings of the break tests the deadlines set B at 500 µs, because the
buffers last at least 1.4 ms and the tags at least 7.8 ms.

The forwarding bound has two parts. First, the longest datagram D of any
cyclic frame, with a piece's framing and the guard band, must fit the widest
gap of the schedule on the other port:

   8 ns x (D + 46) + RING_GUARD  <=  RING_GAP,

or a frame holding that datagram can never be forwarded. Second, the backlog
of caught frames must drain within B. Let ρ be the share of the slow cycle
T_s that the cyclic frames take on the wire, each with its framing, and u the
share that the other port can forward. Each gap g_i of the schedule costs
the guard band, the framing of the piece that continues a frame into it, and
up to D - 1 bytes of datagrams that do not fit at its end, so

   u = Σ max(0, g_i - RING_GUARD - 368 ns - 8 ns x (D - 1)) / T_s.

The caught frames return at up to rate ρ and leave at rate u, so for ρ above
u a backlog of (ρ - u) x W builds up and drains in (ρ - u) x W / u. A caught
frame crosses the ring once partly on each side, so its flight is at most
R_f + R_r, plus up to one fast cycle T of waiting for a gap, plus the backlog:

   R_f + R_r + T + max(0, ρ - u) x W / u  <=  B.

For the example ring at T = 31.25 µs, R_f + R_r + T = 466.7 µs and W is at most
448.7 µs. At ρ = 0.45 with u = 0.50 there is no backlog and the bound holds.
At ρ = 0.6 with u = 0.35 the backlog term alone is 0.25 x 448.7 / 0.35 =
320 µs, so a break in the part of that ring next to S delays the cycles after
detection beyond the flight budget. A break next to P catches few frames (W is
small) and stays within the bound at either load.

The 256-node ring of the break tests (``top_break_middle``,
``top_break_frame``, built with seed 1) has R_f + R_r = 118.4 µs, so
W = 131.7 µs, with T = 31.25 µs and ``RING_GUARD`` = 1 µs. Its table carries
a logical exchange of E bytes each way: a LOG_RW datagram of 12 + 2E bytes
in slot 1, a LOG_WR datagram of 12 + E bytes in slot 3, and small read
datagrams. The tests run E = 600, where D is 1,212 bytes and needs 11.06 µs
against a widest gap of 5.95 µs, so slot 1 can be forwarded neither whole nor
in pieces and the ring lies outside the bound. The first part of the bound
holds up to E = 365 (D = 742 bytes in a gap of 7.32 µs), and the whole bound
up to E = 278, where ρ = 0.35, u = 0.10, D = 568 bytes and the flight is
482.5 µs. The table of ``top_break_middle_fit`` and ``top_break_frame_fit``
(E = 200) has ρ = 0.29, u = 0.28 and a flight of 155.1 µs. At every E that
meets the first part, every frame of this table also fits a gap whole,
because the frame with the longest datagram holds no other, so none of its
caught frames is cut into pieces. The figures above come from the table's
descriptors and the ring's round trip as the testbench computes them.

Within the bound the deadlines never cut a caught frame short. Its launch
deadline is extended to its launch plus ``RING_TIMEOUT_BROKEN``, which covers
its partial return (R_f + R_r + 13.3 µs). The hand-off deadline covers the
wait for a gap and the backlog, at most 500 µs less R_f + R_r, and the
forwarding deadline covers the flight through the nodes past the break. In the
case of a break in segment 255 at ρ = 0.45, with frames of 1,000 bytes at 0 µs
and 700 bytes at 8.5 µs, a caught slot 0 frame is handed off 443.5 µs after
its launch, 6.0 µs into a cycle. Its hand-off deadline is 893.5 µs after the
launch, it starts on S at the gap that opens at 14.3 µs, 451.8 µs after the
launch, and it returns complete about 12 µs later.

Merging
~~~~~~~

Copies merge by tag in the input image. The first copy writes all of its
datagrams. For the second, a datagram whose WKC is zero is skipped, one whose
first-copy WKC is zero overwrites, and one processed by both copies is ORed
in, which is exact because inputs are sent as zero. The WKCs are summed.

Positions count along each copy's own path, so in broken mode a
position-addressed datagram names different nodes in the two copies. When
both copies return a nonzero WKC for such a datagram, the frame is flagged as
a structure fault and the ORed data are not passed as good. Cyclic and DC
engine traffic therefore uses configured and logical addresses.

Healing
~~~~~~~

While broken, the redundancy manager reads the port status of nodes k and
k+1 in every system frame. Healing is seen when port 1 of node k and port 0 of
node k+1 both report link (for k = 0 or k = N the main device's own port
stands in for the missing node). Both ports are still closed, so the ring
runs on in broken mode until the manager opens them.

The choice of direction below comes from the DC node table, and the opening
times are given in the nodes' system time, so the manager heals only a ring
that the DC engine has measured at least once since reset. Before that a repaired ring stays broken
and keeps launching on both ports, and software can open the two node ports
itself with DMA frames.

Every copy is processed in its own launch direction (see "Fieldbus protocol",
section Node processing), so the ring can run with either port as its only
launching port. The manager uses this to choose a direction in which every
node sees its new frames arrive after its old ones. No node then has to send
two streams out of one port, which an on-the-fly node could not do.

Let s_P be the time from a launch SFD on P to the SFD at port 0 of node k, and
s_S the time from a launch SFD on S to the SFD at port 1 of node k+1, both
from the DC node table. The repaired segment's delay d_k is taken as zero
because it has not been measured, which only adds margin.

- When s_P + f_k >= s_S + r_(k+1), the manager heals to normal mode. From a
  fast-cycle boundary t0 every frame is launched on P alone. Nodes k+1 to N,
  which were reached from S, are then reached through the repaired segment no
  earlier than before, so the last S copies leave node k+1 through port 1
  before the first frames from P arrive at it.
- Otherwise the manager heals to reversed mode. From t0 every frame is launched
  on S alone as an S copy, processed by nodes N down to 1 and expected back on
  P with hop count N. Nodes 1 to k, which were reached from P, are then
  reached through the repaired segment later than before, so the last P
  copies leave node k through port 0 before the first frames from S arrive at
  it.

The opening times are written to both nodes before t0, in each node's own
system time. They are taken from the node itself rather than from the DC node
table: while broken, every system frame reads SYSTEM_TIME of nodes k and k+1,
which each node gives at the SFD of that frame, and the manager subtracts the
frame's launch time. The result a_k (a_(k+1)) is the node's path time s_P
(s_S) plus its time error at that moment.

- node k opens port 1 at t0 + a_k - 336 ns;
- node k+1 opens port 0 at t0 + a_(k+1) - 336 ns.

Consecutive SFDs on one path are at least 672 ns apart, so each opening time
falls at least 336 ns after the SFD of the last frame launched before t0 and
336 ns before that of the first launched from it. The rule is that the change
of a node's time error between its last time read and its opening must stay
below this margin of 336 ns. A node that is synchronized keeps its error
within 20 ns. A node that is held, or whose delay is being rewritten after an
interrupted healing measurement, can be off by more than a path delay (1.1 µs
in ``top_break_sweep``), which the table's s_P or s_S would not show and which
the read removes. The node's own oscillator is within 100 ppm, and the
loop of the nodes used at the top level corrects by at most 500 ppm, so a
node held at that correction stays within the margin for 560 µs after its
read. The manager therefore takes the opening times only from reads whose
copies were launched at most 560 µs before t0. The arrivals are those of the
last reads before the HOLD answer, and t0 lies three fast cycles after the
boundary announced before that answer, so a read is at most four fast
cycles, the round trip and the lead time older than t0. A ring meets the
bound when these three together stay below 560 µs, which the rings of the
top-level tests do at fast cycles of 31.25 and 40 µs. Otherwise the
healing starts again from new reads, and a ring whose fast cycle is too long
for the bound is never healed and keeps running on both ports, which loses
no cycle. Frames launched before t0 are turned back as before, and their copies
return and merge as usual. The frames from t0 are expected on one port with
hop count N. The manager confirms from the port status that both ports
opened, and a port that did not open shows up as a new break.

In a healing to reversed mode node k+1 turns the last S copies of broken
mode back into its path from port 0 to port 1, which a frame launched on P
from t0 also takes. Node k does the same with the last P copies in a healing
to normal mode, for a frame launched on S. No acyclic frame therefore leaves
the port that the new mode does not launch on, from the switch until those
copies have passed, for the difference of the two path times plus the
longest frame ("Interface", Redundancy). This holds back the first frames of
the DC engine's healing measurement, whose latch frames go out on both
ports.

In reversed mode the ring is complete and every cycle is complete, with S and
P exchanging roles for launch and return. Every node has the delay of its path
from S.

The ring returns to launching on P at a fast-cycle boundary t1. The two
directions have separate paths in every node (see "Fieldbus protocol",
section Node processing), so the last S copies and the first P copies never
meet in a node. What the return can break is the order of the outputs. A node
reached by the first P copy before the last S copies skips their outputs,
which are older, while counting them in the WKC. The manager therefore returns
by itself only at a boundary preceded by an idle time, after the cycle's last
cyclic launch, at least as long as the largest difference Δ between a node's
path time from S and its path time from P. The scheduler knows that idle time
from the table. When the table leaves no such idle time the ring stays in
reversed mode, which loses nothing. Software can order the return with
``RETURN``, and then the frames launched on S within Δ less the idle time
before t1 are flagged ``OVERTAKEN``, which is at most ceil(Δ / T) cycles.

Every node's path changes at the return, so the time is handled as at a
healing. Before t1 the DC engine sets HOLD in every node with a write of
DC_CONTROL to each node in its own frames on S, whose WKCs confirm it, and the
manager takes the first suitable boundary after that as t1. The servo holds,
because the reference node's path changes. After t1 the engine writes each
node, in one datagram per node, its delay of the path from P, computed from
the DC node table, and DC_CONTROL with HOLD clear, and the P copy carries the
source datagram again once every write has returned. Nothing is measured, because the healing measurement
(below) has already measured the repaired segment. HOLD lasts about two
flights and a few cycles, well under 10 ms.

In the worked case of a break in segment 1 whose copies from S reach node 2
100 µs after the frames from P reach node 1, s_P + f_1 is far below
s_S + r_2, so the ring heals to reversed mode and no cycle is lost. With the
example ring the choice switches at k = 91 (for k = 91, s_P + f_k = 91 x 100 +
91 x 1,000 = 100.1 µs against s_S + r_(k+1) = 165 x 100 + 165 x 500 = 99.0 µs,
so the ring heals to normal mode).

The time at healing is handled per node with HOLD, because from t0 one copy
reaches both the nodes whose path changes and those whose path does not.

- Healing to normal mode changes the path of nodes k+1 to N from S to P.
  Before t0 the DC engine sets HOLD in those nodes, writing to each in its
  copy from S, and waits for the writes' WKCs. Nodes 1 to k keep their path
  and their time.
- Healing to reversed mode changes the path of nodes 1 to k from P to S.
  Before t0 the engine sets HOLD in those nodes through their copies from P.
  Nodes k+1 to N keep their path and their time. The servo holds from t0,
  because node 1's path changes, and the S copies carry the source datagram as
  NOP until node 1's new delay has been written (see DC engine). A healing
  from segment 0 changes no path.

After t0 the engine measures the ring and writes each held node its new
DELAY together with DC_CONTROL in one datagram, which clears HOLD, except for
node 1 in reversed mode, which stays held as the source. A node applies the
two writes of a datagram together, so it never takes the time with HOLD clear
and an old delay. The healing measurement uses a rate baseline of 2^24 ns
(16.8 ms), whatever ``DC_ROUNDS`` holds, and writes DELAY only, because every
node is already synchronized. On the example ring a node is then held for
about 25 ms: the HOLD writes and the wait for t0 (about 2 ms), the baseline,
the reads of the latches after each round and the final writes (about 6 ms).
At 0.1 ppm/s of wander a node whose rate is held drifts by half of 0.1 ppm/s
times the square of that time, 0.03 ns, where a baseline of 2^30 ns would
allow 57 ns.

A healing measurement that fails for a lost or short frame is repeated, up to
four attempts in all (about 0.1 s of HOLD and 0.5 ns of drift). When the last
attempt fails, when the ring breaks again or when software aborts it, the
engine writes every held node the delay of its present path computed from the
DC node table, taking the repaired segment at its last measured delay, again
in one datagram with HOLD clear, and sets ``FAILED``. Those nodes are then off
by the change of that segment's delay until a measurement succeeds. After a
new break the writes wait for its position, and the nodes past it get the
time datagram as NOP meanwhile, as at any break. HOLD is therefore never left
set by a measurement that ends.

Second break
~~~~~~~~~~~~

A second break while broken leaves nodes that neither copy reaches: with
breaks in segments k and m (k < m), the P copies return with hop count k,
the S copies with N - m, and nodes k+1 to m receive nothing. The manager
sees this from the two hop counts, whose sum falls below N, and counts it as
a break. The position stays k.

A repaired break cannot be healed while the other remains, because the node
past it cannot be reached to write its opening time. The protocol resolves
this ("Fieldbus protocol", Closed ports and timed opening): a node that has
received no frame for 2^21 ns is isolated and opens at once a port that gains
link. Once the nodes between the breaks are isolated, a port at one break
that gains link is opened on the far side by the isolated node itself, and
the manager opens the near side at once (node k's port 1, node m+1's port 0,
or P or S of the block at segment 0 or N). No copy straddles the join,
because no frame passes the isolated nodes and the join only lengthens the
line from one port. The other break must still have no link, or the
lengthened line would pass its closed port. The join counts as a healing.
The copies then show one break again, at m after a join of segment k and at
k after a join of segment m, and the remaining break is healed as a first
one, with the timed opening above.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step (breaks first in segment k, then m)
     - ``RED_STATUS``
     - ``RED_BREAKS``
     - ``RED_HEALS``
   * - first break seen
     - broken, position k
     - 1
     - 0
   * - second break seen
     - broken, position k
     - 2
     - 0
   * - segment k joined, P copies reach m
     - broken, position m
     - 2
     - 1
   * - segment m joined instead, S copies reach k+1
     - broken, position k
     - 2
     - 1
   * - remaining break healed
     - normal or reversed
     - 2
     - 2

With the second break nearer P (m first, then k), the position moves from m
to k when the P copies show it, and the steps are the same. The manager
knows only when it saw the second break, so it takes the nodes as isolated
2^21 ns after that, and joins a port only when a read launched after that
time found it without link. A port that gained link earlier, or whose link
came before such a read reached it, is never joined, because the node past
it may have kept its own port closed, and the ring stays broken until it is
enabled again. The same holds when both breaks have link when the nodes are
taken as isolated.

After a join of the far break the DC engine rewrites the nodes k+1 to N for
their path through S, as after any position. After a join of the near break
the nodes k+1 to m, now reached from P, keep the delay they last had.

Breaks in reversed mode
~~~~~~~~~~~~~~~~~~~~~~~

A break while the ring runs in reversed mode is handled with P and S
exchanged. The frames launched on S alone before detection that return
partial on S are caught frames. They are handed off at the head of the main
queue of S, forwarded out of P with their copy bit kept, processed by nodes k
down to 1 on their way back to P, and flagged ``OVERTAKEN``. Their deadlines
are those of the normal FIFO, extended once when they fall due while the ring
is broken, and then set afresh at hand-off and at the start on P (see
Deadlines). From detection every frame goes out on each port with link, as
after any break, and the break position follows from the returned copies in
the same way.

The path of nodes 1 to k changes from S to P. The P copy therefore carries
both time datagrams as NOP until the engine has written those nodes their
delay of the path from P, computed from the DC node table, with HOLD clear in
node 1, and has seen every write return. The servo holds meanwhile, because
node 1's path changed. Nodes k+1 to N keep their path, their delay and the
main device's time from the S copy. The break cost bound applies with the
roles of P and S exchanged, with u the share of P in which a forwarded frame
fits. On the example ring a break in segment 200 catches the S copies
launched within about 108.5 µs (their 95.2 µs round trip to node 201 and the
13.3 µs to receive the first partial return), up to five cycles at
T = 31.25 µs. They are forwarded out of P, cross nodes 1 to 200 and back in
340.2 µs, and complete within the 435.4 µs that R_f + R_r allows.

Servo
-----

The servo takes one sample a cycle. The reference node (node 1 of the selected
ring) writes into the source datagram its time minus its delay, which
is its view of the instant the frame left the main device. The sample is that
value against the egress timestamp of the copy that reached the reference
node. A sample from a frame launched before the last step is discarded, and
after a step the median history and the integrator restart from the first new
sample.

The servo applies a median of three, steps the time when the offset passes
the threshold, and otherwise runs the PI loop with gains of a 16-bit mantissa
and a shift, with the integrator clamped for anti-windup. Every right shift
rounds to nearest, ties to even. It holds its last rate when samples stop,
which includes every cycle in which the copy that reaches the reference node
carries the source datagram as NOP, so it holds while that node's delay is
being rewritten after a break, a healing or a return that changed its path.
The servo runs once a cycle, so one multiplier shared over several core
cycles is enough. The other ring gets the main device's own time in its
main-time datagram.

DC engine
---------

Measurement
~~~~~~~~~~~

A latch round sends a latch frame on P and, when it has arrived at S, a
second one back from S. Every node latches the first at port 0 and the second
at port 1 in its own time, and the main device timestamps all four ends, so it
stands as node 0 and node N+1 of the delay formula in "Fieldbus protocol".

The node clocks run up to ±100 ppm off and L_j spans up to a whole round trip,
so each L_j is first brought onto the main device's time scale. The engine
estimates each node's rate from its port 0 latches of the first and last rounds
against the P egress timestamps of the same frames, over a baseline of at least
10 ms chosen as a power of two nanoseconds so that the ratio is a shift, and
scales L_j with one multiply. Sixteen rounds are summed and shifted with
rounding. The engine reads the latches, forward and return times with
configured-address reads, and each node's system time, then computes and
writes every node's offset and delay. It writes DELAY and DC_CONTROL in one
datagram (they are adjacent at 0x0040 and 0x0044), with HOLD clear except in
node 1 of the reference ring in reversed mode, so every measurement also
clears any HOLD left in a node. From then on it sends the reference time in
every system frame.

Delays and the reference time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A node's DELAY is its path delay from the launch at the main device, along the
copy that reaches it. In normal mode that is the path from P. The DC node table
(256 entries per ring) keeps each segment's delay and each node's forward and
return times, so the engine can compute the path from either port without a
new measurement.

Every system frame carries two time datagrams ahead of the other block
datagrams, each of 20 bytes: the source datagram at byte 22, addressed to
node 1 (``REF_ADDRESS``), and the main-time datagram at byte 42, addressed to
0xFFFF. In each copy each of them goes out as REF_TIME or as NOP by these
rules.

- The source datagram is REF_TIME in a copy on the reference ring that
  reaches node 1, once node 1's DELAY for that copy's path has been written
  and the write has returned with its WKC. Otherwise it is NOP.
- The main-time datagram is REF_TIME in an S copy, and in any copy on the
  other ring, once every node that processes the copy and is not held has the
  DELAY of that copy's path, written and returned. Otherwise it is NOP. In a P
  copy of the reference ring it is always NOP, because node 1 comes first and
  the source datagram serves every later node.
- Node 1 of the reference ring is held (HOLD) while the S copies that reach it
  carry the main-time datagram, so that the reference node never takes the
  main device's time. HOLD does not stop it from acting as the source.

In an S copy that carries both, nodes N to 2 meet the source datagram before
node 1 has written it and take the main device's time, and node 1 writes its
own time for the servo and takes nothing, so no node takes the time twice.
The rules give these forms on the reference ring once the delays are in place.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - State
     - P copy (source, main time)
     - S copy (source, main time)
   * - normal
     - REF_TIME, NOP
     - not sent
   * - broken in segment k of 1 to N - 1, new delays not yet written
     - REF_TIME, NOP
     - NOP, NOP
   * - broken in segment k of 1 to N - 1, new delays written
     - REF_TIME, NOP
     - NOP, REF_TIME
   * - broken in segment 0, new delays not yet written
     - not sent
     - NOP, NOP
   * - broken in segment 0, new delays written, node 1 held
     - not sent
     - REF_TIME, REF_TIME
   * - broken without a position, or found closed
     - REF_TIME, NOP
     - NOP, NOP
   * - reversed
     - not sent
     - REF_TIME, REF_TIME

A break in segment N leaves the P copy alone, with the forms of normal mode.
While delays are being changed the same rules give the forms in between. For
example, after a break in reversed mode the P copy carries NOP in both until
nodes 1 to k have their delays of the path from P.

At a break the path of nodes k+1 to N changes, and a copy from S reaches them
in the first cycle after detection, long before their new delays can be
written. A node that added its old delay would be wrong by up to the whole
ring. The S copy therefore carries both time datagrams as NOP until the engine
has written the new delays of nodes k+1 to N, computed from the table, and
has seen every write return with its WKC. Those nodes take no sample
meanwhile and keep their last rate. Nodes 1 to k keep their path and their
time. When k is 0 the reference node itself is past the break. The engine
then writes node 1 its new delay with HOLD set in the same datagram, and the
main device's servo holds its last rate until that write has returned.

In broken mode the nodes past the break get the main device's time from the
main-time datagram, and with the break in segment 0 node 1 writes the source
datagram of the same S copy for the servo. The servo keeps the main device's
time within 10 ns RMS of the reference node.

At healing the same frame reaches both groups, so the withholding is done per
node with HOLD, as described under Healing. The engine's frames go through the
acyclic gate. A measurement fails if the ring breaks during it.

Scheduler and table
-------------------

Each ring has 64 slots. Each slot has a class, an offset and a range of
datagram descriptors. The fast cycle is 31.25 µs to 1 ms, and the slow cycle
an integer multiple of it up to 10 ms. Slots are kept sorted by offset within
each class, so the pacer steps through them and never searches. Slot 0 is the
system frame. It launches at offset zero of every fast cycle and carries,
ahead of the descriptors that software gives it, the two time datagrams
and any datagrams that the DC engine and the redundancy manager have queued.

The table has an active and a shadow bank. Software edits the shadow and
requests a commit. The banks swap at the first build request of the next slow
cycle, that is, at its boundary minus the lead time, and the pacer starts the
new bank's lists from their first slots. The bank is recorded in each tag at
build time, and returns are checked against it. The old bank becomes writable
only when the tracker reports that none of its frames is outstanding, and
until then the shadow reports busy. On every commit the scheduler also
computes each port's largest gap between cyclic frames, which the DMA uses to
reject an acyclic frame that could never be sent and which bounds forwarding.

Process images
--------------

Each ring has 16 KiB of outputs and 16 KiB of inputs, each in two banks of
128-bit lines on single-port SRAM macros. The cores write the output back bank
and the builder reads the output front bank. The return processor writes the
input back bank and the cores read the input front bank. Partial AXI writes
use read-modify-write, because the macros have no write mask.

Outputs
~~~~~~~

The output banks swap only after software commits. Software writes a cycle's
outputs, waits for the write responses and writes RING_OUTPUT_COMMIT. The
commit is taken at the next swap point, the build time of the next fast cycle
(boundary minus lead). Without a commit the builder reads the same front bank
again and the back bank stays writable, so a cycle in which software is
late repeats the previous outputs whole rather than mixing old and new ones.

A commit closes the back bank to writes. From the commit until the swap,
every write burst to that ring's output image is refused with SLVERR and
writes nothing, so a write meant for the next cycle cannot join the committed
one. Software therefore waits for COMMIT_PENDING to clear before it writes
the outputs of the next cycle. Holding such bursts in the port instead would
stall the shared write channel, and with it the other ring's outputs, for up
to a fast cycle. Reads of the output image are not refused.

A swap waits until every burst accepted on the output image has ended, and
from the moment the swap is due no new burst is accepted on that image until
it is done. Every burst therefore lands entirely in one bank. A manager that
stalls its write data delays the swap and can leave the first frames of the
cycle not launched, which their status shows.

Without a stalled manager the swap waits at most for the four write and four
read bursts that the image port accepts at once, all 256 beats long on the
same output image. A narrow write beat is a read-modify-write of three cycles
of the back bank and a read beat takes one, so the wait is at most
4 x 256 x 3 + 4 x 256 = 4,096 core cycles (8.53 µs).

After a swap, a copy engine brings the new back bank up to date with the lines
written in the cycle before, at most 1,024 lines. The copy takes one core cycle
a line (2.14 µs for 1,024 lines) and shares the front bank with the builder, so
it takes up to 4.3 µs while the builder reads at full rate. An access to a
line of the back bank that the copy has not reached, from a core or from the
return processor, has that line copied first, and the next swap waits until
the copy has finished. The builder reads the front bank, which is the copy's
source, so its reads need no interlock.

Inputs
~~~~~~

The input banks swap at cycle completion. The swap waits until every read
burst accepted on the input image has ended, and accepts no new one until it is
done, so a burst reads one cycle. Returns of the next cycle wait in the receive
buffers meanwhile. An input swap counter increments with each swap and is
readable through the image port. Software reads it before and after reading a
cycle's inputs over several bursts, and the data belong to one cycle when the
two values are equal. The same copy rule as for outputs applies to the return
processor's writes after an input swap.

Acyclic DMA
-----------

Software posts descriptors to a ring of them in system memory. The DMA fetches
descriptors and frames with up to eight outstanding AXI reads into an acyclic
slot memory of eight 2 KiB slots shared by both rings, at most six of them
held by one ring. A slot holds its frame from fetch through launch and return,
so the acyclic frames in flight are bounded by the slots. A returned frame is
merged in its slot, written back to its buffer, and its descriptor gets a
completion status (returned, lost, WKC, timestamps). A frame longer than its
ring's largest gap, a frame that waits at the gate past a programmed time, AXI
error responses, malformed descriptors and lost frames each mark the
descriptor, free the slot, log an error and raise the interrupt. The DMA then
skips or halts as configured, and restarts on command.

Registers and errors
--------------------

The AXI4-Lite port reaches the configuration, the table shadows, status,
statistics, the error log and the interrupt controller. Every error defined in
"Interface" logs a record (code, ring, port, tag, system time) in a FIFO and
sets a cause bit, and one interrupt line ORs the enabled causes.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Memory
     - Size
     - Use
   * - process images
     - 2 rings x (16 + 16 KiB) x 2 banks = 128 KiB
     - one port per bank, banks swapped
   * - receive buffers
     - 4 x 64 KiB = 256 KiB
     - written from the MAC, read by the return processor and for forwarding
   * - forwarded queues
     - 4 x 1,024 start addresses
     - one per receive buffer
   * - transmit frame memory
     - 2 x 8 KiB
     - written by the builder, read by two port streams
   * - tag records, free list
     - 2 x 1,024 entries each
     - one lookup and one update per frame event
   * - deadline FIFOs
     - 2 x (3 x 1,024 + 2,048) entries
     - one push per deadline set, head compared every cycle
   * - frame table
     - 2 rings x 2 banks x (64 slots + 512 descriptors)
     - read by the builder and the return processor
   * - DC node table
     - 2 x 256 entries
     - sequential
   * - acyclic slots
     - 8 x 2 KiB
     - DMA, transmit and return

A forwarded queue has an entry for every frame that its buffer can hold
(65,536 / 72 bytes for the shortest frame is 910), so it never fills before the
buffer does. Arrays over 4,096 bits sit
behind the RAM wrapper, which maps them to the ASAP7 SRAM macros, single-port
with no write mask.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Figure
   * - core cycle
     - 2.083 ns, so no path longer than a 32-bit add
   * - line rate per port
     - one byte per 8 ns, 125 MB/s
   * - shortest frame on the wire
     - 84 bytes with preamble and gap, 672 ns
   * - frames per 31.25 µs fast cycle on one port
     - at most 46
   * - builder and return processor width
     - 32 bits per core cycle, 1.92 GB/s
   * - flight budget
     - 500 µs, 16 fast cycles at 31.25 µs
   * - supported ring
     - R_f + R_r at most 500 µs
   * - receive buffer
     - 64 KiB, 524 µs of full-rate returns
   * - cyclic tags
     - 1,008 per ring, 63 frames a cycle over 16 cycles
   * - image copy after a swap
     - at most 1,024 lines, 2.14 µs alone and 4.3 µs beside the builder
   * - output swap wait for accepted bursts
     - at most 4,096 core cycles, 8.53 µs
   * - lead time
     - 10 to 20 µs
   * - delay measurement rate baseline
     - at least 10 ms, so under 1 ppm and 0.3 ns over a 280 µs span

Launch accuracy
~~~~~~~~~~~~~~~

The requirement is that every cyclic frame starts within one 8 ns slot of its
offset.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Contribution
     - Figure
   * - choice of the nearest transmit clock edge
     - ±4 ns
   * - transmit time map
     - about 0.1 ns
   * - transmit latency of the port
     - fixed, removed by PORT_TX_LATENCY
   * - total
     - within ±4.1 ns of the offset

This holds only if the port is idle and the frame is built when the launch
comes. The gate keeps every acyclic frame a guard band clear of the next
launch, and the guard band must be at least the 96 ns gap plus one 8 ns
transmit period plus the FIFO crossing, so 112 ns.

The lead time must cover everything between the build request of slot 0 and
its launch. Slot 0 is built after the output swap, which can wait 8.53 µs
for accepted bursts (see Outputs). Building the longest frame takes about
1 µs (1,514 bytes at 4 bytes per core cycle, 0.8 µs, plus the table and image
reads), and the frame must be complete 256 ns before its launch. The lead
time must therefore be at least 8.53 + 1.0 + 0.26 µs, rounded up to 10 µs.
The builder works about 15 times faster than the wire, so the frames after
slot 0 catch up. A shorter lead is accepted, but a swap that waits for long
bursts can then leave the first frames of the cycle not launched.

Timestamp accuracy
~~~~~~~~~~~~~~~~~~

The requirement is one 8 ns period plus a fixed, calibrated latency.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Contribution
     - Figure
   * - SFD sampled on the GMII clock
     - one 8 ns period
   * - time map of the GMII domain
     - about 0.1 ns
   * - receive or transmit latency of the port
     - fixed, removed by the port's latency register

A single observation of a Gray-coded count carries one core cycle of
synchronizer uncertainty, which would add 2.08 ns. The 480 MHz and 125 MHz
clocks beat through 25 phases every 200 ns, 1/12 ns apart, so each map takes
the earliest-arriving estimate over a window of transitions and tracks the
domain's rate, which leaves about 0.1 ns. A receive clock comes from the link
partner and may run 100 ppm off the core, which the map's rate term follows.

In the delay measurement a segment takes four timestamps, each within one
8 ns period, and two cable crossings with 2 ns of jitter. The average over 16
rounds removes the quantization only if the phase of neighbouring clocks moves
between rounds. Two neighbouring oscillators closer than about 0.8 ppm move
less than one period over the 10 ms baseline and keep part of their quantization
error in the average.

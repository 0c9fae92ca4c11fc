Verification plan
=================

The block is verified against "Fieldbus protocol" and "Interface" by
self-checking SystemVerilog testbenches built from modules with tasks. Every
test runs under Verilator in timing mode with assertions on, and under the
four-state simulator, on fixed seeds, and prints one PASS line. Expected values
come from the reference model, from an independent model in the testbench, or
from figures worked by hand from the specification, never from the design. A
testbench that cannot run, times out on its cycle watchdog or reaches no PASS
line fails.

In the tables below, *exists* means that the test is in the repository and
runs in ``make test``, and *planned* means that it is not written yet.

Testbench architecture
----------------------

The top-level testbench instantiates ``bdc_top`` with the models of
``dv/models`` around it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Model
     - Role at top level
   * - ``bdc_ring_model`` (two)
     - nodes of ring 0 on ports 0 and 1 and of ring 1 on ports 2 and 3, each
       with its two ``bdc_gmii_phy_model`` and N+1 cables
   * - ``bdc_axil_master_bfm``
     - host on the register port, with random back-pressure
   * - ``bdc_axi_master_bfm``
     - application cores on the image port, several bursts outstanding
   * - ``bdc_axi_memory_model``
     - system memory behind the DMA port, with latency, back-pressure and
       error ranges
   * - clock and reset generator
     - core clock of 25/12 ns, the shared transmit clock, four receive clocks
       from the PHYs with offset and wander, and each reset on its own
   * - sync and latch monitor
     - edge times of ``sync_out`` and stimulus on ``latch_in``

The ring model carries every frame that the block sends through its nodes as
a transaction with the true time of each hop, and hands the returned frame to
the PHY at its computed SFD time. The nodes keep their registers, mapping
windows, output cycle, ports and drifting clocks, and the model reports the
true system time of every node at any instant. Breaks, healing and timed
openings act at the instant they are called, including inside a frame. The
models, their interfaces and their limits are described in the README of
``dv/models``.

Reference model
---------------

One transaction-level reference model (``dv/ref``) predicts what the block
must do from the register writes, the image writes and the frames that come
back from the ring model. It is written from the specification by an engineer
who has not read the RTL. It keeps:

- the registers outside the ring windows with their reset values, writable
  bits and refusal rules, and the ring settings with their locks and range
  checks;
- the frame table of each ring with its shadow bank and the commit check with
  its reasons in order, and the largest gap that a commit computes;
- from the table, the launch time, slot, cycle number and every byte of every
  cyclic frame except the tag and generation, which the specification leaves
  to the design;
- the output image as written and the front bank in force at each swap
  point, with the output commit rule;
- the input image and status words of every completed cycle, from the copies
  that the ring model returned and the outcome of each frame (returned, lost,
  not launched, WKC short, length error). A frame is complete once a copy
  has returned for every copy launched, on whichever port it arrives, so a
  partial copy on an intact ring completes its frame;
- the outcome of a disable for each frame of the cycle in progress, from
  the write that clears ``ENABLE`` and the frame's build time (launch time
  less ``RING_LEAD``). The instant of the write is taken as lying between
  its address handshake and its response at the register port. A frame
  built more than 10 ns before the handshake must launch, one built more
  than 10 ns after the response must not launch and retires
  ``NOT_LAUNCHED`` with no error record, and either outcome is accepted in
  between ("Interface", Ring settings and status). Both scoreboards count
  such frames, so the frame error cause is expected after the drain.

The scoreboard of the top-level testbench keeps the rest: the tag of every
frame on the wire, which must not be in flight already and whose generation
must follow the previous use of the tag, the deadline of each frame, the
expected error log records derived from the faults it applies, and the clock
offset between simulation time and system time. The model does not predict
what the nodes answer, because the ring model is the independent model of
the nodes, and it does not yet model broken mode, merging, the DC engine or
the DMA.

Distributed clocks are checked against ``bdc_ref_dc`` of the reference
model, which takes every true value from the ring model's own cables, nodes
and clocks and never from the block: each segment's delay, each node's path
delay from P and from S, and each node's system time at any instant. It also
keeps the DC engine's register group and the forms of the two time datagrams
per copy. While the servo runs, the block's own time at an instant is taken
from the rising edges of ``sync_out``, each two to three core periods after
its programmed time, and by interpolation between two edges.

The clock offset comes from a read of ``TIME_NS_LO``, ``TIME_NS_HI`` and
``TIME_FRAC``. The snapshot is taken in one core cycle between the read
address handshake and the response, so the offset is known only as one of the
few values a core period apart that this window allows. Launch accuracy is
reported for the best of these offsets, which must meet the specification's
±4 ns plus the map error (4.1 ns), and so the requirement's one transmit slot.
The width of the window is printed with the figure. A launch error that is
constant and a whole number of core periods within that window cannot be told
from the clock offset, so this method does not find it.

Tests
-----

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Status
   * - ``common_fifo``
     - synchronous FIFO wrapper under random traffic, flushes and resets
     - exists
   * - ``common_async_fifo_reset``
     - asynchronous FIFO under resets of either side, some shorter than a
       clock period: clock of every output change, flush entry, order, loss
       only near a reset, release
     - exists
   * - ``common_async_fifo``
     - the reset behaviour of the asynchronous FIFO ("Common wrappers",
       Asynchronous FIFO) at 125 against 480 MHz in both directions, at
       near-equal clocks and at two ratios drawn from the seed. Its own reset
       clears a side at once. Outside it, a side's outputs change only at
       rising edges of its own clock, so the other side's reset reaches it
       only through its clock, which is checked with reset edges at random
       phases between clock edges and pulses shorter than a period of either
       clock. A side offers nothing from ``STAGES`` + 2 edges after the other
       side's reset falls until it rises, and works normally after
       4 x ``STAGES`` + 12 edges of both clocks with both resets high. Every
       word is checked against a queue model in which only words stored at a
       fall, or taken by the write side before it can know of a read side
       reset, may be lost. The crossing latencies of normal operation are
       those of the description of the FIFO, with one edge of margin. The
       checks are listed in "Common wrappers" (Verification)
     - exists
   * - ``common_ram``, ``common_ram_macro``
     - RAM wrappers, flop and macro mapping
     - exists
   * - ``common_sync``
     - bit and Gray-code synchronizers
     - exists
   * - ``timebase_exact``, ``timebase_map``
     - time step of 25/12 ns with the modulo-12 remainder, rate and step,
       time maps for the GMII domains, conversions ahead through rate
       changes of ±500 ppm
     - exists
   * - ``mac_unit``
     - port MAC, timed transmit, receive checks, statistics, clock crossings
     - exists
   * - ``ring_tx``
     - scheduler, frame builder and transmit mux against an independent
       frame model. The transmit map moves by one count while frames are in
       flight and no system frame is, and each frame requested before the
       move must carry the count of the moved map at its hand-off
     - exists
   * - ``rx_buffer``
     - receive buffer against its own model, and its receive and transmit
       reset windows
     - exists
   * - ``image_directed``, ``image_random``, ``image_short``
     - process image banks, swaps and the copy engine
     - exists
   * - ``servo_real``
     - servo against a double-precision model over 2,000 updates, with the
       fixed-point error bounded
     - planned
   * - ``tag_tracker``
     - allocation, generations, deadlines, retirement exactly once, full free
       list; frames forwarded in up to four pieces with lost pieces
     - planned
   * - ``return_proc``
     - return checks, merge of two copies, stale and unknown tags
     - planned
   * - ``return_pieces``
     - the forwarder's cut at every window from one datagram to the whole
       frame, each piece byte for byte against the caught copy, frames sent
       whole, frames given up or drained, the store free between frames and
       never while it holds one
     - exists
   * - ``dc_engine``
     - latch rounds, rate estimate, delay formula, offset and delay writes
     - planned
   * - ``dma_normal``, ``dma_errors``, ``dma_halt``, ``dma_reset``,
       ``dma_merge``, ``dma_steps``
     - descriptor ring, eight outstanding reads, completion writeback, error
       recovery, the merge of two partial copies and the gate wait across
       steps and loads of the time, against
       ``bdc_axi_memory_model`` ("Acyclic DMA", Verification)
     - exists

Model self-test
~~~~~~~~~~~~~~~

``models`` (exists) runs the models of ``dv/models`` against a testbench frame
generator that plays the main device on both ports of a ring, with no RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Checks, against values worked by hand from the specification
   * - ``commands``
     - hop count, WKC, read and write data of every command on four nodes:
       position, configured and broadcast reads, writes and read-writes
       (which return the value before the frame), parts of zero length,
       logical windows with partial hits, reserved codes, read-only
       registers, REF_TIME from the main device and from a source node, HOLD,
       and a frame of another EtherType
   * - ``cyclic``
     - output cycle rule, including equal, older, 2^15 apart and cleared
       valid bit
   * - ``breaks``
     - a break in each segment of a six-node ring, including the first
       (reference node reached only through S), with the hop counts on both
       ports, S copies and forwarded P copies, healed links with closed
       ports, a closed port that still accepts, PORT_STATUS, and a timed
       opening before and after its time
   * - ``isolation``
     - two breaks on a six-node ring: the nodes between them isolated
       exactly 2^21 ns after their last frame and the outer nodes never, the
       isolated node opening its port at the repair while its neighbour
       waits for a timed opening, the timer restarted by the next frame, and
       both nodes of the second repair waiting
   * - ``faults``
     - a frame lost whole on one cable and the next one carried, a node that
       passes a frame unprocessed (hop count and WKC one short) and one that
       processes it without adding to the WKC (hop count N, WKC one short,
       its data still read)
   * - ``mid_frame``
     - a break inside a passing frame: truncated return with a bad FCS,
       writes kept before the cut and dropped after it, node error counters,
       and a cut in the cable into S that ends the frame with no FCS
   * - ``phy``
     - each injected receive error (bad FCS, rx_er, truncation, runt,
       oversize), preambles of 0 to 5 bytes with gaps of one byte, and the
       PHY's checks of FCS and gap on the transmit side
   * - ``latch``
     - the worked example of "Fieldbus protocol", with node 2's time
       wrapping between its two latches
   * - ``delay``
     - 16 latch rounds on eight nodes with ±100 ppm oscillators, wander,
       2 ns jitter and two nodes wrapping 2^32, rate-corrected delays within
       ±3 ns of each true segment delay, then 300 cycles of reference time
       with every node within ±20 ns of node 1 over the last 200
   * - ``ring256``
     - 200 frames through 256 nodes, hop count and WKC 256, and a break at
       segment 100
   * - ``axi``
     - four AXI managers with their own IDs against the AXI memory with a
       shadow of every byte, wrapping and narrow bursts, error ranges, the
       AXI4-Lite manager with partial strobes and an error, the memory's DMA
       rules, and a reset in mid-traffic followed by an access in the first
       cycle after it

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Status
   * - ``top_smoke``, ``top_ready``
     - register reset values and access, readiness after reset
     - exists
   * - ``top_regs``
     - every register of the identification, time base, interrupt and error
       log groups; each of the 21 interrupt causes set by ``IRQ_FORCE``,
       seen in ``IRQ_PENDING`` and on ``irq`` only while enabled, and
       cleared by a write of one; the error log filled past its 32 records
       by link falls, with ``OVERFLOW``, ``ERR_DROPPED``, record order and
       times, an empty pop, ``CLEAR_OVERFLOW`` and ``FLUSH``; ring settings
       with their locks and range refusals; statistics zero after reset;
       each table rejection reason in order with the ``TABLE`` cause, a good
       commit, its status and gap; a few cycles on both rings raising the
       cycle causes; refused writes; the time snapshot never going backward
     - exists, known failing
   * - ``top_regs_unbuilt``
     - reset values and writable bits of the servo, sync and latch, DMA,
       redundancy, DC engine and statistics groups; the DMA refusals (base
       alignment, ring size, tail range, settings while enabled); the rate
       refused while the servo is enabled; a rising edge on each latch input
       with its time, ``MISSED`` and clear, raising ``LATCH``; a malformed
       descriptor with its ``IRQ`` flag raising ``DMA_DONE``, ``DMA_ERROR``
       and ``DMA_HALTED``, and ``RESTART``
     - exists, known failing
   * - ``top_ref_self``
     - the reference model's frames for 20 random slots against frames built
       from the same descriptors and outputs by the encoder of the node
       models, and the gap of a table with slot 0 alone, with the block idle
     - exists, passing
   * - ``top_tx``
     - both rings at once, 8 and 256 nodes, fast and slow classes, minimum
       and maximum frames: every byte of every frame on the wire except tag
       and generation, launch times, tag uniqueness among frames in flight
       and generation order on reuse, nothing sent on S in normal mode
     - exists; passes under Verilator on seed 1, and the four-state run is known
       failing on the design's own assertion of an unknown tag tracker input
   * - ``top_cyclic``
     - as ``top_tx``, with outputs written through the image port, frames in
       flight over several cycles on the 256-node ring, and the input image
       and status words read through the image port after every swap, between
       two reads of ``INPUT_SWAPS``, and compared with the model's image of
       that cycle, so that no image mixes two cycles
     - exists; passes under Verilator on seed 1 (26 images compared) on an
       earlier tree, and under the four-state simulator on seeds 1 and 2
   * - ``top_image_due``
     - an eight-node ring at 40 µs whose every frame reads the nodes'
       ``OUTPUT_CYCLE``, which slot 1 rewrites each cycle, so that no two
       cycles return the same inputs. The returns of slot 1 in cycle 3 and
       of slot 2 in cycle 9 are dropped, so each of those cycles waits for
       its deadline of 200 µs while later returns wait in the receive
       buffer, and the held cycles then complete and swap one after the
       other. Reads of 1 KiB of the input image run without pause with
       ``RREADY`` high a quarter of the time, so that each swap waits for the
       burst in progress and stays due while the next cycle's returns are
       ready. The images read after each swap are compared with the model's
       as in ``top_cyclic``, and the error log with the two ``ERR_LOST``
       records
     - passes under the four-state simulator on seed 1 (15 cycles completed,
       7 images compared); catches row 4 of the checker bugs
   * - ``top_commands``
     - every command in cyclic and acyclic frames through the nodes
     - planned
   * - ``top_launch``
     - launch time of every cyclic frame at the GMII pins against its offset,
       with 33 slots per ring covering every residue of the offset modulo
       8 ns; prints the figure (the acyclic queue is not yet kept full,
       because the DMA is not built)
     - exists; passes under Verilator on seed 1, and the four-state run is
       known failing on the tag tracker's unknown input
   * - ``top_dc_delay``
     - a ring of 256 nodes whose rates spread over ±100 ppm and a ring of 8
       nodes measured together with 16 rounds, every segment of the DC node
       window within ±3 ns of the ring model's delay, ``DC_LAST_SEGMENT``,
       ``PATH_DELAY`` as written and as the sum of segments and forward
       times, ``OFFSET`` as written, every node's time against the main
       device's, no ``HOLD`` left, and 16 nodes whose 32-bit time wraps
       between the two latches of one round
     - passes on seed 1 under the four-state simulator, which ``make test`` uses for it, and under Verilator on an earlier tree
   * - ``top_dc_sync``
     - both rings measured, the servo tracking node 1 of ring 0 and ring 1 on
       the main device's time; after 160 cycles, 200 cycles with every node
       of both rings within ±20 ns of the reference node at each
       ``sync_out`` edge, the main device within 10 ns RMS, latch edges
       against the block's time, and the two time datagrams of every system
       frame in their forms with the egress timestamp
     - passes on seed 1 under the four-state simulator, which ``make test`` uses for it, and under Verilator on an earlier tree
   * - ``top_dc_servo``
     - six nodes on 12 µs cables keep three system frames in flight; every
       node's time steps 40 µs at once, which gives exactly one servo step
       and discards the samples in flight (design review R6); then no
       reference time for 48 cycles holds the rate, and tracking resumes
       without a step
     - passes on seed 1 under the four-state simulator, which ``make test`` uses for it, and under Verilator on an earlier tree
   * - ``top_dc_pulse``
     - a fast and a slow sync output, phase and width against system time,
       sync edges stamped by a latch input, latch edges on the pins, across
       a forward and a backward software step
     - passes under both simulators on seed 1
   * - ``top_dc_fail``
     - ``START`` refused on a stopped ring and while measuring, a lost latch
       frame, a node that passes every frame unprocessed and an ``ABORT``
       after two rounds, each ending with its reason, ``RING_DC`` and no
       reference time
     - passes under both simulators on seed 1
   * - ``top_dc_c3``
     - a break in segment 5 of an 8-node reference ring: S copies with both
       time datagrams as NOP until the nodes past the break have their new
       delays, no sample taken before, then 60 cycles of the sync figure
       (design review C3)
     - passes on seed 1 under the four-state simulator, which ``make test`` uses for it, and under Verilator on an earlier tree
   * - ``top_dc_heal``
     - the same ring healed to normal mode with ``LOG2_BASELINE`` at 30:
       ``HOLD`` in nodes 6 to 8 alone and set before t0, no sample taken
       while held, a healing measurement with ``PATH_CHANGE`` whose latch
       frames span 2^24 ns, ``DELAY`` and ``OFFSET`` rewritten only in the
       held nodes, and 60 cycles of the sync figure; then a second
       healing measurement aborted after one round, after which the held nodes
       have ``HOLD`` clear and the delay of their path from P out of the DC
       node window, the reference time is still sent and 30 cycles of the
       sync figure follow (design review C3, V12, V13)
     - passes under the four-state simulator on seed 1 with the checks
       derived from the specification (Expectations after a healing): every
       held node's new ``DELAY`` within 0.43 ns of its true path and its new
       offset within 6.6 ns, and after the aborted healing the nodes within
       5.73 ns of the reference node. It failed those checks until the test
       read the main device's time again around each healing, because the
       servo steers it
   * - ``top_break_first``, ``top_break_last``, ``top_break_middle``
     - a break in the first, the last or a middle segment at a random
       instant, on a four-node ring and a 256-node ring at once: every copy on
       both ports, every forwarded frame, status word and input image against
       the reference model, the copies of each launch against the mode, the
       position within two cycles, the cycles flagged, flagged frames passed
       as good and the next cycle complete. The rings are not measured, so
       after the repair they must stay broken
     - exists; ``top_break_first`` and ``top_break_last`` passes under the four-state simulator on seed 1,
       ``top_break_middle`` is known failing
   * - ``top_break_frame``
     - as ``top_break_middle``, with the break inside the first frame of a
       cycle on the cable, which must be lost and flagged
     - exists, known failing
   * - ``top_break_middle_fit``, ``top_break_frame_fit``
     - as ``top_break_middle`` and ``top_break_frame``, with a table on the
       256-node ring whose caught frames meet the forwarding bound of
       "Architecture" (Break cost). Its logical areas carry 200 bytes for
       nodes 105 to 154, across the broken segment 129, so the longest frame
       (3.7 µs with the whole system reserve in slot 0) fits the widest gap
       on S (10.0 µs) with its guard band, and the caught frames need about
       150 µs of flight against 500 µs. The test computes the bound from the
       table before the break and fails if it does not hold, and at least one
       caught frame must be forwarded. The pair without the suffix keeps the
       table whose frames of slots 1 and 3 (10.9 and 6.2 µs) fit no gap on S
       (5.1 µs), so it shows the loss that the bound excludes, and it fails
       the one-cycle expectation for that reason
     - pass under both simulators on seed 1: one cycle flagged (the frame on
       the broken cable), eight frames forwarded on the 256-node ring,
       position after 0.73 and 0.64 cycles. Verilator took 6.3 and 12.1
       minutes of wall time on a machine at a load of about 28, the
       four-state simulator about 1.5 minutes each
   * - ``top_break_pieces``
     - a break at 500 ns into cycle 4 in a middle segment of a six-node and a
       ten-node ring at 31.25 µs, both running a table whose slots 1 and 2 each
       carry 24 datagrams of 14 to 92 bytes (10.64 µs on the wire) against a
       ``RING_GAP`` of 6.91 µs, so each caught frame of those slots must be
       forwarded in pieces. Every forwarded frame or piece is compared byte
       for byte with the piece that the specification gives for its run of
       datagrams of the caught copy: a cut only where the frame fits no gap
       whole, whole datagrams in order, the area length, the piece field and
       the time datagrams patched in the piece with first index 0 only. The
       returned pieces are merged in the reference model into the result of a
       whole forwarded copy, which every status word and input image is
       checked against. At least one piece must start past datagram 7 and one
       system frame must be forwarded. The DC engine does not run in this
       test, so the system frame carries no time datagrams. Its variant
       ``top_break_pieces_dc`` runs a DC measurement first, so that the
       forwarded system frame carries both time datagrams, and heals after
       the repair. Its final ``RED_STATUS`` follows "Interface"
       (Redundancy): a ring may heal into reversed mode, and it cannot yet
       have returned to P, because a reversed ring returns only after the
       healing measurement, which spans 2^24 ns from the healing and has not
       ended when the test stops. A ring that reads ``REVERSED`` must
       therefore read no other mode bit, with ``RETURNING`` set exactly when
       the table's idle time before a boundary is at least Δ of node 1,
       taken from the ring model's cables and return times. A ring healed
       into normal mode must read no mode bit
     - passes under the four-state simulator on seed 1: on each ring the
       system frame of cycle 4 forwarded whole and the frame of slot 1 in
       three pieces (datagrams 0 to 10, 11 to 22 and 23), no cycle flagged,
       position after 0.22 cycles. ``top_break_pieces_dc`` passes under the
       four-state simulator on seed 1 (17.58 ms simulated): ring 0 healed
       into reversed mode 167 µs after the repair and read ``REVERSED`` and
       ``RETURNING`` at the end, its idle time of 17.55 µs being longer than
       Δ of node 1 (2.37 µs), ring 1 healed 158 µs after the repair, no cycle
       was flagged or lost, and the forwarded system frame of each ring
       carried its time datagrams as NOP
   * - ``top_break_pieces_lost``
     - as ``top_break_pieces``, with slot 1 of the ten-node ring cut to 16
       datagrams and launched at 4.5 µs, so that its caught frame leaves in
       two pieces while that of the six-node ring leaves in three. One
       returned piece of each ring is given a bad FCS in the ring model: the
       middle piece on the six-node ring and the last piece on the ten-node
       ring (design review P1). "Interface" (Limits of redundancy, Frame
       status word) makes such a frame ``LOST`` at its forwarding deadline
       with ``OVERTAKEN`` set, because it was forwarded, and zero inputs and
       WKCs, whatever its other pieces did. The model retires it so, every
       status word and image is compared with it, and the test checks that
       the frame's cycle was flagged, passed no frame as good and matched
       the model, and that the next cycle is complete
     - passes under the four-state simulator on seed 1: three pieces
       (datagrams 0 to 10, 11 to 22 and 23) and two pieces (0 to 11 and 12
       to 15), each frame ``LOST`` with ``OVERTAKEN``, one cycle flagged per
       ring, position after 0.21 and 0.28 cycles
   * - ``top_break_pieces_dma``
     - the rings of ``top_break_pieces``, each with one DMA frame of 500
       bytes (4.37 µs on the wire) posted early in cycle 4, which fits only
       the gap at the end of the cycle and launches there on P. A break in
       segment 2, 400 ns after that gap opens, turns it back partial. It is
       caught while the window of S after the next system frame is open,
       and that window is shorter than the frame with ``RING_GUARD``. The
       forwarded frame must be the caught copy with F set and a piece field
       of first index 0 with L set, never cut (design review P3), and must
       end a guard band before the next cyclic launch of S. The test counts
       the windows of S between the catch and the forwarding that were open
       but too short, and requires one. The completion must read
       ``RETURNED``, with ``WKC_SUM``, ``WKC_FIRST``, ``TAG`` and ``GEN``
       and the written-back area from the forwarded copy as it returned.
       "Interface" gives no rule for ``HOP``, ``RETURNED_P`` and
       ``RETURNED_S`` of a caught DMA frame, so these are printed and not
       checked
     - passes under the four-state simulator on seed 1: both frames caught,
       each forwarded whole in the end gap of cycle 5 after one shorter
       window; the frame on the broken cable lost, one cycle flagged
   * - ``top_break_pieces_long_1``, ``_2``, ``_3``
     - a 256-node ring (cables up to 20 ns, nodes forwarding in up to
       350 ns) whose slot 1 carries the 24 datagrams of ``top_break_pieces``
       (10.64 µs) and slot 2 one short frame at 20 µs, so that ``RING_GAP``
       is 10.58 µs and slot 1 fits no gap with ``RING_GUARD`` while the
       longest datagram as a piece (1.10 µs) does. Beside it, the six-node
       ring of ``top_break_pieces``. The rings are not measured. Each part
       breaks both rings once in cycle 4; the three instants are drawn over
       thirds of the cycle and the segments over thirds of each ring. The
       checks are those of ``top_break_middle``: every copy, forwarded frame,
       piece, status word and image against the model, the position within
       two cycles, the cycles flagged, flagged frames passed as good and the
       next cycle complete
     - pass under the four-state simulator on seed 1. On the 256-node ring
       (segments 18, 162 and 202 at 7.2, 16.8 and 27.0 µs into the cycle) no
       cycle was flagged, the next cycle was complete and the position came
       after 0.59, 0.79 and 1.05 cycles, with 3, 6 and 6 pieces forwarded.
       On the six-node ring one cycle was flagged per break
   * - ``top_break_sweep_pieces``
     - the rings of ``top_break_pieces_long_1``, measured by the DC engine,
       then six breaks on each ring at instants over sixths of the cycle and
       at segments over the ring, each healed at a random instant. The four
       break figures are checked for every break as in
       ``top_break_sweep`` and the worst of each is printed per ring on a
       line that starts with ``pieces sweep``
     - fails under the four-state simulator on seed 1 (known failing,
       27.3 ms simulated). On each ring over six breaks and six healings:
       at most one cycle flagged per break and no cycle lost at healing. On
       the 256-node ring none was passed as good, the next cycle was
       complete after every break, and the position came within 2.39
       cycles at worst, read at the 2 µs steps of the watcher, which fails
       the check once. On the six-node ring the position came within 1.04
       cycles, and after the break of segment 1 a caught frame forwarded
       past the deadline of its hand-off returned good, so one flagged
       frame passed as good and the next cycle was not as the model
       (see "Known issues"). The scoreboard gives a caught frame the
       deadline of its hand-off to forwarding ("Interface", Ring settings
       and status), which it bounds by the catch and by the end of every
       frame caught before it (its last piece sent, or its retirement),
       because caught frames are forwarded one at a time in the order of
       their catch ("Interface", Limits of redundancy)
   * - ``top_break_sweep``, ``top_break_sweep_2``
     - 32 breaks over an eight-node and a six-node ring after a DC
       measurement, at instants spread over one cycle and over every
       segment, each healed at a random instant. The 32 instants are drawn
       together from the seed, and each test takes every other one, so that
       the two run in parallel. Each prints the worst figure of each measure
       on one line that starts with ``break sweep part``
     - pass under the four-state simulator on seed 1 (21.25 ms simulated
       each): no cycle lost at the 32 healings and the counts exact
   * - ``top_break_flap``
     - after a DC measurement, a link down and up again within one cycle,
       at P on one ring and mid-ring on the other: broken mode, the port
       kept closed, and healing by the timed opening. A ring healed into
       reversed mode must read ``REVERSED``, with ``RETURNING`` set when the
       table's idle time allows a return, until its healing measurement
       ends, then return to P within 34.8 ms of the healing (one healing
       measurement and 10 ms) with no cycle lost
     - passes under the four-state simulator on seed 1 (50,231 checks):
       rings 0 and 1 return to P 16.80 and 16.84 ms after their healings. It
       failed until the DC engine skipped the time reads of a healing with no
       node to hold, in segment 0
   * - ``top_break_second``
     - after a DC measurement, a second break while broken. The first repair
       comes once the nodes between the two breaks have received no frame
       for 2^21 ns, which the test checks in the ring model, so the node on
       the far side of the repaired segment is isolated and opens its port
       at once ("Fieldbus protocol", Closed ports and timed opening). The
       first repair heals one break, the other is found again, and the
       second repair heals the ring
     - passes under the four-state simulator on seed 1 (32,059 checks)
       since the join counts port status reads launched 2^21 ns after the
       second break was seen. With the earlier wait of 2^21 + 2^18 ns it
       failed: the isolated node opened its port at each repair, but the
       main device opened neither node 2 nor node 5, so the ring stayed
       broken with position 2 (21.79 ms simulated). Not run under Verilator
   * - ``top_break_order_24_42``, ``top_break_order_42_24``,
       ``top_break_order_42_42``
     - as ``top_break_second``, in the other orders: breaks in segments 2
       then 4 repaired 4 then 2, and breaks in segments 4 then 2 repaired 2
       then 4 and 4 then 2, each first repair after the nodes between the
       breaks are isolated. Each repair must heal, and at the end the ring
       must be whole with no cycle lost after the last repair and
       ``RED_BREAKS`` and ``RED_HEALS`` reading 2 each. The first repair
       comes three fast cycles and a loop time after the nodes are isolated,
       because the main device counts the isolation from its own sight of
       the second break, which may come two cycles late, and joins only
       after a port status read launched past that count ("Architecture",
       Second break). After the first repair the ring must still read
       broken, with the remaining break's position
     - ``top_break_order_42_24`` passes under the four-state simulator on
       seed 1. ``top_break_order_24_42`` and ``top_break_order_42_42`` fail
       (known failing): frames cut off between the breaks circulate, so
       the nodes between are never isolated (see "Known issues")
   * - ``top_break_commit``
     - a break while a table commit waits for the next slow cycle, whose new
       table must take effect in broken mode
     - exists; passes under the four-state simulator on seed 1
   * - ``top_break_sources``
     - each break source alone on an intact six-node and eight-node ring at
       40 µs, with a table whose datagrams need no node N and whose slots 2
       and 3 read node 2 alone, slot 3 launched 3 µs before each boundary:
       a frame lost whole on the cable into S (a missing return), node N
       passing one P copy unprocessed (a hop count below N with every WKC
       met), and, in the closed ring that follows a second lost frame,
       node 2 passing both copies of the frame of slot 2 (a WKC shortfall
       of two partial copies, whose ports and hop counts are no break event
       because the frame was built in broken mode). Each must enter broken
       mode within the normal timeout and two cycles, give no position,
       read ``CLOSED`` and return to normal mode ("Interface", Redundancy),
       with ``RED_EVENTS`` holding exactly its own event and, for the
       shortfall, the short hop counts it shows. The shortfall of slot 2
       comes while ``CLOSED`` is set, so it must clear ``CLOSED`` and leave
       the ring broken, and "Interface", Redundancy, makes it no entry:
       ``RED_BREAKS`` must read as before it and the ``BREAK`` cause,
       cleared just before, must stay clear. A third lost frame then gives
       a closed ring again, and node 2 passes both copies of slot 3 of that
       cycle, whose later copy is back at least 1 µs after the next
       boundary by the ring model's path times. The ring is normal from
       that boundary, so this shortfall is an entry from normal mode:
       ``RED_BREAKS`` must count one more and the ``BREAK`` cause be set
       again. Node 2 then adds nothing to the WKC of one complete copy,
       which is no break event ("Architecture", Detection) and must only
       flag the frame. Every copy, status word and image is checked against
       the reference model. At the end ``RED_BREAKS`` and ``RED_HEALS`` read
       5 (the lost frames three times, the short hop count and the
       shortfall after the boundary, each healed by a closed ring), and the
       ``BREAK`` and ``HEALED`` causes are set. It hits
       ``break_missing_alone``, ``break_short_hop_alone``,
       ``break_wkc_short_alone`` and ``break_event_broken``
     - exists; passes on seed 1 under the four-state simulator (2,032
       checks, 1.29 ms simulated) and under Verilator (2,033 checks), with
       ``make test TEST=top_break_sources``. Before the test followed "Interface" on a break event while
       ``CLOSED`` is set, it expected 4 breaks and 3 healings and failed
       with ``RED_BREAKS`` reading 3
   * - ``top_d09_position_late``
     - the last frame of cycle 3 cut on segment 2 of a four-node ring at
       31.25 µs with ``RING_TIMEOUT_BROKEN`` 300 µs, beside an intact
       six-node ring. The position must be read within two cycles of the
       break, the bound of "Interface", Redundancy, and of the requirements,
       with 2.5 µs added for the 2 µs poll of ``RED_STATUS``. Every copy,
       status word and image is checked against the reference model
     - exists; failed on seed 1 under the four-state simulator before the
       manager took the position from the receive buffers' arrival
       reports (first read 298.1 µs after the break), and passes since
       (11.8 µs)
   * - ``top_d10_fcs_extend``
     - one S return with a bad FCS on intact rings of four and five nodes,
       ``RING_TIMEOUT_BROKEN`` 60 µs, the normal timeout the forward time
       plus 20 µs. The test first checks that the damaged frame's normal
       deadline falls after ``CLOSED`` is read and before the next
       boundary. "Interface", Ring settings and status, extends that
       deadline once, so ``RING_FRAMES_LOST`` reads 0 3 µs after it and 1
       3 µs after the extended one, and ``RED_BREAKS`` still reads 1.
       ``CLOSED`` must stay set until the ring is normal again, which
       "Interface", Redundancy, places at the next boundary (2.5 µs
       allowed for the poll). At the end ``RED_BREAKS`` and ``RED_HEALS``
       read 1
     - exists; failed on seed 1 under the four-state simulator before the
       tracker held its missing event off on a broken ring (``RED_BREAKS``
       2, normal mode 62 µs late), and passes since on both rings
   * - ``top_d12_piece_skew``
     - ring 0 of four nodes with ``RING_GUARD`` 358 ns and a table whose
       ``RING_GAP`` is 3,220 ns and whose slot 1 of 468 bytes needs two
       pieces, and whose first datagram alone needs 2.3 µs with the guard
       band. Seven frames follow slot 1, each reading 300 bytes at a logical
       address that no node maps, so that every input swap leaves the copy
       engine about 130 lines. Segment 1 breaks just before the P copy of
       slot 1 of cycle 3 reaches node 1, the caught copy is forwarded in two
       pieces and the second returns with a bad FCS. The first cable's delay
       is set each cycle from the ring model's path times, so that from
       cycle 4, the first launched on both ports, the two partial
       copies of slot 1 reach the pins 9 ns apart, the P copy first and last
       in turn, for 32 cycles, and then from 12 ns apart one way to 12 ns the
       other in steps of 1 ns. The caught frame holds cycle 3 until its
       forwarding deadline, so the returns of the next cycles wait in the
       receive buffers and are then merged in a burst, with one input swap
       and copy after another. From the break to the end, four reads of 16
       beats over the four quarters of ring 0's input image are kept
       outstanding, with ``RREADY`` high on every clock for 20 cycles of the
       ring, on a quarter of the clocks for 12 and on 60% for the rest. The
       frame
       must retire ``LOST`` and ``OVERTAKEN`` ("Interface", Frame status
       word), its cycle flagged, every later cycle complete and equal to the
       reference model, and the run must not stop on an assertion
     - exists; passes on seed 1 under the four-state simulator (39,314
       checks, 34,171 reads of 256 bytes, no input swap missed by the image
       reader), and has not been run under Verilator in this form. The
       earlier form of the test, with a slot of 456 bytes, a sweep from 30 ns
       to −30 ns and one slow read at a time, passed both before and after the image writer was mended, so
       it did not reproduce the reported assertion. This form also passes on seed 1 under
       the four-state simulator on a copy of the design with the writer's
       mend taken out, so it does not reproduce the assertion either (see
       "Known issues")
   * - ``top_d13_heal_p_quiet``
     - a measured six-node ring with segments of 400 to 700 ns and slots at
       0, 4 and 8 µs and at 31.25 µs less Δ/2, healed into reversed mode
       after a break of segment 1. t0 is taken at the pins as the first
       cyclic launch on S with no P copy, and the last launch on both ports
       before it is the last S copy of broken mode. From the ring model's
       path time to node 2, its turn-back there and the copy's length, no
       frame may start on P from t0 until that copy has left node 2
       ("Architecture", Healing: from t0 every frame is launched on S
       alone). Then no node has discarded a frame on a busy path,
       ``RED_BREAKS`` and ``RED_HEALS`` read 1, ``RED_STATUS`` reads
       ``REVERSED`` alone and the healing measurement has not failed
     - exists, four-state simulator only; failed on seed 1 before the mend of
       the acyclic arbiter (a 60-byte engine frame started on P 128 ns
       after t0, node 2 discarded one frame, ``RED_BREAKS`` and
       ``RED_HEALS`` read 2 and the healing measurement failed with reason
       3), and passes on seed 1 with the mend (11,567 checks)
   * - ``top_d15_step_idle``
     - a measured six-node ring with segments of 400 to 700 ns (Δ of node 1
       3.66 µs on seed 1) and slots at 0, 3.5 and 30 µs, so every boundary
       follows 1.25 µs of idle time, healed into reversed mode after a break
       of segment 0. During the healing measurement the block's time and
       every node's are stepped by 16.7 ms. A step is never idle time
       ("Interface", Redundancy), so no boundary allows a return: for 40
       cycles after the step ``RETURNING`` must never be read and the ring
       must stay reversed, with ``RED_STATUS`` reading ``REVERSED`` alone at
       the end
     - exists, four-state simulator only; failed on seed 1 before the
       manager took no idle time across a step (``RETURNING`` read 7.6 µs
       after the step and ``RED_STATUS`` 0x88 40 cycles later), and passes
       on seed 1 with the mend (9,657 checks)
   * - ``top_d15_return_bound``
     - the ring of ``top_d15_step_idle`` under the redundancy scoreboard,
       built without the slot at 30 µs, so that every boundary while the
       healing measurement runs has Δ of idle time and the return starts by
       itself and waits for the measurement ("Interface", DC engine). Four
       boundaries on, while the measurement still runs, the slot is
       committed again, so that no boundary after the HOLD answers has Δ of
       idle time. "Interface", Redundancy, then places the return at the
       last of the ``RING_SLOW_MULTIPLE`` (here 1) boundaries after the HOLD
       confirmation, as if ``RETURN`` had been written. The confirmation is
       taken at the pins from the returns of the last CFG_WR of DC_CONTROL
       with HOLD set and a WKC of 1 to each node: no earlier than the last
       byte of the latest of them, and no later than its SFD plus the
       14.3 µs that "Interface" (Ring settings and status) gives a frame's
       reception and check. t1, the first cyclic launch on P, must be the
       first boundary after that confirmation. The frames sent on S alone
       within Δ before t1 must read ``OVERTAKEN`` in the reference model's
       status words, at least one such frame must exist, and every node
       must be released within 2 ms of t1. The commit is written 1 µs after
       a build time, because the model cannot tell whether a commit check
       that ends near a build time is taken there
     - exists, four-state simulator only. At the head of main it failed on
       seed 1 in its earlier form, which removed the slot for one commit
       and put it back with the next: the HOLD answers came before the
       boundary that the first commit had made idle, so the return took
       place there as "Interface" requires, with no frame ``OVERTAKEN``,
       and the ring was then disabled 250 ns before the build time of the
       last predicted cycle's slot at 30 µs. In the present form it passes
       on seed 1 (25,101 checks, the HOLD writes back at the pins 24.4 µs
       before t1, one frame ``OVERTAKEN``)
   * - ``top_errors``
     - every receive error kind on every port, error log and interrupts
     - planned
   * - ``top_returns``
     - returns with a bad FCS, a wrong tag, a stale generation, a wrong
       length, a lost copy and a WKC shortfall in every cycle: status words,
       zeroed inputs of lost frames, error log records, ``RING_FRAMES_LOST``
       and ``RING_DROPPED``
     - exists, known failing: ``RED_CTRL`` answers SLVERR, no ``ERR_LOST``
       is logged, and a copy of wrong length is accepted with its data
   * - ``top_lost``
     - whole cycles and single frames lost on the 256-node ring, found by
       timeout, with zero inputs and WKCs in the same cycle
     - exists, known failing: ``RED_CTRL`` answers SLVERR and no
       ``ERR_LOST`` is logged; status words and images match
   * - ``top_tags_full``
     - no copy returns, so 1,008 cyclic frames take every tag; each further
       frame is not launched, logs ``ERR_TAGS_EXHAUSTED`` (log full, drop
       count) and counts in ``RING_NOT_LAUNCHED``. It sets a normal timeout
       of 3 ms, above the 500 µs limit, because within the limit a ring
       launches at most 774 frames per timeout and cannot empty its free list
     - exists, known failing: ``RED_CTRL`` answers SLVERR and
       ``RING_NOT_LAUNCHED`` stays zero; launches and log records match
   * - ``top_c4``
     - one held cycle keeps later returns in the receive buffer of S, below
       its 64 KiB: no copy is dropped and every later cycle completes equal
       to the model
     - exists, known failing: ``RED_CTRL`` answers SLVERR and no ``ERR_LOST``
       is logged; 21 images match
   * - ``top_rx_full``
     - as ``top_c4`` with a held cycle long enough to overflow the buffer:
       ``ERR_BUFFER_FULL`` is logged, and every dropped copy counts as lost.
       It sets a normal timeout of 1 ms, above the 500 µs limit, because
       within the limit a held cycle lets at most 62.5 KB of returns gather
     - exists, known failing: ``RED_CTRL`` answers SLVERR, and
       ``RING_FRAMES_LOST`` reads 14 after 27 ``ERR_BUFFER_FULL`` records
   * - ``top_r4``
     - a lost copy with the broken timeout far above the normal one: its
       cycle completes at the normal deadline and later frames keep getting
       tags
     - exists, known failing: ``RED_CTRL`` answers SLVERR and no ``ERR_LOST``
       is logged; 12 images match
   * - ``top_r7``
     - a one-node ring returns slot 0 within microseconds of each boundary,
       while the input copy of about 16 KiB written in the previous cycle is
       still running; outputs and so inputs change every cycle
     - exists; passes under Verilator on seed 1, and the four-state run is
       known failing on the tag tracker's unknown input
   * - ``top_r8``
     - a one-node ring returns slot 0 long before the last slot launches;
       each cycle must show both slots of one cycle
     - exists; passes under Verilator on seed 1, and the four-state run is
       known failing on the tag tracker's unknown input
   * - ``top_c2``
     - output writes spread over several swap points without a commit are
       never sent in part, and a commit sends them all in the next cycle
     - exists; passes under Verilator on seed 1, and the four-state run is
       known failing on the tag tracker's unknown input
   * - ``top_resets``
     - transmit reset across a launch, receive reset of S across a return,
       receive reset of P, then a core reset in mid-frame: readiness bits in
       the first cycle after each release and 2.1 µs later, readies low and
       transmitters idle in core reset, register reads right after it, and
       nothing sent afterwards
     - exists, known failing: a frame whose launch falls inside the transmit
       reset is sent about 192 µs late
   * - ``top_table``
     - a commit at the 31.25 µs fast cycle with fast and slow slots while
       frames of the old bank are in flight and launched after the swap, each
       frame, status word and input checked against the bank it was built
       from; ``BUSY`` and ``PENDING`` until the swap at the next slow cycle,
       windows and a second commit refused while busy, ``RING_GAP`` at the
       swap, the shadow equal to the new table once ``BUSY`` clears; a
       rejected commit (slow offsets out of order) that changes nothing; a
       commit back late in a slow cycle
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma``
     - acyclic and mailbox frames on both rings beside cyclic traffic, a full
       descriptor ring, 40 descriptors over a ring of 16, read latency of 120
       to 320 cycles so that eight reads are outstanding, responses free to
       overtake across IDs in the memory model, every frame byte, the order
       and fields of every AXI transfer, write strobes, completions and
       written-back buffers, mailbox frames one at a time, WKC checks
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma_launch``
     - launch accuracy of every cyclic frame on both rings while the DMA
       keeps all eight acyclic slots taken; prints the figure for the README
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma_guard``
     - a frame held while it would end inside the guard band and sent in the
       next gap that fits, frames that fill a gap exactly starting on its
       first byte time, and a frame one byte too long for ``RING_GAP``
       rejected (design review R9)
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma_errors``
     - SLVERR or DECERR on a descriptor read, a frame read, a write-back and
       a completion write, each malformed descriptor, ``TOO_LONG``, a lost
       return, ``WKC_SHORT``, a ring disabled under waiting frames, a halt and
       ``RESTART``, and a gate-wait timeout while the transmitters are in reset,
       with counters, error records and causes.
       The 900-byte frames of ring 0 that still wait at its gate when the
       ring is disabled must never be released and must each complete as
       ``REJECTED`` with detail 2 (``GATE_TIMEOUT``). Their time on the wire
       (7,568 ns) plus ``RING_GUARD`` (8,000 ns) exceeds ``RING_LEAD``
       (12,000 ns) and ``RING_START`` has passed, so "Interface", Ring
       settings and status, keeps them at the gate. The gate-wait timer
       restarts for each head frame ("Acyclic DMA", Ring side), so the test
       waits 300 µs plus ``DMA_GATE_TIMEOUT`` and 1 µs for each waiting
       frame. The 1 µs covers the rejection one cycle after the limit and the
       two-beat completion write behind it. The n-th waiting frame must
       complete more than n × ``DMA_GATE_TIMEOUT`` after it was posted.
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma_reset``
     - a core reset with DMA reads open: every DMA valid and ready low in
       reset, nothing left open across it, reset values in the first cycle
       after it, and a new descriptor ring run to completion beside cyclic
       traffic
     - exists; passes under the four-state simulator on seed 1
   * - ``top_dma_broken``
     - DMA frames, plain and mailbox, on two broken four-node rings beside
       the cyclic scoreboard of the break tests. Ring 0 is broken in segment
       2, so each frame goes out on P and S, both copies return partial, and
       they must merge as "Interface" (Merging copies) gives. Ring 1 is broken
       in segment 0, so each frame goes out on S alone and returns whole with
       hop count N. Every copy's bytes and copy bit, the guard band on each
       port it leaves, mailbox frames one at a time, every completion field
       (``RETURNED_P``, ``RETURNED_S``, ``MERGED``, ``BROKEN``, ``HOP``,
       ``WKC_SUM``, ``WKC_FIRST``, both timestamps), the written-back buffer
       and every AXI transfer are checked
     - exists, known failing under both simulators on seed 1: ``BROKEN`` is
       never set, and every other field and buffer matches. 47 to 66 s of
       wall time under the four-state simulator, 53 to 82 s under Verilator
   * - ``top_heal_reversed``
     - a measured five-node ring broken in segment 2 and healed into reversed
       mode, with long cables past node 2 so that node 3 is far from S and
       Δ of node 1 is 73.5 µs: the copies, status words and images of every
       cycle against the reference, ``HOLD`` in nodes 1 and 2 alone before
       t0, the healing measurement aborted, node 2 then released with the
       delay of its path from S and node 1 still held, then ``RETURN``:
       every node held before t1, released afterwards with the delay of its
       path from P, and the S frames launched within Δ before t1 flagged
       ``OVERTAKEN`` (design review V4, V5, V14)
     - exists, four-state simulator only; passes on seed 1
   * - ``top_break_reversed``
     - the rings of ``top_c6`` (five nodes, long cables from segment 2),
       measured, broken in segment 1 and healed into reversed mode. After
       the healing measurement node 1 of ring 0 must hold the delay of its
       path from S and stay held, and the other nodes their registers
       unchanged, and ``RED_STATUS`` must read ``REVERSED`` alone, because
       the table's idle time of 9 µs is shorter than Δ. Then a break in
       segment 3 at a random instant, handled with P and S exchanged
       ("Architecture", Breaks in reversed mode): position within two
       cycles, only the break cycle flagged, the next cycle complete and
       equal to the reference, and nodes 1 to 3 of ring 0 holding the delay
       of their path from P with ``HOLD`` clear and their OFFSET kept, nodes
       4 and 5 unchanged ("Interface", DC engine). Every DC engine frame
       forwarded after a break must equal its caught copy with F set and a
       piece field of first index 0 with L set ("Architecture", Receive
       path; "Fieldbus protocol", Pieces), and at least one must be
       forwarded. The repair of segment 3 must heal with no cycle lost
     - exists, four-state simulator only; passes on seed 1
       (``make test TEST=top_break_reversed``, 57,022 checks) with 16 latch
       rounds, nodes 1 to 3 within 0.894 ns of their paths from P after the
       break while reversed and four DC engine frames forwarded on each ring
   * - ``top_heal_reset``
     - a core reset of a measured four-node ring as soon as ``HEALING`` reads
       set: register port and outputs quiet in reset, the first read issued
       in the first cycle after the release accepted by the 1,100th edge,
       reset values of the redundancy and DC registers, nothing sent while
       the ring is disabled, then the ring run again unmeasured, normal if
       the nodes at the repaired segment opened and otherwise broken with
       position 2 and no healing, every cycle against the reference
       (design review V13)
     - exists, four-state simulator only; passes on seed 1 (``make test TEST=top_heal_reset``)
   * - ``top_heal_reset_start``
     - ``top_heal_reset``, then the nodes at the old break opened as software
       would with its own frames, the ring run again and a fresh ``START``
       of the DC engine, then a break in segment 3, which heals to normal
       mode because node 3 is reached from P later than node 4 from S
       ("Architecture", Healing). The healing measurement must end with
       ``DONE`` and ``PATH_CHANGE``, node 4 must hold the delay of its path
       from P with a new offset and nodes 1 to 3 their registers unchanged
       (Expectations after a healing), no cycle may be lost from the repair
       on, and ``RED_BREAKS`` and ``RED_HEALS`` must each count one more
       than after the restart. A break that the reset test left is ended by
       the enable of the restart and counts in neither ("Interface",
       Redundancy), so the ring must end in normal mode even where
       ``RED_BREAKS`` stays above ``RED_HEALS``
     - exists, four-state simulator only; passes on seed 1
       (``make test TEST=top_heal_reset_start``), node 4's ``DELAY``
       0.478 ns from its true path and its time 7.4 ns from the main
       device's at its release
   * - ``top_step``
     - both rings of four nodes, three slots each, with sixteen software
       steps of +12,345 ns, −20,000 ns and ±120,000 ns (three fast cycles of
       ring 0), each at 1.5, 10.1, 28.5 and 39 µs into a cycle of ring 0:
       every launch within 8 ns of its slot's offset on the cycle grid of the
       new time, the first boundary after each step the first of the grid
       whose build time lies 1,024 ns (to 1,040 ns) after the step, every
       frame's bytes against the reference model's frame of the cycle number
       it carries, the cycle numbers of slot 0 counting up by one with at
       most one cycle lost at a step, as "Interface" (Ring settings and
       status) gives for a step. A launch is judged in the time in force at
       its start: a frame that started before the step's register write in
       the time before the step, one that started during the write in
       either, because "Interface" moves only the frames launched after a
       step to the new grid, and a frame is checked when its last byte has
       arrived, which can be after the step. Also a snapshot after each
       step the old time plus the step within 3 ns, at most one flagged cycle
       for each step and the last two cycles before the next step good, and
       the rises of ``sync_out[0]`` and ``sync_out[2]`` away from the steps
       on their programmed phases in the new time
     - passes under the four-state simulator on seed 1. It failed five
       checks, each a frame launched on its old offset about 100 ns before a
       step, until the check judged a launch in the time in force at its
       start
   * - ``top_reenable``
     - ring 0 disabled at the build point and after slot 0, and enabled
       again after 0 to 6 µs, retried every microsecond while refused, with
       ring 1 running: the first cycle after each enable the one the start
       rule of "Interface" (Ring settings and status) gives, every launch on
       the grid and against the model, and every cycle of each new run good
       except the last. That one, the cycle in progress at the disable, must
       become visible with each slot judged by the disable rule above: at
       the build point slot 0 good and slots 1 and 2 (built 2.8 µs and
       9.8 µs after the write) ``NOT_LAUNCHED`` alone, after slot 0 all
       three good
     - passes under the four-state simulator on seed 1
   * - ``top_dma_reenable``
     - the same disables and enables of ring 0 with the acyclic queue of both
       rings kept full: every acyclic frame checked as in ``top_dma_launch``,
       its guard band before the next cyclic launch included, which after an
       enable is the first launch of the new run, and acyclic frames sent in
       every run. The last cycle of each run is judged as in
       ``top_reenable``
     - exists, known failing on seed 1 under the four-state simulator: two
       acyclic frames of ring 0 end 21 ns and 29 ns inside the guard band
       before a cyclic launch
   * - ``top_tx_restart``
     - transmit resets of 1 µs at 5 µs before a boundary of ring 0, 1.5 µs
       after one and across the launch of slot 2, on both rings, each frame
       judged by its launch time and its lead point as "Interface" (Transmit
       reset) gives: a frame requested before a reset and launching after
       its assertion, or whose lead point falls in the reset,
       ``NOT_LAUNCHED``, a frame whose lead point lies 2.048 µs or more after
       the release good, a frame on the wire at the assertion or with its lead
       point in the 2.048 µs after the release either, and no launch off the
       grid
     - passes on seed 1 under both simulators: 123 frames judged good, 7
       not launched and 2 either, every launch within 2.82 ns of its offset
   * - ``top_table_overlap``
     - with both rings stopped, a table whose slot 3 shares descriptors 1
       and 2 with slots 1 and 2 refused with ``OVERLAP``, a slot with no
       descriptor starting at descriptor 1 accepted, and the table of three
       slots then run on both rings with every cycle good
     - passes on seed 1 under both simulators
   * - ``top_rx_short``
     - a receive reset of 1 ns, below a core period, on S of each ring in the
       middle of a returning copy: one ``ERR_RX_TRUNCATED`` on that port,
       ``RING_FRAMES_LOST`` 1, every other cycle good and no broken mode
     - passes on seed 1 under the four-state simulator; not run under
       Verilator since the receive reset window was added
   * - ``top_rx_reset_phase``
     - both rings of eight nodes at 40 and 50 µs with ``RING_TIMEOUT_NORMAL``
       25 µs, so that a cycle held by a lost frame completes on its own,
       under the scoreboard of ``top_cyclic``. Receive resets of 0.25, 0.8,
       1.4 and 2.0 ns, each below a core period, start 0.08, 0.33, 0.58 and
       0.83 of a core period after a rising edge of ``clk``: four 200 ns into
       a return on S of either ring, four 300 ns after such a return ends,
       and one on each P port, which receives nothing in normal mode. Then
       transmit resets of the same widths and phases, four 300 ns into a
       launch on P of ring 0 and four between launches. "Interface" (Receive
       reset, Transmit reset) gives the outcome for a reset of any length. A
       return in progress at a receive reset is truncated and logs one
       ``ERR_RX_TRUNCATED`` on its port, its frame retires ``LOST`` at its
       deadline with ``ERR_LOST``, and nothing is a break event. No copy may
       start within 2.1 µs after a receive reset, where either outcome would
       be allowed. A copy on the wire at a transmit reset is cut, and its
       frame is ``NOT_LAUNCHED`` with ``ERR_TX_ABORTED``, as is a frame
       requested before the reset that launches after it. A frame whose lead
       point falls in the reset is ``NOT_LAUNCHED`` with
       ``ERR_NOT_LAUNCHED``, one whose lead point lies in the 2.048 µs after
       the release may go either way, and every other frame is launched. The
       return of a cut copy logs ``ERR_RX_RUNT`` or ``ERR_RX_FCS`` on S,
       which "Interface" does not name. Every image and status word read after
       a swap is compared with the reference model, so exactly these frames
       and their cycles are flagged and no frame passes as good with other
       data. Each flagged cycle and the two after it must have been read and
       every other cycle must be good. Both rings must stay in normal mode,
       ``BDC_STATUS`` read in the first core cycle after each reset must show
       every ``LINK``, the domain must be ready 2.1 µs later, and the error
       log must hold exactly the records above. ``RX_READY`` and ``TX_READY``
       in that first read are printed and not checked, because "Interface"
       gives only the latest time at which a port is ready again. Zero-delay
       simulation cannot tear a word at the core-clock side of an
       asynchronous FIFO, so on the receive side this test guards the
       outcome that the FIFO's reset must keep and shows no fault of its own
     - passes on seed 1 under both simulators
   * - ``top_d06_tx_reset_lead``
     - ring 0 of four nodes at 31.25 µs with ``RING_LEAD`` 10 µs and slots
       at 0, 3 and 10 µs, ring 1 running beside it, and a transmit reset of
       3 µs from 1 µs before the lead point of slot 0 of cycle 2. Cycle 2 is
       read through the image port while it is visible, and each slot is
       classed by its launch time and lead point as in ``top_tx_restart``.
       From "Interface" (Transmit reset, Frame status word): slot 0 reads
       exactly ``NOT_LAUNCHED`` (0x00000008) with its inputs and WKC zero,
       slot 2 good, slot 1 either, and ``ERR_NOT_LAUNCHED`` logged on port 0
     - passes on seed 1 under the four-state simulator; not run under
       Verilator
   * - ``top_d07_step_timeout``
     - the grid rings with ``RING_TIMEOUT_NORMAL`` 25 µs and steps of
       +40 µs, +250 µs and +1.2 s, each 4 µs into a cycle of ring 0, while
       slot 1 (3 µs) is on the ring and slot 2 (10 µs) is not yet with its
       MAC. The step cycle is named by the cycle number of its slot 0 on the
       wire, and slot 1's copy must be seen to return after the step. From
       "Interface" (Ring settings and status): slots 0 and 1 of the step
       cycle returned and good, slot 2 exactly ``NOT_LAUNCHED``, no
       ``ERR_LOST`` or ``ERR_UNKNOWN_TAG`` on either ring, and
       ``RING_FRAMES_LOST`` and ``RING_DROPPED`` zero, because a deadline is
       never honoured early
     - passes on seed 1 under the four-state simulator; not run under
       Verilator
   * - ``top_d08_step_sync``
     - ring 0 at 31.25 µs with slow multiple 2, ``sync_out[0]`` of the fast
       class at phase 1.5 µs and ``sync_out[1]`` of the slow class at
       3.7 µs, and steps of −38,069 ns, −120,500 ns, +1,000,032,219 ns and
       −1,000,060,650 ns, 8.5 to 17 µs into a cycle. Every cycle the ring
       runs is told by its slot 0 launch L, which the grid checks hold to its
       boundary B within 8 ns. From "Interface" (Sync outputs, Ring settings
       and status): a rise of ``sync_out[0]`` from 8 ns before to 24 ns
       after L + 1.5 µs, and of ``sync_out[1]`` after L + 3.7 µs when the
       grid index of B is even. No step falls between B and B + phase, so L
       and the pulse share one time
     - passes on seed 1 under the four-state simulator; not run under
       Verilator
   * - ``top_d11_dc_failed_tag``
     - the four-node measured ring of ``top_dc_fail``: a measurement ended
       by a dropped latch frame with ``DETECT`` clear, one aborted after its
       first round, and one ended by a break of segment 0 with ``DETECT``
       set. ``DC_STATUS`` is judged against the DC model as in
       ``top_dc_fail``, and from "Interface" (Error log) every
       ``ERR_DC_FAILED`` record logged for each must name port 0 and carry
       the reason (1, 4 and 3) in ``TAG``. The log is read while the broken
       measurement runs, and ``OVERFLOW`` must stay clear
     - passes on seed 1 under the four-state simulator; not run under
       Verilator
   * - ``top_d14_rate_launch``
     - ring 0 with slots at 0, 3, 5.5 and 8 µs of a 31.25 µs cycle and
       ``RING_LEAD`` 10 µs, and ``TIME_RATE`` written +4,473,924, 600 µs
       later −4,473,924 and 600 µs later 0. The test follows the time base
       from the rates written ("Interface", Time base), each taken to apply
       halfway between the write's address handshake and its response, and
       confirms the followed time against a fresh snapshot within 3 ns
       before each write. Every first preamble byte must lie within 4.1 ns of
       its offset in that time ("Interface", GMII transmit), judged as
       ``report_launch`` does over the offsets of the first calibration. The
       servo driving its rate to the limit is not part of the test
     - passes on seed 1 under the four-state simulator and Verilator
   * - ``top_d16_step_last_slot``
     - ring 0 with slots at 0, 4, 8 and 29.25 µs of a 31.25 µs cycle and
       ``RING_LEAD`` 10 µs, so that the next build time (21.25 µs) comes
       before the last launch, and steps of +3, −12, +5 and −20 µs at 22 to
       25 µs into a cycle, with the grid checks of ``top_step`` on both
       rings. The forward steps leave the last slot ahead of the new time.
       From "Interface" (Ring settings and status): ``RING_NOT_LAUNCHED`` of
       ring 0 rises by exactly four for each step (the frames of the step
       cycle), ``RING_FRAMES_LOST`` stays zero, and at most one cycle
       seen between two steps is flagged. The counter is the sharper check,
       because cycles that complete together are seen as the last of them
     - passes on seed 1 under the four-state simulator
   * - ``top_kept_forward``, ``top_kept_second_step``, ``top_kept_back_120``
     - the table of ``top_d16_step_last_slot`` with the grid checks of
       ``top_step``. Each step falls 22 µs or 25 µs into cycle n, after the
       build time of n + 1, so n + 1 is the step cycle and slot 3 of n (at
       29.25 µs) the kept frame. The forward test steps +10 µs (past its
       offset), +6.25 µs (1 µs short) and +6.85 µs (400 ns short). The
       second-step test steps +1 µs and then, 3.5 µs later and before the
       frame reaches its MAC, +1 µs or −0.5 µs. The backward test steps
       −120 µs twice. From "Interface" (Ring settings and status), with the
       first value of the new time taken between the step's handshake and
       its response: the kept frame launches within 8 ns of its boundary
       plus 29.25 µs in the new time when that lies 566 ns or more after
       the new time, is not launched when it lies less than 256 ns after it,
       after a second step, or when the step keeps nothing because the build
       time of cycle n lies 1,024 ns or more after the new time (16 ns of
       latitude, as for the first boundary), and may go either way
       otherwise. No frame of n + 1 launches, n + 1
       becomes visible with four ``NOT_LAUNCHED`` words and zero inputs and
       WKCs, ``RING_NOT_LAUNCHED`` rises by four plus one for a kept frame
       not launched, ``RING_FRAMES_LOST`` does not move, the swap count
       follows the input cycle number, cycle n if seen reads good except a
       slot 3 not launched, every later cycle seen is good, and each frame
       not launched logs either one ``ERR_BUILD_LATE`` or ``ERR_TX_LATE`` on
       one or both ports of ring 0, grouped by tag. Cycle n completes with
       n + 1 and so is seldom seen on its own
     - pass on seed 1 under the four-state simulator and Verilator
   * - ``top_kept_far_forward``, ``top_kept_far_sweep``, ``top_kept_far_broken``
     - rings of two nodes with four fast slots at 0, 4, 8 and 29.25 µs of a
       31.25 µs cycle, one datagram each, ``RING_LEAD`` 10 µs and
       ``RING_TIMEOUT_NORMAL`` 25 µs. Each step falls 22.2 to 24.5 µs into
       cycle n, after the build time of n + 1, so n + 1 is the step cycle
       and slot 3 of n the kept frame. The forward test steps ring 0 by
       +1,007,589 ns at 23 µs. The sweep runs both rings on one
       ``RING_START`` and steps +131,100 ns (2^17 + 28), +137,900 ns (the
       launch 131.6 µs behind the new time, just past 2^17 ns), +0.2 ms at
       22.2 µs and +5 ms. The broken test cuts segment 1 of ring 0 so that
       both ports carry every frame, then steps +131,100 ns and
       +1,007,589 ns. From "Interface" (Ring settings and status): the kept
       frame is not launched, because its launch time lies before the new
       time plus 256 ns, and ``RING_NOT_LAUNCHED`` rises by five. No frame
       of n + 1 launches, and n + 1 becomes visible with four
       ``NOT_LAUNCHED`` words and zero inputs and WKCs. Cycle n + 2 starts
       at the first boundary of the grid whose build time lies 1,024 ns
       (or up to 16 ns more) after the first value of the new time, taken
       between the step's handshake and its response, and for 20 cycles
       from n + 2 every slot launches exactly once on each port of the mode
       within 8 ns of its boundary plus its offset in the new time, and
       every one of these cycles becomes visible in order and good.
       ``RING_FRAMES_LOST`` and ``RING_DROPPED`` do not move, the swap count
       follows the input cycle number and ``RING_STATUS`` keeps the mode.
       The records, grouped by tag, are those of "Interface" (Ring settings
       and status, Error log): one ``ERR_BUILD_LATE`` on P for each of slots
       1 to 3 of n + 1, ``ERR_TX_LATE`` on each port of the ring for slot 0
       of n + 1, and ``ERR_TX_LATE`` for the kept frame, on both ports in
       broken mode and on P, or on P and S, in normal mode. Slot 0 of n + 1
       may log ``ERR_BUILD_LATE`` instead when the step comes less than
       1,234 ns after its build time, the longest build that the lower
       bound of ``RING_LEAD`` allows plus 20 ns. Cycle n completes with
       n + 1 and is judged only when seen on its own
     - pass on seed 1 under the four-state simulator and Verilator; before
       the transmit mux dropped a head left without a count as late, no
       cyclic frame launched after a step that left the kept frame's launch
       more than 2^17 ns behind the new time
   * - ``top_kept_far_back``
     - the table of ``top_kept_far_forward`` on both rings, stepped back by
       30 µs at 22.5 µs into cycle n. The step keeps the frames of n,
       because the build time of n lies 2.5 µs before the new time, and
       puts the kept frame 36.75 µs ahead of it. A step back by
       ``RING_FAST_CYCLE`` plus 1,024 ns or more keeps none, so on this
       table no kept frame can lie more than about 39 µs ahead. From
       "Interface" (Ring settings and status): the kept frame launches
       within 8 ns of its boundary plus 29.25 µs in the new time and
       returns good. Its first deadline falls due its timeout after its
       launch time in the old time, 31.75 µs after the step and before the
       launch, so a new deadline is taken and the frame is handled only at
       it, with no missing return and no break event. The other checks are
       those of ``top_kept_far_forward``, with ``RING_NOT_LAUNCHED`` rising
       by four and one ``ERR_TX_LATE`` frame
     - pass on seed 1 under the four-state simulator and Verilator; before
       the deadline check took a new deadline for frames of the step cycle
       too, both rings entered broken mode 31.7 µs after the step
   * - ``top_step_back_gate``
     - one ring of three nodes with 100 ns cables, ``RING_FAST_CYCLE``
       31,250, ``RING_LEAD`` 10,000, ``RING_TIMEOUT_NORMAL`` 25,000, slots at
       0, 3,000 and 5,500 ns with one short datagram each, the time loaded
       to 3.5 s and ``RING_START`` 36 µs ahead, ``RING_GUARD`` 500 and
       ``DMA_GATE_TIMEOUT`` 45,000. Four DMA frames before any step, then a
       step back of 73,860 ns, a step back of 150 µs, a forward step of 3 s
       and a load back by 3 s, each followed 3 µs later by six short DMA
       descriptors. From "Interface" (Ring settings and status, Meeting
       points, DMA): the first boundary after each command is the first
       whose build time lies at least 1,024 ns (up to 1,040 ns) after the
       new time, every slot of every later boundary launches exactly once
       within 8 ns of its offset, every visible cycle reads good,
       ``RING_FRAMES_LOST`` and ``RING_DROPPED`` do not move, and each DMA
       frame leaves within 31.25 µs of its posting (13 µs before the step),
       completes ``RETURNED`` and ends a guard band before the next cyclic
       launch seen on the wire
     - pass on seed 1 under the four-state simulator; before the busy-until
       time was kept in steady time it failed with 31 failures: the first
       frame after the step back completed ``GATE_TIMEOUT``, the next five
       left 67 to 71 µs after posting, and after the later commands no DMA
       frame left
   * - ``top_tx_reset_step_back``
     - the ring of ``top_step_back_gate`` running about 250 µs; 3 µs after
       the last launch of a cycle ``gmii_tx_rst_n`` is low for 0.5 to 2 µs,
       and 1.5 to 5 µs after ``TX_READY`` the time steps back by 60 to
       150 µs (four combinations). From "Interface" (Transmit reset, Ring
       settings and status): the cycles after the step launch on the grid
       of the new time within 8 ns of their offsets, the first whole cycle
       of the new grid starts at the first boundary after the step, and
       ``RING_NOT_LAUNCHED`` rises only by the frames whose lead point lies
       in the reset, which with these timings is none
     - pass on seed 1 under the four-state simulator; before the cutoff was
       kept in steady time the first launch came 77 to 168 µs after the
       step and ``RING_NOT_LAUNCHED`` rose by 6 to 15
   * - ``top_far_step_lost``, ``top_far_step_lost_control``
     - the ring of ``top_step_back_gate`` with ``DETECT`` clear, the time
       loaded to 3.4 s. The copy of slot 0 of cycle 3 is dropped at S, and
       0.3 µs after its launch the time steps forward by 2^31 ns plus 0.1 s,
       2,505,382,454 ns, 2^31 ns plus 1 s, 10 s and 12 s (the control: 0.5 s),
       each from a reset. From "Interface" (Ring settings and status): the
       frame retires ``LOST`` once the launch deadlines queued ahead of it
       have passed (the latest deadline of a frame of the new grid whose lead
       point lies before its first deadline, with 4 µs for the retirement
       and register read) and not before its first deadline,
       ``RING_FRAMES_LOST`` rises by one, ``RED_EVENTS`` shows the missing
       return, one ``ERR_LOST`` is logged on P, and cycles 4 to 8 become
       visible in order and good within 200 µs, with ``RING_INPUT_SWAPS``
       following ``RING_INPUT_CYCLE``. Every launch of the new grid is
       checked as in ``top_step_back_gate``
     - pass on seed 1 under the four-state simulator; before the deadline
       check compared the new deadline with the time in full width, every
       step whose remainder modulo 2^32 ns lies above 2^31 ns left the
       frame never declared lost and no cycle complete
   * - ``top_disable_mid_cycle``
     - both rings of eight nodes with slots at 0, 4, 8, 20 and 29.25 µs of a
       31.25 µs cycle, each slot with its own input area, and ``RING_LEAD``
       10 µs. Ring 0 is disabled 4 µs after the boundary of its last cycle
       (between the build times of slots 2 and 3) and ring 1 4 µs before it
       (between those of slots 1 and 2). The expectations follow
       "Interface" (Ring settings and status) from the write window and the
       build times alone: the last cycle becomes visible, slots built before
       the write read ``RETURNED_S`` with hop count 8, every later slot reads
       ``NOT_LAUNCHED`` alone with its inputs and WKC zero (two on ring 0,
       three on ring 1), ``RING_NOT_LAUNCHED`` equals that number,
       ``RING_FRAMES_LOST`` is zero, ``RING_STATUS`` shows neither
       ``RUNNING`` nor ``DRAINING``, ``RING_CYCLE`` stays at the last cycle
       for three more cycles in which no frame is launched, and the error
       log is empty. The scoreboard checks every cycle's image against the
       model as in ``top_cyclic``
     - passes on seed 1 under the four-state simulator and Verilator
   * - ``top_heal_lost``
     - a seven-node measured ring broken and healed to normal mode twice,
       with ring 1 running and ``DETECT`` clear while latch frames are
       dropped, because a lost engine frame is a missing return: first one
       latch frame of the healing measurement is lost and the second attempt
       ends with ``DONE``, then every latch
       frame is lost until the fourth attempt has failed, after which
       ``DC_STATUS`` reads running with ``FAILED``, ``PATH_CHANGE`` and
       reason 1 and the fallback writes the held nodes. After each, every
       node against the derived expectations below, and every cycle of ring 0
       against the reference model
     - exists, four-state simulator only. Before ``DETECT`` was cleared it
       failed on seed 1 because the dropped latch frame ended the
       measurement with reason 3 and the held nodes stayed held; the present
       version has not been run
   * - ``top_heal_break_near``, ``top_heal_break_far``
     - the same ring broken again during its healing measurement, in the
       segment before (near) or after (far) the healed one: ``DC_STATUS``
       running with ``FAILED``, ``PATH_CHANGE`` and reason 3, the new
       position, every node on its present path with ``HOLD`` clear, the
       held nodes before a later break with a new offset and every other node
       with the offset it had before the healing, then the second break repaired
       and healed in full in the direction that the ring model's paths give
       ("Architecture", Healing). After a healing to normal mode the derived
       expectations apply at once. After one to reversed mode the ring must
       return to P by itself, and every node is then checked on its path
       from P, the nodes before the repaired segment with the offset of the
       healing and the others with the offset they had before it
     - exists, four-state simulator only; both pass on seed 1. In
       ``top_heal_break_far`` segment 4 heals to normal mode, and in
       ``top_heal_break_near`` segment 2 heals to reversed mode and returns
       to P, with every DELAY within 1.172 ns of its true path. The state
       between the healing measurement to reversed mode and the return is
       not checked, because the return's HOLD writes start as soon as that
       measurement has ended
   * - ``top_random``
     - random node counts and tables on both rings, outputs rewritten and
       committed every few cycles, random back-pressure on both AXI ports,
       random initial state, three seeds, against the reference model
     - exists; passes under Verilator on seed 1, and the four-state run is
       known failing on the tag tracker's unknown input; the DMA is not yet part of it
   * - ``top_d01_axil_overlap``
     - a write of ``BDC_SCRATCH`` and a read of ``BDC_ID`` in progress
       together, the read issued from 12 cycles before to 12 cycles after the
       write with both response readies high. Each pair must be answered
       within 128 cycles ("Interface", AXI4-Lite), ``BDC_ID`` must read its
       reset value, and a further read, write and read of ``BDC_SCRATCH``
       must return what was written last, each within 400 cycles
     - exists; passes on seed 1 under the four-state simulator and under
       Verilator
   * - ``top_d02_no_preamble``
     - a good 96-byte frame under a foreign EtherType with zero to seven
       preamble bytes on every port must move ``FRAMES_IN`` by one ("Interface",
       GMII receive). A one-node ring whose S PHY sends no preamble must then
       count its 15 returns in ``FRAMES_IN`` of S and lose none
       (``RING_FRAMES_LOST`` 0, no error record)
     - exists; passes on seed 1 under the four-state simulator, not run under
       Verilator
   * - ``top_d03_port_stats``
     - nine cyclic frames of a one-node ring: ``BYTES_OUT`` of P and
       ``BYTES_IN`` of S must equal the bytes from destination address
       through FCS that the testbench counts on the pins. Then one frame per
       case on S of ring 1 (bad FCS, runt, oversize, ``gmii_rx_er``, the
       three pairs of failing checks, a link loss after 120 and after 30
       bytes): ``FRAMES_IN`` must move for each, only the counter of the
       first failing check in the order of "Interface", Error log, and
       ``BYTES_IN`` only for the good frame, and the log must hold that one
       record (with ``ERR_LINK_DOWN`` for a link loss)
     - exists; passes on seed 1 under the four-state simulator, not run under
       Verilator
   * - ``top_d04_port_disable``
     - a two-node ring running three slots, with the ``PORT_ENABLE`` bit of S
       cleared in mid-run: S must send idle, its ``FRAMES_IN`` still counts
       ("Interface", ``BDC_CONTROL``), and 250 µs later every status word of
       the visible cycle, launched after the write, must have ``LOST`` set and
       ``RETURNED_P`` and ``RETURNED_S`` clear, because the copy sent on P comes
       back only on S
     - exists; passes on seed 1 under the four-state simulator, not run under
       Verilator
   * - ``top_d05_rx_reset_frame``
     - a receive reset of 0.1 or 2 µs on each port, then a good frame or one
       with a bad FCS whose ``gmii_rx_dv`` rises in the first receive clock
       after the release. No receive counter may move and no record may be
       logged ("Interface", Receive reset). A frame sent after ``RX_READY`` is
       set must be counted
     - exists; passes on seed 1 under the four-state simulator, not run under
       Verilator
   * - ``top_d17_time_rate``
     - ``TIME_RATE`` written to −3,956,318, then the servo enabled with no
       sample, then disabled: in each state the rate is solved from two time
       snapshots about 9,600 ticks apart (the tick count that the read
       windows allow must give the advance exactly, within one fraction unit
       of the modulo-12 remainder), and ``TIME_RATE`` must read that rate,
       because the servo holds the rate while no sample comes and clearing
       ``ENABLE`` holds the last rate ("Interface", Servo)
     - exists; passes on seed 1 under the four-state simulator, not run under
       Verilator
   * - ``top_d17_rate_servo``
     - a measured two-node ring feeding the servo for 20 cycles, then
       ``ENABLE`` cleared while samples arrive: the rate solved from two
       snapshots must be one non-zero value, ``TIME_RATE`` must read it, and
       it must be the same four cycles later
     - exists, four-state simulator only, because it spans the DC engine's
       2^24 ns baseline; passes on seed 1

Expectations after a healing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers that every node of a healed ring must hold are derived from
"Interface" (DC engine, whose table of the nodes written after a path change
they follow, and Redundancy) and from the protocol's definition of
DELAY and OFFSET in "Fieldbus protocol" (Node times), and never from the engine's
results. The true path of node j is taken from the ring model: the cable
delays before it and the forwarding times of the nodes between, from P to its
port 0 or from S to its port 1 (``bdc_ref_dc``). Because that path ends at
the pins, the healing and reversed tests set ``PORT_RX_LATENCY`` of P and S of
the measured ring to 12 ns before its first measurement, as software
calibrates it. The block stamps the receive edge after the one that samples
the SFD ("Interface", GMII receive), which is 8 ns later, and in the PHY
model that sampling edge comes 0 to 8 ns after the arrival, 4 ns on average.
The core reset returns the latency to its reset value, so
``top_heal_reset_start`` sets it again before its measurement after the
reset. Each node falls into one of three cases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Expectation
   * - path unchanged
     - OFFSET and DELAY exactly as before the event, ``HOLD`` clear
   * - written with a new offset
     - ``HOLD`` clear, DELAY within 3 ns per segment crossed of the true
       path along the port of the new mode, and, in the microsecond in
       which ``HOLD`` is seen clear, the node's system time minus the error
       of its written DELAY within 16 ns (two 8 ns stamp periods, the egress
       stamp of the read frame and the node's own) of the main device's
   * - written with the offset kept
     - ``HOLD`` clear, DELAY as in the case above, OFFSET exactly as before

They apply as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Nodes in each case
   * - healing of segment k to normal mode
     - nodes k+1 to N written with a new offset on their path from P, the
       others unchanged
   * - healing attempts failed, or aborted, and the fallback done
     - the same as a completed healing, with the repaired segment at its last
       measured delay
   * - healing to reversed mode
     - nodes 1 to k written with a new offset on their path from S, node 1
       of the reference ring left held, the others unchanged
   * - return to P
     - every node written with its offset kept on its path from P
   * - new break in segment b during a healing of segment k to normal mode
       (reason 3)
     - for b > k, nodes k+1 to b written with a new offset on their path
       from P, and every other node with its offset kept, nodes 1 to b on
       their path from P and the others on their path from S
   * - break in segment b while reversed
     - nodes 1 to b written with the offset kept on their path from P, node 1
       released, the others unchanged

The new offset is OFFSET + E + P - SYSTEM_TIME with P the written DELAY,
so it gives the node the main device's time at its SFD of the read frame
plus the error of that DELAY. The time check therefore takes the DELAY
error off before it applies the 16 ns, and a node may lie up to 16 ns plus
its DELAY allowance from the main device's time (28 ns for node 2 of a
five-node ring on its path from S). The DELAY allowance is the requirement's
±3 ns per segment, which is stated for 16 rounds, so the tests that apply
these checks measure the ring with ``LOG2_ROUNDS`` at 4 (``DC_ROUNDS``
0x1804), and their healing measurements use the same 16 rounds. The rounds
are spread over the rate baseline of 2^24 ns, which sets the length of a
measurement whatever their number. The main device's time is taken as the
simulation time plus the calibration from a ``SYSTEM_TIME`` snapshot. Where
the servo is on (``top_dc_heal``) the main device's time is steered, so the
snapshot is read again before each event and after the releases, and the
offset at each release is interpolated between the two.

``top_dc_heal`` applies the first two rows after its healing and after its
aborted healing, beside its own checks of the DC node window.
``top_heal_reversed`` applies the second row, in reversed mode with nodes 1
to k on their path from S, after its aborted healing, and the fourth after
its return. ``top_heal_lost`` and ``top_heal_break_near`` and ``_far`` apply
them to every node after each event. ``top_break_reversed`` applies the
third row after a completed healing measurement to reversed mode and the
last row after its break while reversed, and ``top_heal_reset_start`` the
first row after a fresh measurement that follows a core reset. On seed 1 under the
four-state simulator, with 16 rounds where the test sets them and the
receive latency programmed, ``top_heal_reversed``, ``top_heal_break_near``,
``top_heal_break_far``, ``top_heal_reset_start`` and ``top_break_reversed``
pass these checks.

Cover points
------------

Each cover point is a condition that a test must reach and check. Where a
point is marked covered, the named test reaches it and checks the outcome.

.. list-table::
   :header-rows: 1
   :widths: 36 44 20

   * - Cover point
     - Reached by
     - Status
   * - every command code, and a reserved code
     - ``models`` (``commands``); ``top_commands``
     - models covered, top planned
   * - each receive error kind: FCS, runt, oversize, rx_er, truncation,
       overflow
     - ``models`` (``phy``) for the injection; ``top_errors``
     - models covered except overflow, top planned
   * - each reset alone in mid-traffic (core, transmit, each receive), and
       an access in the first cycle after it
     - ``top_resets``, ``top_rx_reset_phase``
     - exists, known failing
   * - a break in each segment, including the first
     - ``models`` (``breaks``); ``top_break_first``, ``top_break_last``,
       ``top_break_middle``, ``top_break_sweep``
     - models covered, top exists, known failing
   * - a break mid-frame
     - ``models`` (``mid_frame``); ``top_break_frame``
     - models covered, top exists, known failing
   * - node time wrapping during the latch sequence
     - ``models`` (``latch``, ``delay``); ``top_dc_delay``
     - models covered; ``top_dc_delay`` passes (15 nodes wrapped in
       mid-round)
   * - a table swap with frames in flight
     - ``top_table``
     - exists, known failing
   * - an acyclic frame that would end inside the guard band
     - ``top_dma_guard``
     - exists, known failing
   * - full free list
     - ``tag_tracker``; ``top_tags_full``
     - top exists, known failing
   * - full receive buffer
     - ``top_rx_full`` with a held cycle in normal mode
     - ``top_rx_full`` exists, known failing; no break test fills a buffer,
       because the 256-node rings of the break tests are kept short in time
   * - R1 node rates in the delay measurement
     - ``models`` (``delay``) for the method; ``dc_engine``, ``top_dc_delay``
     - method, unit and top level covered
   * - R2 table swap at the first build request
     - ``top_table``
     - exists, known failing
   * - R3 and C4 copy skew against the receive buffers
     - ``top_c4`` (backlog below 64 KiB kept), ``top_rx_full`` (above it,
       dropped and flagged); ``top_break_first`` and ``top_break_last`` for
       the skew of a real break on a 256-node ring
     - all exist, known failing
   * - R4 free-list allocation, generations, two timeouts
     - ``tag_tracker``; ``top_r4``, and the generation and reuse checks of
       every top-level test
     - ``top_r4`` exists, known failing
   * - R5 break in the first or last segment
     - ``models`` (``breaks``); ``top_break_first``, ``top_break_last``
     - models covered, top exists, known failing
   * - R6 step epoch in servo samples
     - ``servo_step``; ``top_dc_servo``
     - unit and top level covered (one step, three samples discarded)
   * - R7 access to a line the copy has not reached
     - ``image_directed``; ``top_r7``
     - unit exists; ``top_r7`` passes under Verilator on seed 1
   * - R8 cycle closed only after its last slot
     - ``top_r8`` on a one-node ring
     - passes under Verilator on seed 1
   * - R9 acyclic frame longer than every gap
     - ``top_dma_guard`` (one byte too long), ``top_dma_errors`` (longest
       frame, gate-wait timeout)
     - both passes under the four-state simulator on seed 1
   * - R10 and S6 forwarding through the idle time of S
     - ``top_r10``: 60 % cyclic load on eight-node rings with 10 µs cables,
       a break near P within the break cost bound (only the break cycle
       flagged) and one near S outside it (no flagged frame passed as good)
     - exists; passes under the four-state simulator on seed 1
   * - R11 time map error
     - ``timebase_map``; ``top_launch`` for the transmit map at the pins
     - unit exists; ``top_launch`` passes under Verilator on seed 1 (3.825 ns); the receive
       timestamps at top level need the DMA or DC engine and are planned
   * - C1 forwarded frame older than applied outputs
     - ``models`` (``cyclic``); ``top_c1``, with new outputs every cycle:
       forwarded frames flagged ``OVERTAKEN`` and skipped by the nodes past
       the break
     - models covered; ``top_c1`` passes under both simulators on seed 1
   * - C2 output commit and swap waiting for bursts
     - ``image_*``; ``top_c2`` for the outputs, and the paired
       ``INPUT_SWAPS`` reads of every top-level image check for the inputs
     - ``top_c2`` passes under Verilator on seed 1
   * - C3 reference time as NOP until new delays are written
     - ``top_dc_c3`` for a break, ``top_dc_heal`` for the HOLD at healing
     - both exist, known failing
   * - V12 healing measurement on a 2^24 ns baseline, V13 HOLD never left
       set
     - ``top_dc_heal``
     - exists, known failing
   * - C5 forwarded frames behind later copies
     - ``rx_buffer``; ``top_c5``, a break near S of rings with 20 µs cables,
       every forwarded frame completing
     - ``top_c5`` passes under the four-state simulator on seed 1
   * - C6 healing from one launch port
     - ``models`` (``breaks``) for the node rules; ``top_c6``, a break after
       node 1 of rings with long cables past it, healed to reversed mode
       with no frame discarded at a node
     - models covered; ``top_c6`` passes under the four-state simulator on
       seed 1 (about 10 minutes of wall time)

Cover properties
~~~~~~~~~~~~~~~~

The points below are cover properties of ``bdc_tb_cover``, which is bound
into the top-level testbench (``dv/tb/bdc_tb_cover.sv``) and reads the
design by hierarchical names. Verilator counts each property in the coverage
data of its run. The four-state simulator counts none, so every property
also prints ``COVER <name>`` at its first hit in a run, and the coverage
report reads these lines from the logs of the tests that run under the
four-state simulator only. A property hit in either ring or port counts. The
``coverage`` step fails when a property is never hit by a passing run, unless
it is listed in ``dv/known_failures.txt`` (Coverage, below).

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Property
     - Condition
     - Expected from
   * - ``reset_core_alone``, ``reset_tx_alone``, ``reset_rx0_alone`` to ``reset_rx3_alone``
     - the reset of one clock domain asserted while every other reset is released and a frame is in flight or was on a pin in the last 2,048 core cycles
     - ``top_resets``
   * - ``step_positive``, ``step_negative``
     - a time step with a positive and with a negative ``STEP_NS`` taken by the time base
     - ``top_dc_pulse``
   * - ``dma_rejected_too_long``, ``dma_rejected_gate_timeout``, ``dma_error_descriptor_read``, ``dma_error_malformed``, ``dma_error_buffer_read``, ``dma_error_buffer_write``
     - a completion of each ``REJECTED`` and ``ERROR`` detail of "Interface", Acyclic DMA, written by the DMA
     - ``top_dma_errors``, ``top_regs_unbuilt``
   * - ``break_link_down_alone``, ``break_wrong_port_alone``, ``break_truncated_alone``
     - the cycle in which a ring enters broken mode with exactly one break
       event kind seen; a copy back on its launch port also comes back short
       of hops, so the wrong-port point allows a short hop beside it
     - the break tests
   * - ``break_missing_alone``, ``break_short_hop_alone``, ``break_wkc_short_alone``
     - the same for a missing return, a hop count below N and a WKC
       shortfall of partial copies
     - ``top_break_sources``
   * - ``break_entered``
     - every entry into broken mode, printed with its event kinds. A break
       event taken while the ring is in broken mode (found closed) is no
       entry and counts in none of the points above
     - the break tests
   * - ``break_event_broken``
     - a break event taken while the ring is in broken mode, printed with
       its time
     - ``top_break_sources``
   * - ``break_mid_frame``
     - a ring enters broken mode with a truncated copy among its events
     - ``top_break_frame_fit``
   * - ``break_first_segment``, ``break_middle_segment``, ``break_last_segment``
     - a position taken in broken mode of segment 0, of a segment between, and of segment N on a ring of more than two nodes
     - ``top_break_first``, ``top_break_middle_fit``, ``top_break_last``
   * - ``shadow_swap_in_flight``
     - the scheduler swaps its banks while the ring's tracker holds a live tag
     - ``top_table``
   * - ``commit_rejected_slot0`` to ``commit_rejected_command``
     - a commit check that ends rejected with each of the seven reasons
     - ``top_regs``
   * - ``commit_rejected_overlap``
     - a commit check that ends rejected because two slots share a descriptor
     - ``top_table_overlap``
   * - ``latch_time_wrap``
     - a node's two receive times of one latch round, as the DC engine takes them, with the second below the first, so the node's time wrapped between them
     - ``top_dc_delay``
   * - ``forward_launched``
     - a caught copy launched by a transmit mux from the forwarding source
     - ``top_break_first``, ``top_r10``, ``top_c5``
   * - ``guard_refused``
     - a gate answer that keeps an acyclic frame back
     - ``top_dma_guard``

Targets
-------

The targets are those of the requirements. The figures are measured only by
the tests named here.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Target
     - Measurement
     - Test
   * - sync, nodes within ±20 ns of the reference node
     - after convergence, at every cycle boundary of 200 cycles, the ring
       model's ``time_error`` of every node; nodes at ±100 ppm with
       0.1 ppm/s wander, 8 ns timestamps and 2 ns jitter
     - ``top_dc_sync`` (``make test TEST=top_dc_sync``, seed 1, four-state, and Verilator on an earlier tree):
       7.15 ns at worst on ring 0 and 6.14 ns on ring 1
   * - sync, main device within 10 ns RMS
     - the block's system time at the ``sync_out`` edge against the
       reference node's true time at that edge, RMS over the same 200 cycles
     - ``top_dc_sync`` (``make test TEST=top_dc_sync``, seed 1, four-state, and Verilator on an earlier tree):
       4.06 ns RMS, 6.01 ns at worst
   * - delay within ±3 ns after 16 rounds
     - ``SEGMENT_DELAY`` of every entry of the DC node window against the
       ring model's ``segment_delay``
     - ``top_dc_delay`` (``make test TEST=top_dc_delay``, four-state and Verilator, seed
       1): 1.627 ns at worst on the 256-node ring and 0.781 ns on the 8-node
       ring, 0.593 ns RMS over 266 segments; 15 nodes wrapped between their
       two latches of a round
   * - launch within one 8 ns slot of its offset
     - the PHY's SFD time less 64 ns against the boundary plus the slot's
       offset in system time, for every cyclic frame, with the DMA queue kept
       full
     - ``top_launch`` (``make test TEST=top_launch``): 396 frames within
       3.825 ns of their offsets at the best clock offset of a 12.5 ns
       snapshot window, on seed 1 in both simulators; the acyclic
       queue was empty, because the DMA is not built
   * - break costs at most its own cycle
     - a break at a random instant, then the status words of every cycle:
       only the cycle of the break flagged and never good, the next complete
       with WKCs equal to the reference model's, the position within two
       cycles, and no cycle lost at healing
     - ``top_break_sweep`` and ``top_break_sweep_2`` (four-state, seed 1):
       one cycle flagged per break at worst, none passed as good, the next
       cycle complete after all 32 breaks, the position within 0.55 cycles
       and no cycle lost over 32 healings, so met. On the 256-node ring with
       a table that needs pieces, ``top_break_pieces_long_1`` to ``_3``
       (``make test TEST="top_break_pieces_long_1 top_break_pieces_long_2
       top_break_pieces_long_3"``, four-state, seed 1) gave no cycle flagged,
       none passed as good, the next cycle complete and the position within
       1.05 cycles over three breaks. These rings are not measured, so they
       do not heal. ``top_break_sweep_pieces`` (``make test
       TEST=top_break_sweep_pieces``, four-state, seed 1) measures the ring
       and heals six breaks: at most one cycle flagged and no cycle lost at
       healing, but one flagged frame passed as good and the next cycle
       not as the model after one break of the six-node ring, and the
       position within 2.39 cycles on the 256-node ring, so not met by that
       reading

The model self-test exercises the same measurements without the block, so a
fault in a model is found before it is blamed on the RTL. Its figures check
the models only. With the node-side loop of the ring model, the worst node of
``make test TEST=models`` stayed 7.0 ns (seed 1) and 7.0 ns (seed 2) from
node 1 over 200 cycles, about 2 ns RMS, in both simulators.

Coverage
--------

Coverage is taken from the runs of ``make test``. Every Verilator build of a
test is made with line, branch and cover point counters
(``TEST_COVERAGE``, which holds ``--coverage-line --coverage-user``), and
every Verilator run writes its own data file beside its log. The
``coverage`` step of ``make ci`` merges the data of every Verilator run of the
selected tests with ``verilator_coverage`` and reports it, so CI builds and
runs each testbench once. ``make coverage`` runs ``make test`` and then the
same report. The mutant runs build without the counters.

The tests of ``LONG_TOP_TESTS`` (``top_dc_delay``, ``top_dc_sync``,
``top_dc_servo``, ``top_dc_c3``, ``top_dc_heal``, ``top_break_sweep``,
``top_break_sweep_2``, ``top_break_flap``, ``top_break_second``, the three
``top_break_order`` tests, ``top_c6``, ``top_heal_reversed``,
``top_heal_reset``, ``top_break_pieces_dc``, ``top_heal_lost``,
``top_heal_break_near``, ``top_heal_break_far``, ``top_heal_reset_start``
and ``top_break_reversed``) run under the four-state
simulator only, which counts no coverage. Their code is outside the line and
branch measurement, and they add only the cover points that they print
(Cover properties, above).

Verilator places a line point on every block of statements and every ``case``
item, and a branch point on each arm of every ``if`` and ``?:``. Only the files of the
shipped block (``rtl/bdc_top.f``) count, not the models of the PDK's macros
nor the testbench. The instances and parameter sets of a module share each
point, which is covered when any of them reaches it. Concurrent assertions
carry no points. ``$(BUILD)/coverage/summary.txt`` gives both totals, the
figures of each unit, every cover property with the runs that hit it, every
run with its status, every point never reached and every waived point, and
``$(BUILD)/coverage/annotated`` holds the sources with their counts.

The step passes only when both totals reach 90 %, every cover property is hit
by a passing run or is listed in ``dv/known_failures.txt`` as
``cover_<name>``, every passing Verilator run has written its data, and every
waiver matches a point that no run reached. The data of a failing run counts
towards the line and branch figures but its cover points do not. A missing
tool, a failed merge or a data line that cannot be parsed fails the step.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/bdc_coverage_waivers.txt`` with its
reason, matched by file and by the text of the point's line. Only code that no
input can reach is excluded.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Reason
   * - ``pick_macro`` of the two tiled memories, with its loop and choice
     - constant function that sizes the tiling at elaboration and is never
       called while the block runs
   * - ``default`` arm of eight state machines: the DC engine's break walk,
       calculation, frame, multiplier and table update, the MAC's receive, the
       healing sequence and the retirement's job
     - every value that the state register can be given has an arm of its own
       or is taken before the case

The ``default`` arms of the register decoders and of datapath case statements
are not excluded, because an access to an unmapped address or an unusual
input reaches them. The transmit MAC's next-state ``default`` is not excluded
either, because the runs reach it.

Results
~~~~~~~

The figures below are the last full measurement. They come from coverage
builds made apart from those of ``make test``, the method used before
coverage joined ``make ci``, on the tree before the ``_fit`` break tests and
the later healing tests were added. They hold all 43 top-level runs outside
``LONG_TOP_TESTS``, the four listed as known failures among them, and the 115
runs of all 54 unit tests. The three runs of ``retire_window`` failed, as
they did under ``make test`` on that tree, and their data is counted. Line
coverage is 97.0 % (1572 of 1621 points) and branch coverage 96.8 % (2750 of
2840 points), against 90 % each. The present tree has not been measured by a
whole ``make ci``, and no cover property was counted on that tree.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Lines (%)
     - Line points
     - Branches (%)
     - Branch points
   * - common
     - 100.0
     - 33 of 33
     - 100.0
     - 52 of 52
   * - dc_engine
     - 95.6
     - 237 of 248
     - 95.9
     - 422 of 440
   * - dma
     - 100.0
     - 130 of 130
     - 98.0
     - 345 of 352
   * - frame_builder
     - 90.6
     - 87 of 96
     - 85.1
     - 143 of 168
   * - image_mem
     - 100.0
     - 46 of 46
     - 100.0
     - 62 of 62
   * - image_port
     - 94.0
     - 47 of 50
     - 100.0
     - 64 of 64
   * - mac
     - 97.6
     - 40 of 41
     - 98.7
     - 73 of 74
   * - redundancy
     - 100.0
     - 99 of 99
     - 96.4
     - 243 of 252
   * - regs
     - 93.5
     - 288 of 308
     - 95.1
     - 213 of 224
   * - return_proc
     - 99.3
     - 140 of 141
     - 97.9
     - 325 of 332
   * - ring
     - 100.0
     - 17 of 17
     - 100.0
     - 28 of 28
   * - rx_buffer
     - 100.0
     - 23 of 23
     - 98.7
     - 73 of 74
   * - sched
     - 97.5
     - 118 of 121
     - 98.1
     - 153 of 156
   * - servo
     - 100.0
     - 48 of 48
     - 99.1
     - 115 of 116
   * - sync_io
     - 97.8
     - 44 of 45
     - 95.6
     - 65 of 68
   * - tag_tracker
     - 100.0
     - 78 of 78
     - 98.5
     - 134 of 136
   * - timebase
     - 100.0
     - 63 of 63
     - 99.3
     - 143 of 144
   * - top
     - 100.0
     - 1 of 1
     - 100.0
     - 4 of 4
   * - tx_mux
     - 100.0
     - 33 of 33
     - 98.9
     - 93 of 94

Only the frame builder is under 90 %, in its branches, which miss the system
time datagram of the DC frames, the refused tag, the frame over the maximum
length and the late frame.

Formal
------

``make formal``, a step of ``make ci``, runs the SymbiYosys proofs of
"Formal proofs": the guard band of the acyclic gate, proved by induction in
every ring mode, and tag exactly-once, which is bounded at a depth of 24
cycles (14 cycles of traffic after the reset and the clear) at 8 tags. Each
property is also a concurrent assertion of its checker module, and both
checkers are bound into every transmit mux and tag tracker of the top-level
testbench, so each top-level test checks them at full size under both
simulators.

Protocol models
---------------

``make model`` runs the Murphi models of "Tag protocol" with Rumur, each with
a limit of five minutes, and ``make model-counterexamples`` checks that each
rule of the models, switched off on a copy, gives back its counterexample.
Neither is part of ``make ci``. What each model leaves out is stated in "Tag
protocol", Models.

Mutants
-------

``make mutants``, a step of ``make ci``, runs the 32 rows of the mutant table
(``dv/mutants/bdc_mutants.csv``) as the README of ``dv/mutants`` describes.
Rows 7 and 21 survive and are waived with their reasons in
``dv/mutants/bdc_mutant_waivers.txt``.

Checker bugs
------------

The checkers of the top-level tests were run against a deliberately wrong
design. The table below holds these deliberate test bugs, at least one for
each checker. Each is a one-line fault applied to a copy of the tree, never to the
product. ``dv/mutants/bdc_checker_bugs.py`` applies each row of
``dv/mutants/bdc_checker_bugs.csv`` to its own copy and runs the named test
under the four-state simulator, and a row is caught when the test fails.

.. list-table::
   :header-rows: 1
   :widths: 6 10 44 16 24

   * - Row
     - Checker
     - Fault
     - Test
     - Result
   * - 1
     - break
     - the position of a break is taken one segment too high
       (``bdc_redundancy``)
     - ``top_break_first``
     - caught on seed 1: the position of both breaks never reported
   * - 2
     - DC
     - every ``OFFSET`` written to a node is 100 ns too large
       (``bdc_dc_engine_frame``)
     - ``top_dc_delay``
     - caught on seed 1: every node's ``OFFSET`` on both rings read 100 ns
       (0x64) above the model's, for example 0xFFFFFFFF978E94A0 against
       0xFFFFFFFF978E943C on node 1 of ring 0, and the run failed with 264
       failures. It took 57 minutes of wall time on a loaded machine
   * - 3
     - launch
     - every cyclic frame is given a launch time 8 ns late
       (``bdc_sched_cursor``)
     - ``top_launch``
     - caught on seed 1: a launch error of 4.925 ns against 4.1 ns
   * - 4
     - image
     - the return processor is not held while an input swap is due
       (``bdc_image_mem``)
     - ``top_image_due``
     - caught on seed 1: the input image of cycle 13 read 0x0D in byte 0,
       the ``OUTPUT_CYCLE`` returned by the system frame of cycle 14, against
       the model's 0x0C. ``top_cyclic`` had passed on seeds 1 and 2 with this
       row. Its frames return the same inputs in every cycle, so a write of
       the next cycle that lands before a swap leaves the image equal to the
       model, and its swaps are seldom held while a return is ready
   * - 5
     - DMA
     - ``WKC_SUM`` of every completion is one too large
       (``bdc_dma_complete``)
     - ``top_dma``
     - caught on seed 1: ``WKC_SUM`` one above the model's in every
       completion (run before the DMA's completion moved into
       ``bdc_dma_complete``, whose line the row now names)
   * - 6
     - image
     - bit 0 of every input byte written to the back bank is inverted
       (``bdc_return_image``)
     - ``top_cyclic``
     - caught on seeds 1 and 2: input byte 0 of ring 0's first cycle read
       32 against the model's 33

Known limits of the method
--------------------------

- A frame is carried through the ring model once it has been received whole.
  When the ring's loop time is shorter than the frame's time on the wire, the
  return starts late, and ``late_starts`` of the PHY counts it. Tests that
  check return times use rings whose loop is longer than their frames.
- Finding S7 applies to the models as it does to the block: a node whose
  oscillator is within about 1 ppm of the main device keeps nearly the same
  timestamp phase in every round, so averaging 16 rounds does not remove its
  quantization error, and a segment next to it can be several ns off. The
  ``delay`` group draws its oscillators from the seed and does not force such
  a node.

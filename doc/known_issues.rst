Known issues
============

This list holds every feature not yet built, every test that fails, every
target not yet met or measured and every weakness found by a probe or by
reading, a line and a reason each. A failing test stays in the suite and is
also listed in ``dv/known_failures.txt``, where it is reported without failing
``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - Protocol models of arrival and release
     - The Murphi models of "Tag protocol" do not model the arrival marks,
       the held state, the release of non-cyclic frames at the gate or the
       retirement of a frame refused a tag, and ``make model`` was not run
       again after these were added to the tracker. The tracker's formal run
       covers exactly-once with them to depth 24.

Failing tests
-------------

Every test below stays in the suite and is listed in
``dv/known_failures.txt``. Tests that pass under the four-state simulator but
had no Verilator run on the final tree are listed there too, and are reported
as passing once they pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_break_middle``, ``top_break_frame``
     - On the 256-node ring the frames of slots 1 and 3 (about 10.9 and
       6.2 µs on the wire) caught on P after a break in segment 129 are
       longer than the largest gap of the schedule on S (about 5.1 µs), so
       they can never be forwarded ("Architecture", Break cost). They are
       drained and retire ``LOST``, equal to the reference, and three cycles
       are flagged, in ``top_break_frame`` the cycle after the break among
       them. The frames of slots 0 and 2 are forwarded and complete with
       ``OVERTAKEN``. The 4-node ring is clean in both, and the position
       comes within 0.83 cycles. ``top_break_middle_fit`` and
       ``top_break_frame_fit`` run the same breaks with a table whose caught
       frames meet the forwarding bound, and pass under both simulators.
   * - ``top_dma_errors``
     - Fails under the four-state simulator on seed 1 on the tree that
       joins the ring changes for disable and enable, time steps and
       healing with the split DMA, while it passes on the split DMA alone.
       Descriptors 19 and 20 (ring 0, 900 bytes), which wait at the gate
       when ring 0 is disabled, get no completion within 300 µs, so ring 0
       keeps two slots (``DMA_STATUS`` 0x201) and the halt checks after them
       fail. The cause was not found.
   * - ``top_break_sweep``, ``top_break_sweep_2``
     - Fail under the four-state simulator on seed 1 (about 20 minutes of
       wall time each). Four of the 32 healings are followed
       within 8 µs of the switch by a new break event, after which the ring
       is found closed and returns to normal. ``RED_BREAKS`` and
       ``RED_HEALS`` then count one more each, and at one of them the slot 0
       frame launched at the switch is turned back at the node whose port
       had not yet opened, so that cycle is lost. Every other figure of the
       sweep is met (see Targets, Breaks).
   * - ``top_break_second``
     - Fails under the four-state simulator on seed 1. The position now
       stays at the break nearer P (2), but neither repair heals the ring:
       the nodes between the two breaks keep the ports towards both breaks
       closed, so neither copy reaches them and the healing cannot read node
       k+1. At the end ``RED_BREAKS`` reads 1 and ``RED_HEALS`` 0 against 2
       each, and cycles are lost after the last repair. "Architecture"
       (Healing) states the case and gives no way yet to reopen those ports.
       One way would be to open the near port of the first break at once
       when it regains link while a second break remains, which only
       lengthens the line from P, and then to heal the second break as a
       first one. Node k+1 cannot be written before port 1 of node k opens,
       and until its own port 0 opens every frame that comes back to it is
       turned back towards the second break ("Fieldbus protocol", Ports and
       loop-back). The write that opens node k+1 would therefore have to
       ride in the first frame through node k and take effect before that
       frame's head comes back to node k+1, which a short line past it does
       not allow. No test runs the other orders of breaks and repairs.
   * - ``top_step``
     - Fails on seed 1 under the four-state simulator. After a software
       step the pacer keeps the grid of the old time, so the frames of the
       cycle launch the step away from their offsets in the new time
       (12,342 ns after a step of +12,345 ns), the cycle numbers of slot 0
       jump by three or four after a forward step of three cycles, and the
       image memory's assertion on a withdrawn input swap fires after those
       steps. The sync pulses away from the steps keep their phase in the
       new time (4.17 to 5.83 ns after their programmed time).
   * - ``top_reenable``, ``top_dma_reenable``
     - Fail on seed 1 under the four-state simulator. An enable while the
       ring drains is refused, as specified, and is taken 17 µs after the
       disable (77 µs with the acyclic queue full). From the first new run
       on, the ring's assertion that cycles complete in fill order fires
       every cycle until the simulator's error limit ends the run.
   * - ``top_tx_restart``
     - Fails on seed 1 under the four-state simulator. Frames requested
       before a transmit reset of 1 µs read ``NOT_LAUNCHED`` although their
       launches lie 4 to 7.5 µs after the release, which "Interface"
       (Transmit reset) has launched normally.
   * - ``top_rx_short``
     - Fails on seed 1 under the four-state simulator. A receive reset of
       1 ns on S in mid-return is seen: the copy is truncated, one
       ``ERR_RX_TRUNCATED`` is logged and one frame is lost. The ring then
       enters broken mode and launches on both ports, although a receive
       reset is no break event ("Interface", Receive reset).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Sync and delay at top level
     - Met under Verilator on seed 1 on the tree with the DC engine's healing
       part (``top_dc_delay``, ``top_dc_sync``, ``top_dc_servo``, figures in
       the README), and after a healing to normal mode and an aborted one
       (``top_dc_heal``).
   * - Breaks
     - Not met. Breaks in the first and last segment cost at most their own
       cycle with every frame correct, and the position comes within 0.02
       cycles (``top_break_first``, both simulators, and ``top_break_last``,
       four-state simulator, seed 1). On the 256-node ring a break in segment
       129 flags three cycles, because the frames it catches of its two
       longest slots fit no gap on S and are lost (``top_break_middle``,
       ``top_break_frame``). A break on a 20 µs cable flags two cycles,
       because the cable holds frames of two cycles when it is cut
       (``top_c5``, both simulators, seed 1), which misses the figure of one
       cycle in that case.
       With a table that meets the forwarding bound the same break flags one
       cycle (``top_break_middle_fit``, ``top_break_frame_fit``, both
       simulators). Over the 32 breaks of ``top_break_sweep`` and
       ``top_break_sweep_2`` (four-state simulator, seed 1) at most one cycle
       is flagged per break, no flagged frame is passed as good, the next
       cycle is complete and correct after every break and the position comes
       within 0.55 cycles, but one cycle is lost at one of the 32 healings
       (see Failing tests), against none.
   * - CI time
     - Not met. ``.ci/run`` on a clean clone, on 8 cores with one other
       simulation beside it for part of the run, took 29 minutes 20 seconds,
       against the ten-minute aim. Most of it is the twelve long top-level
       tests, which span the DC engine's 2^24 ns rate baseline, up to 58 ms
       of simulated time, and take 10 to 25 minutes each under the
       four-state simulator. ``make ci`` starts them first, and ``make test``
       stops any run at 90 minutes of wall time. Under Verilator the same
       tests ran 10 to 15 times slower (``top_break_flap``: 3.6 against 48 µs
       of simulated time a second on one loaded machine), so they run under
       the four-state simulator only, and their code is outside ``make
       coverage`` by default. ``make coverage`` is not part of ``make ci``:
       it takes about 75 minutes on its own.
   * - 480 MHz
     - Met by the estimate of layout only. With every unit in the block,
       ``make synth`` gives 682,003 cells and the estimate meets 2,083 ps
       with 11 ps to spare. Its latest paths run in the DMA's time stamp
       conversion (11 ps), the transmit mux's gate sums (10 ps) and the DC
       engine's and frame builder's time conversions (20 to 24 ps). The
       slack of the netlist before any repair, with ideal clocks and wires by
       fan-out alone, is -1,625 ps, and only layout can tell how much of it
       the repair takes back. The ring, which synthesis builds once for both
       rings, misses by up to 63 ps on its outputs (the builder's requests and
       the return processor's error records), which leave from registers,
       against the port budget that synthesis gives the ring. Alone
       (``make synth-units``, last run before the map registers of the
       scheduler and the frame builder were added), the scheduler meets with 1 ps to spare, the
       frame builder with 4 ps and the return processor with 3 ps, while the
       tag tracker misses by 461 ps, the transmit mux by 32 ps, the
       redundancy gate by 81 ps and the common lint top by 126 ps, each on a
       path from an input port to an output port, which the unit
       constraints leave no time. Layout has not been run on the block.
   * - Image copy after a swap
     - 1,024 lines take 2.14 µs alone and up to 4.3 µs beside the builder,
       against the plan's 2.1 µs (``make test``, ``image_short``).
   * - Line and branch coverage
     - Met in figures, not passed, and not run by ``make ci``. ``make
       coverage`` gave 97.0 % of line points and 96.8 % of branch points of
       the RTL, against 90 % each, on a tree on which ``retire_window``
       still failed on all three seeds (its testbench was fixed later, and
       it passes in ``make ci``), so the run did not pass. The coverage run
       was not repeated. It covers the tests of that tree only, without the
       ``_fit`` break tests and the healing tests. The frame builder's
       branches are at 85.1 %. The long top-level tests are left out, and
       the run takes about 75 minutes. The test plan's cover points are not written as cover
       properties or covergroups, so no tool measures them.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - MAC
     - A transmit reset cuts the frame on the wire, as specified, and the gap
       is not kept after it. Up to 255 frames that find the receive FIFO full
       from start to end are held as a count, and beyond that they would be
       lost without trace, which an assertion reports. ``top_resets`` on seed 1
       cuts no frame with its transmit reset, so the cut on the wire is
       checked only by the MAC's own testbench.
   * - Transmit mux
     - A frame requested before a transmit reset is not launched, even when
       its launch falls well after the release, because its count would need
       converting again. "Interface" (Transmit reset) states this as the
       outcome, and the ``ring_tx`` unit test checks it, but with a
       ``RING_LEAD`` longer than the reset such a frame is lost where it could
       have been sent.
   * - Acyclic DMA
     - The gate-wait timer counts from the low byte of the system time and
       saturates at 2^32 − 1 ns, so a time step moves it by up to 255 ns and a
       ``DMA_GATE_TIMEOUT`` of 0xFFFFFFFF never fires. ``EGRESS_NS`` and
       ``INGRESS_NS`` are taken one and two counts after the MAC's SFD count,
       and the top-level DMA tests hold both to the PHY model's edges. A
       returned copy stalls the return processor for two
       cycles per datagram while its WKCs are walked. Completions and
       write-backs run in index order, so a frame waiting at one ring's gate
       holds the slots of returned frames of the other ring. The unit
       synthesis meets the core clock with 0 ps to spare on the estimate
       (``make synth-units``, ``bdc_dma``), its latest path in the time
       stamp conversion. The gate learns of a transmit reset through the
       MAC's synchronized ready, so a frame released in the few cycles before
       that ready falls is cut by the reset and completes ``LOST``.
   * - Acyclic DMA, merged copies
     - A second partial copy is read twice from its receive buffer, and its
       merge reads and writes every line of the slot, four to five cycles a
       line. By count of cycles, not measured, it holds the return processor,
       and the cyclic copies behind it, for about 830 cycles (1.7 µs) for a
       frame of 1,514 bytes. A position datagram
       processed by both copies sets ``LENGTH_ERROR`` in the completion but
       logs no record and raises no ``DMA_ERROR``. The two passes are checked
       in the DMA's unit testbench against its model of the return processor,
       not in the ``return_proc`` testbench, which sends no acyclic frame.
   * - Redundancy manager
     - Δ for the return by itself is asked
       once each time the ring is reversed and not again when the DC engine
       rewrites its node table. A caught copy waits up to one slow cycle at
       the head of its catch stream before it is drained, and the frames
       behind it in that receive buffer wait with it. A forwarded frame lost
       at its deadline reads ``LOST`` and ``OVERTAKEN``, which is checked by
       the ``tag_tracker`` and ``retire_window`` unit tests only. The frames
       overtaken at a return to
       P are chosen from the low word of the launch time, so the window is
       dropped about 2^30 ns after the return. It is checked in the
       ``redundancy`` and ``retire_window`` unit testbenches only, and no
       top-level test returns a reversed ring to P. After a second break
       while broken the nodes between the two breaks cannot be reached, so
       no healing can read them and the ring stays broken after both repairs
       (``top_break_second``, four-state, seed 1, with the position kept at
       the break nearest to P). A DC engine frame sent
       on one port in broken mode that comes back on that port with a hop
       count below N is caught and forwarded like a cyclic one, as
       "Architecture", Receive path, allows, which takes time on the other
       port and delays the engine's return. A copy of a frame built in
       broken mode never counts as a break by its port or hop count, so a
       port that did not open at a healing is seen by the frames built after
       the switch and by the port status reads, a few µs later than by the
       first frame of the cycle. The opening times hold while a node's time
       error changes by less than 336 ns between its last time read and its
       opening, at most one round trip and five fast cycles. Before a
       healing the port status reads go out in every system frame while the
       ring is broken with a position, whether the nodes answer or not. A
       healing given up because its HOLD writes failed is not tried again
       until a new break, a write of ``HEAL`` from clear to set or an enable,
       and a return given up the same way waits for the next ``RETURN``. The
       HOLD failures and the unanswered reads are tested in the
       ``redundancy`` unit testbench only. The arbiter's commit and the source handshakes
       are combinational from their inputs, so its unit synthesis misses on
       those paths, which are judged in the block run.
   * - Frame builder
     - A frame dropped because it is late or of an old epoch still takes the
       image lines already requested for it, so a stalled image memory holds
       the frames behind it as well. A frame handed to a transmit mux before
       a time step is sent at its old launch count, because ``bdc_launch_t``
       carries no epoch and the mux does not compare it, so the rule of
       "Interface", Ring settings and status, for frames requested before a
       step is met only for frames still in the scheduler or the builder. No
       unit test yet sends a late frame closely followed by a frame that
       launches on time, or a request of an old epoch through the builder,
       and no top-level test steps the time under traffic.
   * - Return processor
     - A cyclic copy is read from its buffer twice,
       once to check it and once to write it. Catching, the hand-off and the
       block area check are unit-tested only in part (one caught copy, no
       block layout), and no top-level test has yet sent a caught frame.
   * - Image memory
     - One beat per cycle in each direction is not reached when reads and
       writes meet on one ring's output image, which is one single-port
       bank. A commit-cycle write refused by the design is never seen, so
       that branch of the testbench model is untested.
   * - Time base
     - A step in the first 131.7 µs after reset delays the map's full
       accuracy by as long again. Metastability is not modelled. Each time
       map sees its GMII domain's reset through a plain two-stage
       synchronizer, so a reset shorter than a core cycle can pass it unseen,
       while the MAC and the asynchronous FIFOs see it. This was found by
       reading, and no test resets a GMII domain for less than a core cycle
       at the top level.
   * - Tag tracker
     - A non-cyclic frame takes the mode the tracker sees when it takes the
       frame's release from the gate's queue, a few cycles after the gate's
       commit, so a mode change in between gives the frame the new mode's
       ``BROKEN`` and deadline while its copies follow the old one.
       The exactly-once proof is bounded at depth 24 (``make formal``), and
       "every tag eventually retires" rests on the testbench's overdue bound.
       A non-cyclic tag that is never released and never reported keeps its
       tag, because no reclaim at a deadline is built. The unit that holds
       such a tag can still release it after any deadline the tracker could
       set (a DMA frame may wait at a disabled ring's gate without limit when
       ``DMA_GATE_TIMEOUT`` is zero), and the frame would then go out on a
       retired generation while its descriptor waits for a retirement that
       never comes. A reclaim needs that unit to drop a reclaimed tag. The
       arbiter gives the tag of a withdrawn DMA frame back as a release with
       no copy, which retires it. The unit testbench drives no ``detect``,
       and its arrival reports never cover a frame.
   * - Servo
     - The testbench's plant takes the path delay as exact, and ``locked``
       is checked only after updates.
   * - DC engine
     - The egress time in both time datagrams carries ``PORT_TX_LATENCY`` of
       P, so the S copy's time is off by the difference of the two ports'
       latencies. A frame offered at the gate that is never released (a ring
       disabled in mid-measurement) keeps the engine from a new ``START``
       until a core reset. HOLD writes that fail four times leave
       ``hold_done`` low, so the redundancy manager waits until the next
       healing decision. When a healing attempt fails on a short frame while
       other read frames are in flight, their returns are still counted
       against the next attempt, which can use up the four attempts early. No test resets the core during a
       healing (design review V13). In reversed mode the read and time-read
       frames of a measurement started by ``START`` still go out on P, while
       those of a healing to reversed mode go out on S, and no top-level test
       has run a healing, a return or a break in reversed mode with the
       engine. On reason 3 the held nodes on the near side of the new break
       get their delay but no new offset. A lost or short frame of the
       fallback after a failed healing leaves the nodes not yet written held
       until the next ``START`` or healing. A ``START`` that comes while the
       fallback or a break's writes have frames in flight is answered OKAY
       but dropped, so the state stays running. The unit
       testbench's nodes do not steer their rate, so their system time is
       checked at the instant of the time read only.
   * - Scheduler
     - The gap merge takes
       eight cycles for each frame of a slow cycle, so a large table at a
       large slow multiple swaps some slow cycles after its commit. A frame
       whose lead point lies within about 20 ns after slot 0's at a swap is
       requested that much later. An acyclic frame released on a disabled
       ring can still overlap the first launch of the next run when
       ``RING_START`` is moved earlier after its release, and on a disabled
       ring whose ``RING_START`` has passed a frame longer than ``RING_LEAD``
       less ``RING_GUARD`` waits at the gate. The sync pulses do not search
       the grid after a step as the pacer does. After a backward step they
       wait for their next boundary in the new time, so they miss the
       boundaries that the pacer takes again, and after a forward step they
       catch up at five to seven core cycles a fast cycle, so a step of
       seconds leaves them without pulses for a long time.
   * - Mutants
     - Two survivors are waived with their reasons (rows 7 and 21), both by
       reasoning only, because the equivalence checker did not finish.
   * - DC tests at the top level
     - Every measurement spans the rate baseline of 2^24 ns, about 17 ms of
       simulated time, and under Verilator the top level simulates about
       14 µs a second of processor time, so ``top_dc_delay``, ``top_dc_sync``,
       ``top_dc_servo``, ``top_dc_c3`` and ``top_dc_heal`` take 25 minutes to
       an hour each, well past the CI aim. The
       delay test keeps node rates 1.5 ppm apart (design review S7). Healing
       is tested on an eight-node ring that heals to normal mode only, with
       neither the retries after a lost frame nor a core reset during a
       healing, and reversed mode has no top-level test. The node offsets are
       checked only against the main device's time right after the writes.
       The main device's error in ``top_dc_sync`` and ``top_dc_servo`` is
       mostly a constant offset (a mean of 4.0 to 6.7 ns within 4.1 to 7.0 ns
       RMS), read at the ``sync_out[0]`` edges with an output path taken as
       2.5 core periods, so part of it may be the test's assumption.
   * - Break tests
     - The image is polled every 8 core cycles, and a cycle that completes
       within one read of the inputs and status words after the one before
       (a few hundred nanoseconds) is not read and counts as unseen, which
       fails the test. None was missed in the four-state runs. The frames cut
       by a break are found from each copy's SFD at the pins and the ring
       model's cable and forwarding delays, in the direction of launch only,
       so a frame cut on its way back by a second break is not counted. The
       copies of a launch are not checked in a window after each break (5 µs
       for the first and last segment, a fast cycle plus the loop time plus
       20 µs elsewhere) and around each change of ``RED_STATUS``, so a late
       detection within it passes. The block's own datagrams in slot 0 are
       stripped before the comparison and are not checked by these tests, and
       the error log is not compared. The 256-node rings use short cables and
       quick nodes (a loop of about 110 µs), so no break test comes near the
       500 µs copy skew, and healing is exercised only on rings of up to eight
       nodes, because the DC measurement it needs spans at least 2^24 ns.
       ``top_r10`` outside the break cost bound checks only that no flagged
       frame is passed as good. No test was run against a deliberately wrong
       expectation yet.
   * - Step, reset and healing tests at the top level
     - The grid tests read each ring's status words four times a cycle, so
       cycles that complete together after a late return are judged by the
       last of them only. That cycle numbers count up by one across a step,
       with at most the cycle of the step lost, is the tests' reading of the
       requirement, because "Interface" does not yet number cycles after a
       step. Steps are commanded by software only, no servo step is forced.
       No test yet makes a frame late and the next one on time, because no
       build time is specified from which a table could do so, and none
       commits two slots with overlapping descriptor ranges, because
       "Interface" gives no rule for them yet. There is no top-level test of
       a received frame meeting a full MAC receive FIFO, of a break while the
       ring is reversed, of a fresh ``START`` and healing after a core reset
       in a healing, or of a forwarded DC engine or DMA frame compared field
       by field with its caught copy. No test completes a healing to
       reversed mode, so the derived expectations of that case are unused.
   * - Node models
     - A frame goes round the ring model only once received whole, so on a
       ring whose loop time is shorter than the frame the return starts late.
       A node within about 1 ppm of the main device does not average out its
       timestamp error (design review S7).
   * - Specification
     - The servo's settled arithmetic (``doc/servo.rst``) and the sync and
       latch gaps noted in "Sync and latch" are not yet carried into
       "Interface". The register header check (``make lint``) covers the
       group tables, causes and error codes, not the statistics, slot,
       descriptor and DC node windows or the DMA and status word layouts.

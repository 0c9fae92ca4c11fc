Known issues
============

This list holds every feature not yet built, every test that fails, every
target not yet met or measured and every weakness found by a probe or by
reading, a line and a reason each. A failing test stays in the suite and each
of its failing runs is also listed in ``dv/known_failures.txt`` by test,
simulator and seed with its recorded failure, where it is reported without
failing ``make test`` as long as it fails in that way alone.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - Protocol models of release and pieces
     - The message model of "Tag protocol" now holds the arrival marks and
       the held state, bounded at a depth of 40 rules, and the cyclic frames
       refused a tag (``make model``, each run once through the model's run
       script on a loaded machine, see "Tag protocol", Results). It still
       leaves out the release of non-cyclic frames at the gate and the
       reserved tags, pieces and a second break. ``make model-counterexamples`` was not run
       again after the marks were added. The scenario of the
       ``ARRIVAL_HOLD`` counterexample (a copy stored at its deadline) is
       tested in the ``tag_tracker`` unit testbench only. The test cases
       listed in "Tag protocol", Test cases from the models, are scenarios;
       none is a test of that name, and their mapping onto the tests of the
       suite has not been written down.
   * - Top-level tests of pieces
     - ``top_break_pieces_lost`` loses a middle and a last piece,
       ``top_break_pieces_dma`` holds a caught DMA frame past a short window,
       and ``top_break_pieces_long_1`` to ``_3`` break a 256-node ring whose
       table needs pieces. The break sweep with healing on that ring,
       ``top_break_sweep_pieces``, fails (see Failing tests). After the tag tracker was split and the
       healing reworked, the lost, DMA, 256-node and DC tests of pieces
       passed again on seed 1 under the four-state simulator. The check takes every piece
       of a frame in order and has not been run on pieces returned out of
       order.
   * - Exactly-once proof of pieces
     - The proof ``bdc_tag_pieces`` (``make formal-long``) constrains the
       piece fields of starts and updates as the forwarder and the return
       processor drive them and asserts the piece rules of "Tag tracker",
       Pieces (Formal proofs, Tag exactly-once). It is left out of
       ``make formal`` and ``make ci`` because it runs about 1.7 times as
       long as ``bdc_tag_tracker``. It found no failure to its depth of 24 in
       2,988 s on a loaded machine, past the 1,800 s limit of
       ``make formal`` (Formal proofs, Results). A piece is first taken in
       step 21, so the
       depth reaches only the first pieces of a frame. The piece checker
       is stated on the tracker's internal record words, not on a model of
       its own, and the arrival piece fields stay free. ``make formal`` runs
       ``bdc_tag_tracker`` as before, which leaves the piece fields free and
       checks no piece rule.

   * - Module size
     - The house limit of about 600 lines of logic a module is not met by
       ``bdc_return_proc`` (about 1,700 lines), ``bdc_frame_builder`` (about
       1,470), ``bdc_dc_engine`` (about 1,230), ``bdc_sched_table`` (about
       1,000) and ``bdc_sched`` (about 920). The DMA and the tag tracker are
       split along their stages, and the DC engine, the scheduler and the
       transmit mux only in part (the mux's busy-until time and acyclic gate
       are ``bdc_tx_mux_gate``, which leaves about 580 lines of logic in
       ``bdc_tx_mux``). The tracker's top module keeps the arbiter of its
       changers, whose lines carry mutant rows 21 and 35, because the mutant
       script finds a row's line only in the file the row names.
   * - Findings of the last design review
     - Q3 of "Design review" (Healing, time steps and forwarding rules) is
       not fixed: the forwarder's 40-byte margin missing from the forwarding
       bound. The review of the second break, the healing's read age, time
       steps and the receive reset window ("Design review", Second breaks,
       time steps and receive resets) found the faults below, and none of
       them is fixed yet.

       - T1. The single turn-back rule as reviewed drops every caught frame
         of a reversed ring at the break, because a forwarded S copy must be
         turned back at port 1. The rule has since been taken out.
       - T2. The nodes between two breaks are taken as isolated while frames
         caught between the breaks still reach them, so a join can shut out
         every S copy until the ring is enabled again.
       - T3. After a join at the near break the nodes between take the time
         with the delay of their path through S, about 100 µs off on the
         example ring.
       - T4. A healing that fails the 560 µs age check on every attempt, as
         at a fast cycle of 300 µs, leaves its nodes held for good.
       - T6. The 560 µs age limit of the opening times assumes a node
         correction of at most 500 ppm, which "Fieldbus protocol" does not
         require of a node.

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
   * - ``top_break_sweep_pieces``
     - Fails on seed 1 under the four-state simulator (27.3 ms simulated,
       six breaks on each ring, each healed). On the six-node ring
       (``RING_TIMEOUT_BROKEN`` 38,857 ns), after the break of segment 1,
       slot 2 of cycle 615 was caught on P at 19,330,556 ns with no frame
       ahead of it, and its first piece left on S at 19,382,653 ns, past
       its catch plus the timeout. Both pieces returned whole in time for
       their own deadlines, yet it reads ``LOST``, so it was given up before
       its release. The block still sent both pieces and held slots 0 and 1
       of cycle 616, caught behind it, until the second had gone. Slot 0
       was then forwarded whole at 19,445,157 ns, about 37 µs past the
       deadline that "Interface" gives it from its hand-off at the give-up
       (Ring settings and status, and Limits of redundancy: the next caught
       copy waits until the frame before it "has been sent, given up or
       dropped"), and read 0x00010302 (``RETURNED_S``, ``HOP`` 6,
       ``OVERTAKEN``) where the scoreboard retired it ``LOST``. One flagged
       frame was counted as passed good, the next cycle differed from the
       model and ``RING_FRAMES_LOST`` read 9 against 10. The design is
       likely at fault, or "Interface" does not state that a frame given up
       is still sent. Why the first piece waited 52 µs, past one gap of S,
       was not traced. The same late first piece of slot 2, read ``LOST``
       although its pieces returned whole, followed the breaks of segments
       2 and 3. On the 256-node
       ring, reversed since the healing of segment 3, the position of the
       break of segment 45 at 20,554,713 ns was first read 2.39 cycles
       later, with ``RED_STATUS`` read every 2 µs. The first copy that can
       give it reaches node 46 after the break, is turned back there and
       crosses nodes 47 to 256 toward S on their forward times (up to
       350 ns each, against return times of up to 100 ns in the direction
       the ring launches). By the ring model's cables and node times that
       way back takes 71.3 µs (2.28 cycles), against 21.6 µs from S to node
       46 and 26.5 µs for the whole loop from S. The first such copy was
       stored on S 73.5 µs after the break and gave the position two core
       cycles later, so on this ring no copy can give it within the two
       cycles that "Interface" (Redundancy) states.
   * - ``top_break_middle``, ``top_break_frame``
     - On the 256-node ring the frames of slots 1 and 3 caught on P after a
       break in segment 129 can be forwarded neither whole nor in pieces.
       Slot 1 holds one LOG_RW datagram of 1,212 bytes, which as a piece
       needs 11.06 µs with the guard band, and the longest datagram of slot 3
       (LOG_WR, 612 bytes) needs 6.58 µs with the forwarder's margin, against
       a largest gap on S of 5.95 µs. The ring lies outside the bound of
       "Architecture", Break cost, which its table meets up to an exchange of
       278 bytes against the 600 it runs. The forwarder drops both at once
       and they retire ``LOST``, equal to the reference, and three cycles are
       flagged, in ``top_break_frame`` the cycle after the break among them.
       The break scoreboard bounds the hand-off of each caught frame by the
       end of the one before it, and takes the retirement as the end of a
       frame that the forwarder drops, where "Interface" (Limits of
       redundancy) frees the forwarder at the drop. It therefore predicts
       the ``LOST`` retirements of ring 1 in ``top_break_frame`` one deadline
       after another, up to 991.8 µs, and counts the cycles still waiting at
       its check as six cycles unseen and nine lost at healing under the
       four-state simulator. Whether the block holds these cycles that long
       was not traced.
       The frames of slots 0 and 2 are forwarded whole and complete with
       ``OVERTAKEN``. ``top_break_middle_fit`` and ``top_break_frame_fit``
       run the same breaks with a table that meets the bound, and pass.
   * - ``top_break_order_24_42``, ``top_break_order_42_42``
     - Fail under the four-state simulator on seed 1 on every ring: nodes 3
       and 4, between the breaks in segments 2 and 4, are not isolated when
       the test checks them, no repair is joined, ``RED_HEALS`` reads 0
       against 2, two node ports stay closed and the nodes discard 394
       frames on a busy path. The second break cuts off frames that were
       between the two segments. Such a frame is turned back at each break
       in turn and circulates for ever, because "Fieldbus protocol" (Ports
       and loop-back) drops only a frame that one node would turn back at
       both ports, so the nodes it passes never become isolated. A rule that
       drops a frame turned back a second time made both tests pass in the
       node model, but ``top_break_second`` then failed its last healing
       (nodes 4 and 5 kept a port closed), and the rule was taken out again
       untraced. The main device's side is not at fault in these runs.
   * - ``top_dma_reenable``
     - Fails on seed 1 under both simulators. With the acyclic queue full,
       all six enables of ring 0 are accepted after 16 to 107 refusals while
       the ring drains. Acyclic frames of ring 0 end 45 ns and 29 ns inside
       the guard band before the cyclic launches at 627.0 µs and 2,037.0 µs
       (Verilator; the four-state run gives the second). "Interface"
       (Meeting points) now lets a frame end up to 100 ns inside
       ``RING_GUARD``, because the gate does not count the time from its
       decision to the first preamble byte, but the top testbench's guard
       band check still holds every frame to the whole band, so the test
       fails under the stricter check.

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
       cycle is complete and correct after every break, the position comes
       within 0.55 cycles, no cycle is lost at any of the 32 healings and
       ``RED_BREAKS`` and ``RED_HEALS`` count exactly.
   * - CI time
     - Not met. ``.ci/run`` on a clean clone of the tree of commit 0ef1ee0,
       with an empty home folder, ended with 576 passed and 0 failed after
       92 minutes (5,495 s) of wall time on 8 cores, against the aim of half
       an hour and within the two-hour limit. ``make synth`` ran beside it
       for its first 8.4 minutes. Lint (37), elaboration (17), the tests
       (485, with the nine known failing runs as recorded), coverage (97.8 %
       of lines, 97.3 % of branches, 38 of 38 cover points), the 32 mutants
       and the four proofs passed. The bounded proof ``bdc_tx_gate_words``
       took 190 s of its 1,800 s limit, after it had reached the limit in
       the run before on the same RTL ("Formal proofs", Results). The long
       four-state tests number 26 (the DC measurements, which span the
       2^24 ns rate baseline, and the break, healing, break-order and pieces
       sweep tests), all of them started first, and on a machine with 2
       cores they alone would take about two and a half hours, past the
       two-hour limit. The Verilator top-level testbench was not profiled.
       Coverage is counted in the Verilator builds and runs of ``make test``
       and reported by the ``coverage`` step of ``make ci``, so it needs no
       second build or run.
   * - 480 MHz
     - Met by the estimate of ``make synth`` on the trees of commits
       af07d0e and 668ccea (66 ps to spare, "Synthesis", Results) and by the
       layout of every unit on the RTL of this release (``make pnr``,
       "Synthesis", Layout results).
       The block is built for 97 % of the period, because at the whole
       period its 32-bit sums come out as ripple chains and the estimate put
       one of them or another past the clock by up to 7 ps. The block is not
       laid out whole, so the paths between units are judged only through
       the half-cycle port budget of each unit's layout and through the
       estimate. The units alone (``make synth-units``) were last run on
       earlier trees, but for the ring's status unit and the reset
       synchronizers.
   * - Image copy after a swap
     - 1,024 lines take 2.14 µs alone and up to 4.3 µs beside the builder,
       against the plan's 2.1 µs (``make test``, ``image_short``).
   * - Line and branch coverage
     - Met: 97.8 % of line points and 97.2 % of branch points against 90 %
       each, in the ``.ci/run`` of the tree of commit e956bf3 (``make ci``,
       coverage step), without the three Verilator runs of the acyclic gate
       testbench, which failed to build in that run. The long top-level tests run under the four-state
       simulator only and are outside the measurement.
   * - Cover properties
     - Met: all 38 cover properties were hit by a passing run in that
       ``.ci/run``, with none listed as a known miss (``make ci``, coverage
       step). The count of cover properties in Verilator's coverage data
       was tried on a small example only.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Asynchronous FIFO
     - The reset handshake rejects a stale answer only within a clock ratio
       of 5 at ``STAGES`` = 2 and 3 at ``STAGES`` = 3 ("Common wrappers",
       Asynchronous FIFO). Every FIFO of the block lies inside it, but the
       wrapper itself does not refuse a ratio beyond it, and a probe at a
       ratio of 8.3 corrupted words after a second short reset. The
       ``common_async_fifo`` test draws two of its clock ratios from the
       seed, up to 9.3, so a seed other than those of ``make test`` can fall
       outside the limit. The handshake has no formal proof, and rests on
       its reasoning and on simulation.
   * - MAC
     - A transmit reset cuts the frame on the wire, as specified, and the gap
       is not kept after it. Up to 255 frames that find the receive FIFO full
       from start to end are held as a count, and beyond that they would be
       lost without trace, which an assertion reports. ``top_resets`` on seed 1
       cuts no frame with its transmit reset. The cut on the wire is checked
       by the MAC's own testbench and by ``top_rx_reset_phase``, whose PHY
       model accepts a spoiled frame only when it ends on the first edge
       after a transmit reset. An aborted frame counts in
       ``FRAMES_OUT`` and adds nothing to ``BYTES_OUT``, because the port
       statistics give no byte count for a frame cut short.
   * - Scheduler
     - A frame of a cycle before the step cycle that a forward step carries
       the new time past, or too close to, is not launched and flags its
       cycle besides the step cycle, as "Interface" (Ring settings and
       status) gives it. ``top_kept_forward`` makes such a step at the top
       level. The deadline of a frame kept through a step, and that of a
       frame of the step cycle built before it, is taken again in the new
       time when its old one is due, which the ``tag_tracker`` unit
       testbench checks for one backward step of 40 µs each and the formal
       proofs leave out (they tie ``step_keep`` low). A deadline taken again
       gives the record the new epoch, so a second keeping step can take it
       again once more, where "Interface" handles the frame at its deadline
       after a later step. It is then honoured late, never early. This was
       found by reading. The timeout of
       ``top_d16_step_last_slot`` (300 µs) is far longer than its steps, so
       that test would pass with the old deadline too. The ``sched_table``
       testbench checks the launches kept in the acyclic gate's queue after
       backward steps, and the builder's and the mux's choice of the frames
       to keep is checked at the top level and, for one forward and one
       backward step, in ``ring_tx``. A kept request that the
       builder has not yet taken when the ring is disabled soon after the
       step is flushed, but its launch stays in the acyclic gate's queue and
       holds the gate closed until its time, because the disable takes back
       only the requests counted since the step. This was found by reading.
   * - Transmit mux
     - A frame requested before a transmit reset is not launched, even when
       its launch falls well after the release, although its count is now
       converted again at its hand-off. "Interface" (Transmit reset) states
       this as the outcome, and the ``ring_tx`` unit test checks it, but with a
       ``RING_LEAD`` longer than the reset such a frame is lost where it could
       have been sent. The room output for forwarded pieces is checked by no
       unit test, only through the forwarder's use of it at the top level.
       The decision of a
       cyclic start one cycle ahead relies on the builder holding a launch
       until it is taken, which an assertion in the mux checks in
       simulation only.
   * - Time state across a step
     - Found by reading and not run. The DC engine converts a launch or
       arrival count without checking that the time map is valid, and every
       step leaves the maps invalid for up to 0.31 µs, so a time read or a
       write outside a measurement in that window can use an invalid map. A
       step that falls between a node's time read and its offset write
       outside a measurement leaves that node's offset in the old time. A
       step while a ring drains leaves the launch queue entry of a frame that
       the transmit mux drops as stale until the time reaches it, so after a
       step back the acyclic gate closes briefly near that instant for a
       launch that never comes. If a second step comes between the new
       deadline that a step takes for a frame and that frame's extension in
       broken mode, the extension is read in the epoch of the new deadline,
       so after a first forward step of 2^31 ns or more it can again read as
       far ahead.
       In the redundancy manager, a healing planned across a step takes the
       age of its port status reads, and the node arrivals they carry, partly
       in the old time, so it can write opening times off by the step. The
       overtake window stays in the old time, so after a step back of less
       than about 1 s a copy on S alone launched inside it again can be
       marked ``OVERTAKEN``. A switch point armed before a forward step
       fires at once after it, not at a boundary of the new grid, and a
       status read launched before a step back can count as launched after
       the isolation instant. The forwarder's mark of a length that fits no
       gap is not cleared by a table swap or a ``RING_GUARD`` write, and is
       also set when the other port was closed or settling through the
       wait, so such a length is then given up at every later break until
       the ring is disabled.
   * - Guard band checks
     - The proof of the guard band leaves out of the busy time every launch
       that the transmit mux drops as late, and proves that such a launch's
       time had come. That no word of it reaches the MAC is proved to a
       depth of 20 cycles only (``make formal``). The simulation checkers of
       the top testbench and of the ``tx_gate`` unit testbench still count
       every launch the mux takes, late drops included, so after a late drop
       their busy time can run past the mux's and flag a false failure.
       Steps and loads of the time are outside the proof, whose harness
       holds the epoch and lets the time advance by less than 8 ns a cycle,
       and so is a busy time of the checker 2^28 ns or more ahead, which an
       assumption cuts off and no assertion shows unreachable. Steps are
       checked in simulation only, and the three directed step cases of
       ``bdc_tx_gate_tb`` are weak: the frame of the case meant to end in
       the guard band is longer than its gap, so the guard band decides none
       of them, and a busy time put up to 2 µs early after a step would pass
       them. The DMA unit testbench checks that a frame is never rejected
       ``GATE_TIMEOUT`` before its wait, but sets no bound on how late the
       rejection comes, so a wait that a step lengthened would pass whenever
       a hold of the ring outlasts it.
   * - Receive buffer
     - The truncated and missing returns of a receive reset are told from
       those of a break by time alone ("Interface", Receive reset), so for
       ``RING_TIMEOUT_NORMAL`` plus 4.096 µs after the port is ready again a
       break shows on that port only by link, wrong-port or short-hop
       events. The truncated return of a copy cut by a transmit reset is
       told apart in the same way ("Interface", Transmit reset), so until
       about ``RING_TIMEOUT_NORMAL`` plus 4.2 µs after the release no
       truncated return on either port is a break event. No top-level test
       checks the bands of that window. Every time step invalidates the receive
       time maps, which the receive window takes as the port not being
       ready, so every step also opens the receive window of each port. This
       was found by reading and has not been run. The
       tracker extends the deadline of a frame whose copy is missing on a
       port in its receive window whenever ``DETECT`` is set, although the ring does
       not enter broken mode, so the frame retires ``LOST`` one
       ``RING_TIMEOUT_BROKEN`` after its launch and its cycle completes that
       much later.
   * - Forwarder
     - A piece is cut against the room 40 bytes short and is not cut again
       when the gate refuses it. If the room shrank in between, the same
       piece waits for the next gap that holds it. Each piece taken makes
       the return processor report a copy seen to the redundancy manager,
       so a frame in pieces is reported once per piece.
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
       top-level test returns a reversed ring to P. A second break is
       joined only when its port is seen without link by a read launched
       once the nodes between the breaks are isolated, 2^21 ns after the
       second break was seen, and while the other break has no link. The
       manager cannot know the instant of the second break, so a repair
       between the true isolation and that read is never joined, and the
       ring stays broken until it is enabled again. The joins are
       tested in the ``redundancy`` unit testbench only. After a join of the
       break nearer P, the nodes that the P copies now reach keep the delay
       of their path through S, because the DC engine's ``PATH_POSITION``
       rewrites only the nodes past the position. Frames that were between
       the two breaks when the second one came are turned back at both
       ends, and the protocol does not say when they are dropped, so they
       may keep those nodes from becoming isolated. A DC engine frame sent
       on one port in broken mode that comes back on that port with a hop
       count below N is caught and forwarded like a cyclic one, as
       "Architecture", Receive path, allows, which takes time on the other
       port and delays the engine's return. A copy of a frame built in
       broken mode never counts as a break by its port or hop count, so a
       port that did not open at a healing is seen by the frames built after
       the switch and by the port status reads, a few µs later than by the
       first frame of the cycle. The opening times are taken only from time
       reads launched at most 560 µs before t0, so a ring whose four fast
       cycles, round trip and lead time exceed that is never healed, and each
       attempt asks the DC engine for its HOLD writes again. Before a
       healing the port status reads go out in every system frame while the
       ring is broken with a position, whether the nodes answer or not. A
       healing given up because its HOLD writes failed is not tried again
       until a new break, a write of ``HEAL`` from clear to set or an enable,
       and a return given up the same way waits for the next ``RETURN``. The
       HOLD failures and the unanswered reads are tested in the
       ``redundancy`` unit testbench only. The port left out of a healed
       mode settles until a time given in system time, so a step of the time
       in those few tens of µs shortens or lengthens it by the step. The
       arbiter reads the mark through a register and tells the source ready a
       cycle before the commit, so a mark set in the cycle before a commit or
       in the commit cycle does not stop it. The ``acyclic`` testbench sets the
       mark two cycles before its frames and checks only that the mark had
       been set for a cycle at a commit.
   * - Frame builder
     - A frame dropped because it is late or of an old epoch still takes the
       image lines already requested for it, so a stalled image memory holds
       the frames behind it as well. ``ring_tx`` checks that frames held for
       a blocked port are dropped at their deadlines and that the frames
       after the block launch on time. It sends requests and launches of an
       old epoch through the builder and both transmit muxes in two time
       steps only (``top_step`` steps the time under traffic at the top
       level). A frame
       whose launch time lies within 256 ns after a step may already be with
       its MAC and then leaves at its launch count of the old time, as
       "Interface", Ring settings and status, states. The builder is still one module of about 1,460 lines, past
       the house limit of about 600 lines of logic, and has not been split
       along its stages.
   * - Return processor
     - A cyclic copy is read from its buffer twice,
       once to check it and once to write it. Catching, the hand-off and the
       block area check are unit-tested only in part (one caught copy, no
       block layout). A caught copy that finds the forwarder busy is put back
       at its head, and only its own queue waits ("Interface", Limits of
       redundancy). That runs in the unit testbench only, because
       ``top_break_pieces`` and ``top_c5`` on seed 1 catch 4 and 21 copies
       over both rings and never find the forwarder busy.
       The image writer's rule that an op request offered to the input back
       bank stays unchanged until taken is tested in the unit testbench
       only. ``top_d12_piece_skew`` drives the case in which the design's
       assertion on that rule was reported: a slot of 468 bytes caught in
       two pieces whose second returns with a bad FCS, ``RING_GAP`` 3,220 ns,
       partial copies reaching the pins 9 ns apart, and four reads of the
       input image kept outstanding from the break on, through the burst of
       merges, swaps and copies that follows the caught frame's deadline.
       It passes on seed 1 under the four-state simulator with the mended
       writer and also on a copy of the design with the mend taken out, so
       it does not reproduce the assertion. The pins show neither the
       bank's ready nor the writer's request.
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
       at the top level. After a rate change a map still starts from a count
       before the change for up to 72 counts, so a conversion made then is
       off by up to 72 times the change of the period (0.58 ns for a change
       from −500 ppm to +500 ppm, 0.40 ns measured by ``timebase_map``), and
       a launch handed to its MAC then can leave that much further than 4 ns
       from its time. A count from before a rate change converted after it is
       off by the change of the period for every count between the two, so an
       ingress or egress timestamp taken across a large rate change carries
       that error. A cyclic frame's launch count is converted again at its
       hand-off, from a conversion about 20 ns older, so a rate change in the
       last 280 ns before a launch is not followed and moves the launch by up
       to 0.28 ns for a change from −500 ppm to +500 ppm. This residual was
       worked out by reading, and no test makes a rate change that close to a
       launch. The time datagrams of a system frame still hold the egress
       time of the count converted at its request, so a rate change between
       the request and the launch leaves that time off by the change of the
       period for every count in between (about 4 ns for 500 ppm 8 µs
       before the launch), while the frame itself leaves on time. This was
       found by reading, and no test checks those datagrams across a rate
       change.
   * - Tag tracker
     - A non-cyclic frame takes the mode the tracker sees when it takes the
       frame's release from the gate's queue, a few cycles after the gate's
       commit, so a mode change in between gives the frame the new mode's
       ``BROKEN`` and deadline while its copies follow the old one.
       A copy of a tag's holder that is released by its receive buffer after
       16 further allocations of the tag writes a mark of the generation of
       the present holder, which counts for it ("Tag tracker", Arrivals).
       A report of an earlier holder's copy that comes after the present
       holder's own copy of the same copy bit replaces that copy's mark, so
       the present frame can retire lost at its deadline while its copy is
       stored. Both were found by reading and are not tested.
       The exactly-once proof is bounded at depth 24 (``make formal``).
       A proof by k-induction at depth 12 failed its induction step on the
       retirement property, so no unbounded proof exists. On the shared
       machine, loaded about eight times over its cores, the bounded run
       took 2,134 s, past the 30-minute limit of ``make formal`` (Formal
       proofs, Results), so ``make ci`` on such a machine fails it. In the last
       ``.ci/run`` it passed in 556 s, and on the split tracker, run beside
       other jobs, it passed in 1,870 s. And
       "every tag eventually retires" rests on the testbench's overdue bound.
       A non-cyclic tag that is never released and never reported keeps its
       tag, because no reclaim at a deadline is built. The unit that holds
       such a tag can still release it after any deadline the tracker could
       set (a DMA frame may wait at a disabled ring's gate without limit when
       ``DMA_GATE_TIMEOUT`` is zero), and the frame would then go out on a
       retired generation while its descriptor waits for a retirement that
       never comes. A reclaim needs that unit to drop a reclaimed tag. The
       arbiter gives the tag of a withdrawn DMA frame back as a release with
       no copy, which retires it. The unit testbench drives no ``detect``.
       Its reports cover a frame only in two directed phases, and never with
       hop count N or for a forwarded frame's piece. Deadlines are kept in
       steady time with the offsets of the last four epochs ("Tag tracker",
       Deadlines), so a frame whose extension is set after four or more
       further steps is shifted by the offset of the current epoch and that
       deadline can be early. This follows from the design and is not tested.
       Its readies now come from registers, each grant decided a cycle
       ahead on the rule that a sender holds its offer until it is taken,
       so every lookup, report, release and start is taken at least a cycle
       after it is offered, and a new lookup waits for a cycle in which no
       tag is owned. The loss of throughput this costs was not measured
       beyond the tests passing. A release is checked for room in the
       deadline queue against ``broken`` a cycle before it is taken, while
       its record takes ``broken`` at the take and its write waits for room.
   * - Servo
     - The testbench's plant takes the path delay as exact, and ``locked``
       is checked only after updates.
   * - DC engine
     - A measurement that fails while its calculation runs leaves the
       calculation running, and a new measurement started then rewrites
       ``log2_baseline_q`` under it. Should that write fall on the edge into
       the scaling step, the registered baseline error would be one cycle
       old and the calculation unit's assertion would fire, although the
       result of that calculation is discarded. An ``ABORT`` or broken mode
       during the calculation fails the measurement at once while the
       calculation goes on writing the node table, which trips the assertion
       that the table is written only in the calculation and, in a healing,
       can race the fallback's walk of the table. A step waits for the
       calculation to end before it fails the measurement. This was found by
       reading and is not tested. The tag allocator takes every output from a register, so an
       allocation takes three cycles longer than before, which is within the
       builder's rule but was not measured against short lead times. A
       requester that drops its valid in the cycle before its grant, as the
       gate's tag request does when the DMA withdraws a frame, loses its
       grant safely but fires the allocator's assertion that a request is
       never withdrawn. This was found by reading, and no test hits it.
       An engine frame withdrawn from the gate when the ring
       stops keeps its tag, because a non-cyclic tag takes its deadline only
       when the gate releases the frame. The ring therefore stays draining,
       cannot be enabled again and takes no ``START`` until the gate releases
       a withdrawn engine frame as it releases a sent one, so at the top
       level the stall ends only with that change. The release pass
       after four failed fallback tries is sent up to four times, so nodes
       that miss all four stay held until the next ``START`` or healing.
       A break position that moves after the near side's fallback of a
       healing broken again has ended is not followed by a second fallback.
       When the first position was too far from P, that fallback could not
       read the nodes past the true break, and the nodes of the true near
       side are then released with their OFFSET kept.
       Matching returns by the tag's generation has no test with a late
       return of an earlier holder of the tag. The
       refusal of ``START`` while ``BUSY`` is set is tested only through the
       engine's own ``BUSY``, not through the register block. No test resets
       the core during a healing (design review V13). The unit testbench's
       nodes do not steer their rate, so their system time is checked at the
       instant of the time read only. The ring and port fields of the
       engine's ``ERR_DC_FAILED`` record come from a register of the input
       ``ring``. The unit testbench ties ``ring`` to 0, and
       ``top_d11_dc_failed_tag`` checks the records of ring 0 only, so the
       fields of a record of ring 1 have no test.
   * - Scheduler
     - The gap merge takes
       eight cycles for each frame of a slow cycle, so a large table at a
       large slow multiple swaps some slow cycles after its commit. A frame
       whose lead point lies within about 20 ns after slot 0's at a swap is
       requested that much later. An acyclic frame released on a disabled
       ring can still overlap the first launch of the next run when
       ``RING_START`` is moved earlier after its release, and on a disabled
       ring whose ``RING_START`` has passed a frame longer than ``RING_LEAD``
       less ``RING_GUARD`` waits at the gate. After a step, the slots of the
       step cycle not yet requested are requested at once and dropped by the
       builder, through a request queue of four, so a step cycle with many
       slots left holds the first requests of the new time until the builder
       has dropped all but four of them, and the acyclic gate stays closed
       that long. ``sched_table`` checks the requests of the step cycle
       against its model, but the time the builder takes to drop them is
       measured by no test. No test measures either the 250 ns within which
       the new boundary is found after the last frame of the step cycle has
       been handed to the builder ("Interface", Ring settings and status).
       The search takes 97 cycles (202 ns) of that time, and the cycles
       from the hand-over to the start of the search are known from the RTL
       only.
       In two runs of an earlier form of
       ``top_d15_return_bound`` on a reversed six-node ring with segments of
       1.5 to 1.9 µs, the shadow was found free after a commit only about
       14 µs past the boundary that ends the first cycle of the new table
       (55 µs and 86 µs after the swap, with fast cycles of 31.25 µs and
       62.5 µs, as read by polling ``RING_TABLE_STATUS``), while the last frame of the old
       table was launched 1.25 µs before that first cycle and its return on
       these rings takes about 13 µs. "Interface" (Table
       commit) frees the shadow once no frame built from it is in flight.
       Which of the block's frames held it was not traced.
       ``bdc_sched``
       (about 920 lines) and ``bdc_sched_table`` (about 1,000 lines) are
       still past the house limit of about 600 lines of logic. Only the
       boundary search, the request stage and the next-launch export have
       been moved into modules of their own.
   * - Mutants
     - Two survivors are waived with their reasons (rows 7 and 21). eqy did
       not finish on either at a reduced size (8 tags). Row 21 rests on the
       report turn's bound, which ``make formal`` proves by induction, and on
       the index arithmetic of the pick. Row 7 rests on reading alone.
       Row 20 left the table because its line is gone (the tracker's update
       condition became the last branch after the piece rules). The
       replacement drawn for the tag tracker, row 35 (the report turn
       updated when no report is taken instead of when one is), breaks the
       bound within which a waiting changer is taken ("Tag tracker", Record
       pipeline). The tracker asserts that bound and its testbench checks it
       at the ports, and ``tag_tracker`` kills the row under the four-state
       simulator.
   * - Launch checker
     - The clock offset between simulation and system time is chosen within
       its snapshot window, which takes up part of a constant launch error:
       the deliberate test bug that launches every frame 8 ns late was
       caught by ``top_launch`` with a reported error of 4.925 ns against
       the limit of 4.1 ns (Verification plan, Checker bugs).
   * - DC tests at the top level
     - Every measurement spans the rate baseline of 2^24 ns, about 17 ms of
       simulated time, and under Verilator the top level simulates about
       14 µs a second of processor time, so ``top_dc_delay``, ``top_dc_sync``,
       ``top_dc_servo``, ``top_dc_c3`` and ``top_dc_heal`` take 25 minutes to
       an hour each, well past the CI aim. The
       delay test keeps node rates 1.5 ppm apart (design review S7).
       ``top_dc_heal`` heals an eight-node ring to normal mode only, and the
       retries, the core reset, reversed mode and a break while reversed are
       left to the healing tests of "Verification plan". The node offsets are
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
       the error log is not compared. The hand-off of a caught frame to
       forwarding is not seen at the pins. The scoreboard bounds it by the
       catch and by the end of every cyclic frame caught before it (its last
       piece sent, or its retirement), leaves caught DC engine and DMA frames
       out of that order, and does not check that a hand-off comes no later
       than that bound. The 256-node rings use short cables and
       quick nodes (a loop of about 110 µs), so no break test comes near the
       500 µs copy skew, and healing is exercised only on rings of up to eight
       nodes, because the DC measurement it needs spans at least 2^24 ns.
       ``top_r10`` outside the break cost bound checks only that no flagged
       frame is passed as good. No test was run against a deliberately wrong
       expectation yet. The line that ``bdc_tb_cover`` prints at every entry
       into broken mode gave the event kinds as 0000000 in
       ``top_break_first`` and ``top_break_sources``, although the points
       that sample the same kinds were hit (``break_link_down_alone`` and
       the three points of ``top_break_sources``), so the printed kinds
       cannot be relied on under the four-state simulator. Under Verilator
       ``top_break_sources`` prints the kinds of each entry. ``red_stop``
       disables the rings 1.5 µs before the next cycle's build time and
       expects every frame of the last cycle to have been requested by then.
       A slot launched 1 µs before a boundary is requested 0.5 µs after
       the disable write is queued, and in a trial run of
       ``top_break_sources`` with such a slot the test saw no copy of the
       last cycle's frame and expected ``NOT_LAUNCHED``, while its status
       word read ``RETURNED_S`` with hop count N. ``top_break_sources``
       therefore launches its last slot 3 µs before the boundary. The case
       was not traced further.
   * - Step, reset and healing tests at the top level
     - The grid tests read each ring's status words four times a cycle, so
       cycles that complete together after a late return are judged by the
       last of them only. The closure of the acyclic gate at a step is not
       measured. Steps are commanded by software only, no servo
       step is forced. No test yet makes a frame late and the next one on
       time, because no build time is specified from which a table could do
       so. There is no top-level test of a received frame meeting a full MAC
       receive FIFO, or of a caught DMA frame, so a forwarded DMA frame is
       never compared with its caught copy. Forwarded DC engine frames are
       compared field by field with their caught copies in
       ``top_break_reversed`` only. ``top_break_reversed`` (a healing to
       reversed mode and a break while reversed) and
       ``top_heal_reset_start`` (a fresh ``START`` and a healing after a core
       reset in a healing) need two DC measurements of 2^24 ns each and
       run under the four-state simulator only. ``top_break_sources``
       takes a node that adds nothing to the WKC of a complete copy as no
       break event, because "Architecture" (Detection) names only the
       shortfall of a partial copy.
   * - Macro placement
     - The placement script of the units with register file macros holds
       three measures against the router's faults at the pin edges, each
       set in ``syn/config.mk`` for the one unit whose layout needed it and
       tried on no other: an M5 obstruction over the pin edges (frame
       builder), a V4 obstruction from outside the pin edge to the supply
       rails (return processor) and a shift of a macro by M5 tracks until no
       line of the M4 cross pattern falls inside its pins (tag tracker). All
       three answer the same fault, a via set where the macro's pins lie
       close to its M4 supply rails, and one measure for every such unit has
       not been sought. The script also finds the first M4 signal pin of a
       master twice, once for its centre and once for its extent.
   * - Layout checks
     - The checker of a layout's reports does not find a timing exception
       added to ``syn/bdc_layout.sdc`` (a false path into a register passed,
       with its hold slack moved from 48.3 to 76.4 ps), nor a missing clock
       uncertainty, since the requirements give it no figure. Only a reading
       of the constraints finds these. The minimum output delay of the
       domain resets of the reset synchronizers (−0.05 of the period, as for
       the GMII counts) costs about 450 ps of hold buffers on each GMII reset
       output, while the units that take these resets assume a minimum of 0.
       In the register unit the first hold repair after the clock tree
       stopped at its cap of 9,754 buffers and the second added 7,211, so its
       hold is met by the second repair alone.
   * - Layout
     - The block is laid out unit by unit, never whole, so the wires between
       units, the top-level clock tree and the skew between the trees of two
       units are not measured. On the RTL of this release every one of the
       26 units passes ``make pnr``, each with a mode for each corner
       ("Synthesis", Layout results). On earlier trees, hold at the fast
       corner with the 50 ps uncertainty took about a third of the MAC's and
       the time base's cell area in hold buffers. A few gates of
       ``bdc_ring`` that join inputs of the status unit to its outputs, such
       as the offer of the input swap and ``draining``, are in no unit and
       are timed only by ``make synth``.
   * - Equivalence
     - The routed netlists are proved in the checker's mode ``replace`` with
       ``control_rule: off``: registers are matched freely, and glitches on
       clocks and resets and the clock crossings are not checked by the proof.
       Within that mode the routed netlist of every unit of the release
       layouts is proved equal to its RTL (``make equivalence``).
   * - Gate level
     - The block netlist of commit e956bf3 ran ``top_smoke`` (every control
       output known after reset from unknown state) and ``top_launch``
       (frames on both rings at once), and an earlier netlist ran
       ``top_loop`` and ``top_loop1``. The runs have no timing, leave out the
       top testbench's cover points and run without the tag and guard band
       checkers, which bind to RTL modules that the flat netlist lacks.
       ``top_tx``, with a 256-node ring, has no gate-level result.
   * - Node models
     - A frame goes round the ring model only once received whole, so on a
       ring whose loop time is shorter than the frame the return starts late.
       The isolation timer of a node runs in true time, not in the node's
       own clock, which moves its end by at most 210 ns. The model opens a
       port of an isolated node only at the instant that port gains link, so
       a port that regained link before its node became isolated stays
       closed until it is opened. "Fieldbus protocol" (Closed ports and
       timed opening) does not say which of the two is meant.
       A node within about 1 ppm of the main device does not average out its
       timestamp error (design review S7).
   * - Specification
     - The rules of "Interface" (Ring settings and status) for frames of a
       cycle before the step cycle are checked only in part. The
       ``sched_table`` testbench checks the record of each step, whether it
       keeps these frames, and that every launch it keeps lies before the new
       boundary. No test checks the band
       of launch times from 256 ns to 566 ns after the step, which rests on
       the 0.31 µs that the transmit time map takes to become valid
       (``top_kept_forward`` places one kept launch 400 ns after the step,
       where either outcome passes), which of the two error codes a kept
       frame that is not launched logs (the top-level tests accept either,
       one frame for each tag), or its launch deadline. At the top level,
       ``top_kept_forward`` steps forward past a kept frame's offset and to
       1 µs short of it, ``top_kept_second_step`` steps twice before a kept
       frame reaches its MAC, and ``top_kept_back_120`` steps back by 120 µs
       over a kept frame, which keeps nothing. A kept frame launched shortly
       before the first boundary after the step can still be on the wire
       when the first frame of the new grid is due, and what the transmit
       mux then does with that frame has not been worked through. A kept
       frame that loses a copy waits for its new deadline behind every
       deadline queued before it, so it can be declared lost later than its
       own timeout. The scheduler decides whether a step keeps these
       frames three cycles after it and sets ``step_keep`` until then, so a
       frame whose first launch deadline falls due in those cycles is given
       a new deadline even when the step keeps nothing.
   * - Specification
     - The frames of the cycle in progress that clearing ``ENABLE`` leaves
       unlaunched ("Interface", Ring settings and status) are checked in the
       ``sched_table`` and ``ring_tx`` unit testbenches and, through the
       tracker and the return processor, by ``top_disable_mid_cycle``,
       ``top_reenable`` and ``top_dma_reenable``. Every top-level scoreboard
       takes the instant of the write as lying between its address handshake
       and its response, which the specification does not name, and accepts
       either outcome within 10 ns of that window, so a frame whose build
       time falls in the window itself is never judged. No test places a
       build time within 10 ns of the write, so the window is not measured,
       and no test clears ``ENABLE`` in a slow cycle with a slow slot still
       to come or in broken mode.
       The sync and latch gaps noted in "Sync and latch" are not yet carried
       into "Interface". The register header check (``make lint``) covers the
       group tables, causes and error codes, not the statistics, slot,
       descriptor and DC node windows or the DMA and status word layouts.

Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. Findings R1 to R11 come
from that review. Cases C1 to C6 were found by working further cases through
the corrected plan, and findings S1 to S7 while the specification was written.
Findings V1 to V17 come from the same kind of review of the changed
specification, and findings P1 to P5 from a review of forwarding in pieces. The fixes of all these findings are part of "Architecture",
"Fieldbus protocol" or "Interface", and where a later row changes the fix of
an earlier one, the later row holds. The last column names the test or run
that covers the finding, all of them run by ``make test`` unless another
target is named. A finding whose unit is not built yet is not covered, and
the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 38 14

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - Delays are computed from node clocks that run up to 100 ppm off. On a
       256-node ring L_1 spans 130 to 280 µs, so two neighbours 200 ppm apart
       bias a segment by 13 to 28 ns, and averaging keeps the bias.
     - high
     - Each node's rate is estimated from its port 0 latches of the first and
       last rounds against the P egress times over at least 10 ms, a power of
       two nanoseconds long, and every L_j is scaled before differences are
       taken.
     - ``dc_exact``, ``dc_precise`` and ``dc_long`` (the DC engine alone, nodes
       over ±100 ppm, every delay against a model with the exact ratio of the
       two baselines and against the true delay); ``top_dc_delay`` at the top
       level (256 nodes over ±100 ppm, 1.627 ns at worst, Verilator)
   * - R2
     - A table commit swaps at the boundary, after the new slow cycle's first
       frames were already built from the old bank. The pacer then resumes in
       the new bank at a stale index, sending a slot twice or skipping it, and
       returns are checked against the wrong bank.
     - high
     - The swap happens at the first build request of the new slow cycle, the
       pacer restarts at the new bank's first slots, and each tag records the
       bank its frame was built from.
     - ``sched_table`` (swap at slot 0 of a slow boundary, restart on the new
       bank, bank of every build request); ``top_table`` (a commit at the
       31.25 µs fast cycle with fast and slow slots, frames of the old bank
       launched and returned after the swap, each checked against its bank,
       and a commit rejected with ``ORDER``)
   * - R3
     - With a break next to one end of a long ring the two copies of a frame
       return far apart, and 8 KiB receive buffers overflow in every cycle
       while broken.
     - high
     - Superseded by C4.
     - ``rx_buffer`` (64 KiB buffer and full-buffer drop); ``top_rx_full`` is known failing
   * - R4
     - Tags allocated in order are blocked by one unretired tag, so a break
       leaves hundreds of frames unlaunched. One timeout for both modes holds
       a normal cycle open for a broken-mode flight after a single bad FCS.
     - high
     - Free-list allocation with a 4-bit generation, 16 tags kept for
       non-cyclic frames, a per-ring deadline FIFO checked at its head, and
       separate normal and broken timeouts.
     - ``tag_tracker`` (free list, reserved tags, deadline queue); ``top_r4`` is known failing on an unbuilt register
   * - R5
     - With a break in the first or last segment every frame still expects a
       copy on the dead port, retires at its deadline as lost with its good
       data zeroed, and the position never arrives.
     - high
     - Expected copies follow link state and mode at launch, a copy with hop
       count N completes the frame, and without a P copy the position is N
       minus the S copy's hop count. A port of the main device without link
       gives 0 or N at once.
     - ``redundancy`` (position from the P copy, N minus the S copy's hop
       count without one, and from the block's own port); ``top_cyclic`` and
       ``top_random`` (every S copy reported not sent in normal mode);
       ``top_break_last``; ``top_break_first`` (position after 0.02 cycles on
       the 256-node ring), which passes under both simulators on seed 1
   * - R6
     - After a 4 µs step, samples from frames launched before it still show
       4 µs and step the time back.
     - high
     - Each tag records the step epoch, older samples are discarded, and the
       median history and integrator restart after a step.
     - ``servo_step`` (one step, samples of the old epoch discarded);
       ``top_dc_servo`` at the top level (every node 40 µs ahead with 2.9
       system frames in flight gives one step, Verilator)
   * - R7
     - The copy engine after an input swap overwrites lines that the return
       processor has already written for the next cycle, and a short cycle can
       swap again mid-copy.
     - high
     - Any access to a line not yet copied has that line copied first, and
       the next swap waits for the copy to finish.
     - ``image_random`` and ``image_short`` (line copied before access, swap held for the copy); ``top_r7``
   * - R8
     - On a short ring the first slot returns before the second launches, so
       the cycle counts as complete and swaps after one frame.
     - medium
     - A cycle completes only when the pacer has passed its last slot and all
       its frames have retired.
     - ``tag_tracker`` (completion needs the closed event); ``top_r8``
   * - R9
     - An acyclic frame longer than every gap of the schedule never leaves the
       gate, has no tag or deadline, and eight of them stop the DMA of both
       rings without an error.
     - medium
     - The scheduler computes each port's largest gap at commit, the DMA
       rejects frames that cannot fit, a gate-wait timeout fails a frame, and
       one ring holds at most six acyclic slots.
     - ``dma_errors`` (``TOO_LONG`` against a random gap and guard, gate
       timeouts on a ring whose gate closes, six slots per ring checked in
       every DMA test); ``top_dma_guard`` (a frame one byte too long for the
       ``RING_GAP`` of the commit is rejected, exact fits are sent) and
       ``top_dma_errors`` (the longest frame, a gate-wait timeout)
   * - R10
     - Frames caught by a break must leave S through the acyclic gate while S
       also carries every dual launch. At high load they miss their deadlines
       and several cycles are lost.
     - high
     - Forwarded frames take the idle time of S ahead of other acyclic frames.
       The specification states the bound on ring length and cyclic load
       within which a break costs only its own cycle, and a caught frame that
       cannot be forwarded in time is lost and flagged.
     - ``top_r10`` (60 % cyclic load, a break within the bound and one
       outside it), passes under both simulators on seed 1
   * - R11
     - One synchronizer observation of a GMII count adds a full core cycle to
       every timestamp, which breaks the one-period timestamp budget and
       enters the delay measurement and the servo.
     - medium
     - Each time map takes the earliest estimate over a window of count
       transitions, which the 480/125 MHz beat places 1/12 ns apart.
     - ``timebase_map`` (map error 50.2 ps at worst); ``top_launch`` (every launch within 3.825 ns)
   * - C1
     - A frame launched on P before a break is detected returns partial and is
       forwarded out of S after S has sent the same slot for two later
       cycles. Drives past the break apply cycle 4, then cycle 2, then cycle 5,
       while hop counts, WKCs and inputs all look right.
     - high
     - The fieldbus header carries the low 16 bits of the fast cycle number. A
       node skips the writes of a cyclic frame older than the last it applied
       (serial comparison modulo 2^16), but still inserts its inputs and adds
       to the WKCs.
     - ``models`` (node output-cycle rule); ``top_c1`` (14 frames forwarded
       and flagged ``OVERTAKEN``, 22 output sets skipped by nodes past the
       break, every status word and input against the reference), passes
       under both simulators on seed 1
   * - C2
     - Output banks swap at the swap point while a core is part-way through a
       group of setpoint writes, so one cycle's frames carry new values for
       some axes and old ones for others. Input banks swap while a core is
       part-way through reading them.
     - high
     - Outputs swap only after a software commit, otherwise the builder reuses
       the front bank. Every swap waits for the bursts accepted on its image.
       An input swap counter, readable through the image port, lets software
       detect a swap between two reads.
     - ``image_directed`` and ``image_short``; ``top_c2``
   * - C3
     - A 256-node ring breaks after node 250. Node 256 receives the reference
       time through S a few microseconds later but still adds its delay for
       the path from P, an error above 100 µs against a 20 ns limit. The same
       happens at healing.
     - high
     - The copy that reaches the nodes whose path changed carries the
       reference time as NOP until their new delays are written and
       confirmed, and those nodes keep their last rate. At healing the same is
       done per node with the HOLD bit. The main device's servo holds too when
       the reference node's path changed.
     - ``top_dc_c3`` (a break in segment 5, passes under Verilator) and
       ``top_dc_heal`` (its healing to normal mode, passes under Verilator);
       healing in the DC engine's own testbench
       (``dc_heal``, ``dc_heal_reversed``: HOLD in exactly the nodes whose
       path changes, DELAY with HOLD clear after the healing measurement)
   * - C4
     - With a 280 µs ring at 60% load broken after node 1, the early copies of
       later cycles wait about 280 µs for their partners, some 21 KB, and
       16 KiB buffers drop copies in every cycle until the cable is repaired.
     - high
     - Receive buffers of 64 KiB per port, 524 µs of full-rate returns, which
       covers the 500 µs flight budget. A ring is supported when its longest
       copy flight is at most 500 µs. Past that a copy is dropped, logged and
       its frame flagged.
     - ``rx_buffer``; ``top_c4`` is known failing on an unbuilt register
   * - C5
     - A forwarded frame returns on S behind copies of later cycles. The
       later copy waits at the head of the buffer for the forwarded frame's
       cycle to complete, and the forwarded frame behind it expires although
       it returned intact.
     - high
     - Each receive buffer keeps a second queue for frames with the F flag,
       which the return processor serves while the main queue's head waits.
     - ``rx_buffer`` and ``return_proc`` (forwarded queue served past a waiting head); ``make model-counterexamples`` (second queue switched off); ``top_c5``, passes under both simulators (seed 1)
   * - C6
     - At healing of a break after node 1, node 1 opens 100 µs before node 2.
       In between, frames from P enter node 2 through its closed port while it
       still turns back the copies from S, and both streams must leave its
       port 1 at 120% of line rate, damaging about three cycles.
     - high
     - Fixed in the protocol and the healing rule. Each copy is processed in
       its own launch direction, and at healing the ring launches from the
       one port for which every node sees its new frames arrive after its
       old ones: P (normal mode) or S (reversed mode). Opening times are
       computed so that no frame straddles them.
     - ``models`` (processing by copy bit); ``make model-counterexamples``
       (healing order switched off); ``redundancy`` (direction rule, opening
       times against the boundary where the mode changes). At the top level
       not covered: ``top_c6`` is known failing before its healing starts,
       and ``top_break_sweep`` has not run to its end
   * - S1
     - 64 frames a cycle over 16 cycles take all 1,024 tags and leave none for
       the 16 reserved ones.
     - low
     - The budget is 63 frames a cycle over 16 cycles. 64 frames need a cycle
       of at least 43 µs, where the receive buffers limit the flight first.
     - not yet covered
   * - S2
     - A frame caught by a break next to S returns partial after nearly the
       longest broken-mode flight (435 µs on a 256-node ring), past its
       normal-mode deadline (296 µs), so it is lost before it can be
       forwarded.
     - high
     - A normal-mode deadline that falls due while the ring is broken is
       extended once to the launch time plus the broken timeout.
     - built in the tracker; exercised by ``top_r10``, which passes under both simulators on seed 1, and ``top_break_middle``, known failing on frames that no gap can take; the tracker's own testbench drives no ``DETECT``
   * - S3
     - The S copy never passes the reference node unless the break is in the
       first segment, so the nodes past the break get no time in broken mode,
       and 0.1 ppm/s of wander takes them past 20 ns within a second.
     - high
     - Once their new delays are written, the S copy carries the reference
       time with address 0xFFFF and the main device's time.
     - built; ``top_dc_c3`` passes under Verilator
   * - S4
     - Positions count along each copy's path, so in broken mode a
       position-addressed datagram reaches a different node in each copy and
       the two answers are ORed together.
     - medium
     - A position-addressed datagram with a nonzero WKC in both copies flags
       its frame as a structure fault. Cyclic and DC traffic use configured and
       logical addresses.
     - not yet covered: merging is built, but no test sends a position-addressed datagram in broken mode
   * - S5
     - A receiver reset of P counted as a link loss puts an intact ring into
       broken mode, and frames launched on S alone pass every node without
       being processed.
     - medium
     - Events caused by the block's own resets are not break events.
     - not yet covered: the redundancy manager is built, but no test resets a receiver of an intact ring
   * - S6
     - On a 280 µs ring at 60% cyclic load, a break near S catches about
       450 µs of frames. Their backlog takes 320 µs to clear through the idle
       time of S, which puts the last of them about 790 µs into flight against
       a 500 µs budget, so the break costs several cycles.
     - medium
     - None in the design, because S has too little idle time. The bound on
       ring length and load is stated, and a ring outside it loses the extra
       cycles flagged, never as good data.
     - not yet covered, a limit of the design
   * - S7
     - Two neighbouring node oscillators within about 0.8 ppm of each other
       keep nearly the same quantization phase in all 16 latch rounds, so
       averaging does not remove up to 4 ns per timestamp.
     - medium
     - None yet. The limit is stated with the timestamp budget.
     - not covered: ``top_dc_delay`` keeps every node at least 1.5 ppm from
       the main device and from its neighbours, inside the stated limit
   * - V1
     - While the ring is broken in segment 0, the repaired cable gives P link
       again, and broken mode at once launches every frame on P as well. Node 1
       accepts these P copies through its closed port 0, so they share every
       node's path from port 0 to port 1 with the S copies turned back at node 1.
       On the example ring with 200-byte frames at 7.2, 10.0 and 12.7 µs, both
       copies of the 10.0 µs frame are discarded in every cycle until healing, and
       a break in segment N does the same through S.
     - high
     - The main device keeps an open state for P and S as a node does for its
       ports. A port that regains link while the ring is broken stays closed,
       sends nothing and expects nothing until the healing opens it at t0, or
       until the ring is enabled again, and ``RED_STATUS`` shows it as
       ``P_CLOSED`` or ``S_CLOSED``. In the failing case no P copy enters
       node 1, so the S copies turned back there have its path from port 0 to
       port 1 to themselves. "Architecture", Detection, and "Interface",
       Redundancy.
     - ``redundancy`` (a port that regains link while broken stays closed and
       opens at the healing or when the ring is enabled)
   * - V2
     - A single bad FCS on an intact ring is a break event (as is
       ``FORCE_BROKEN``), so both copies then pass every node, the P copy returns on
       S with hop count N, and the position is taken as N. With no delays to
       rewrite for k = N, the S copy carries REF_TIME with address 0xFFFF, and
       every node takes that time with its P-path DELAY at an SFD that the frame
       reached from S. On the example ring
       node 256 takes samples 280.5 µs wrong and node 1 153 µs wrong in every
       cycle until the ring heals.
     - high
     - A copy of a frame sent in broken mode that returns on the other port
       with F clear and hop count N shows a closed ring. Only a copy that
       returns on its own port gives a position, so this one gives none, the
       S copy keeps both time datagrams as NOP, ``CLOSED`` is set, and unless
       ``FORCE_BROKEN`` is set the ring returns to normal mode at the next
       fast-cycle boundary. In the failing case every node takes the time only
       from the P copy, with its own delay. Meanwhile the S copy completes the
       system frame first, so the servo takes no sample and holds its rate,
       and with ``FORCE_BROKEN`` set on an intact ring it holds for as long as
       the bit is set. "Architecture", Detection and DC engine, and
       "Interface", Redundancy.
     - ``redundancy`` (a dual copy that crosses the ring sets ``CLOSED``, and the
       ring returns to normal at the next boundary unless ``FORCE_BROKEN`` holds
       it)
   * - V3
     - With the break in segment 0, the S copy carries REF_TIME with node 1 as
       the source once the new delays are written. Nodes N to 2 process it before
       node 1 and see a zero WKC, so they take no time while the ring stays broken
       and pass 20 ns after about 0.63 s of 0.1 ppm/s wander. Reversed mode has the
       same fault, because its only copy reaches node 1 last, and no reference time
       form is given for it.
     - high
     - Every system frame carries two time datagrams, the source datagram
       (node 1) at byte 22 and the main-time datagram (0xFFFF) at byte 42, each
       sent per copy as REF_TIME or NOP, and the queued datagrams keep 216
       bytes. With the break in segment 0, and in reversed mode, the S copy
       carries both once the new delays are written and node 1 is held: nodes
       N to 2 take the main device's time and node 1 writes its own for the
       servo. The protocol states that a held node still acts as the source.
       "Architecture", DC engine, "Fieldbus protocol", Reference time, and
       "Interface", System frame.
     - ``dc_break_first`` and ``dc_heal_reversed`` in the DC engine's own
       testbench (S copy forms with the break in segment 0 and in reversed
       mode, node 1 held); not at the top level
   * - V4
     - A break in segment 1 of the example ring heals to reversed mode, yet the
       healing rule sets HOLD in nodes 2 to 256, whose path from S does not change,
       and leaves node 1 unheld although it is reached from S from t0. With address
       0xFFFF node 1 takes samples 153 µs wrong (a P-path DELAY of 0.1 µs against a
       153.1 µs flight). With node 1 as the source its value is 153 µs late, and
       nodes 2 to 256 keep a HOLD that only a normal-mode measurement clears.
     - high
     - Healing to reversed mode holds nodes 1 to k, whose path changes from P
       to S, and leaves nodes k+1 to N alone. From t0 the servo holds and the S
       copies carry the source datagram as NOP until node 1's delay of the path
       from S has been written. After t0 the engine measures the ring and
       writes each held node its new delay with HOLD cleared in the same
       datagram, except node 1, which stays held as the source of reversed
       mode. In the failing case node 1 never takes a sample with its old
       delay, and nodes 2 to 256 are never held. "Architecture", Healing and
       DC engine.
     - ``dc_heal_reversed`` in the DC engine's own testbench (HOLD in nodes 1
       to k alone, source datagram NOP and the servo held until node 1 is
       written, node 1 held afterwards); ``top_heal_reversed`` at the top
       level, known failing because the return does not wait for the HOLD of every node
   * - V5
     - When a reversed ring returns to launching on P, by itself or on
       ``RETURN``, every node's path changes, but no DELAY is rewritten, no HOLD is
       set and the servo does not hold. On the example ring node 1 subtracts its
       S-path DELAY of 153.1 µs in a frame that came from P, the servo sees
       -153 µs and steps the time, and node 256 takes samples about 434 µs
       wrong.
     - high
     - The return is handled like a healing. ``RETURNING`` is set while the DC
       engine holds every node with a DC_CONTROL write to each in engine
       frames on S, the return takes place at the first suitable boundary
       after their WKCs have confirmed it, and the servo holds. The engine then
       writes every node its delay of the path from P from the DC node table
       with HOLD clear in the same datagram, and the source datagram resumes
       once every write has returned. Nothing is measured, because the
       healing measurement already covered the repaired segment.
       "Architecture", Healing, and "Interface", Redundancy.
     - ``dc_heal_return`` in the DC engine's own testbench (every node held,
       ``hold_done``, P copy at NOP and the servo held until every node has its
       path from P with HOLD clear); ``top_heal_reversed`` at the top level
       after an aborted healing measurement, known failing because the return does not wait for the HOLD of every node
   * - V6
     - On the example ring at a load of 0.45 (1,000 bytes at 0 µs and 700 bytes
       at 8.5 µs), a break in segment 255 catches the frames launched in the
       296 µs before the missing-return detection. A caught slot 0 frame, extended
       to its launch plus 450 µs, is checked 443.5 µs after launch, 6.0 µs into a
       cycle, and the first gap on S that fits it opens at 14.3 µs, so it would
       leave at 451.8 µs and is lost in about nine cycles. Only a deadline FIFO that
       happens to honour the deadline late saves it, so the fix of S2 fails.
     - high
     - A caught frame's deadline becomes its hand-off time plus
       ``RING_TIMEOUT_BROKEN`` when its partial copy is handed to forwarding,
       and its start on S plus ``RING_TIMEOUT_BROKEN`` when it leaves. In the
       failing case the frame is handed off at 443.5 µs with a deadline of
       893.5 µs, starts at 451.8 µs and returns about 12 µs later. A hand-off
       deadline alone, as proposed, fails after a break in segment 1, where a
       frame that waits a whole fast cycle for a gap still has 433.7 µs of
       flight and 14.3 µs of reception ahead, 479 µs in all. The deadline that
       reveals a break as a missing return is extended too. "Architecture",
       Deadlines, Forwarding and Break cost, where the bound is checked
       against these deadlines.
     - built (hand-off and start deadlines in their own FIFOs); exercised by ``top_c1`` and ``top_c5``, which pass under both simulators on seed 1, and ``top_break_middle``, known failing because caught frames on its 256-node ring are lost rather than forwarded
   * - V7
     - A caught frame's partial return waits at the head of the main queue of P
       until its cycle is the oldest incomplete one, and only then is it forwarded.
       A break in segment 1 of the example ring 28.05 µs into cycle c catches the
       frame at 28.0 µs and the slot 0 frame of cycle c+1. The first is forwarded
       at about 283 µs, when the earlier cycles have reached S, and completes cycle
       c at about 722 µs, so the frames of cycle c+1 pass their deadlines while
       they wait (the caught one at 481 µs) and cycle c+1 is lost.
     - high
     - At the head of a main queue, a copy that returned on its launch port
       with F clear and a hop count below N is looked up whatever its cycle,
       and the copy of a caught frame is handed to forwarding at once. A queue
       of its own is not needed, because caught copies reach the main queue
       ahead of the home copies of frames launched after detection (they
       share the path in launch order), so no waiting copy stands before them.
       The forwarded return completes the frame alone and the partial copy is
       never written. In the failing case the frame caught at 28.0 µs is
       handed off about 16 µs after its launch and completes within 500 µs of
       it. "Architecture", Receive path and Forwarding.
     - built (catching at the main head); ``return_proc`` (a caught copy); ``top_c1``, which passes under both simulators on seed 1, and ``top_break_middle``, known failing
   * - V8
     - Returns of a later cycle wait in the receive buffers, and a copy counts
       only once the return processor accepts it. A break of segment 0 cuts a
       60-byte frame at 30.5 µs of cycle c, and its extended deadline enters the
       deadline FIFO behind the frames launched on S since. Those frames return
       complete after about 440 µs but wait for cycle c, so each is lost at its own
       deadline before the extension reaches the head, which loses about nine
       cycles.
     - high
     - Each receive buffer reports every copy that it stores whole with a good
       FCS to the tracker, which marks the copy arrived when tag, generation and
       cycle number match a live, expected copy. A deadline entry whose tag has
       every expected copy arrived, or one with hop count N, is discarded at
       the head, and the tag retires when the return processor takes the copy.
       A copy released before its deadline falls due always counts, and
       extensions have a FIFO of their own (V16). In the failing case the S
       copies stored about 440 µs after launch keep their tags, the cut
       frame's extension falls due on time at 480 µs, and cycle c+1 completes
       after it. Within the timeout limits and the break cost bound an arrived
       copy is taken within 500 µs of its launch, which the 64 KiB buffers
       hold. "Architecture", Arrival and Deadlines, and "Interface", Ring
       settings and Meeting points.
     - ``rx_buffer`` (every arrival report); the formal run of exactly-once
       (``make formal``) takes the reports as free inputs. No top-level test
       reaches the failing case: a count of deadlines held by an arrival mark,
       added to a scratch build, stayed at zero in ``top_c5`` and
       ``top_break_first``
   * - V9
     - A break while the ring runs in reversed mode catches frames launched on S
       alone, which return partial on S. Forwarding is defined only for frames
       launched on P alone and the deadline extension only for normal-mode
       launches, so on the example ring a break in segment 200 loses the caught
       frames of about three cycles. The timeout of a reversed launch and the new
       delays of the nodes whose path changes are not given either.
     - high
     - Break handling is stated for reversed mode with P and S exchanged. S
       copies launched on S alone that return partial on S are caught, handed
       off at once, forwarded out of P with their copy bit and flagged
       ``OVERTAKEN``. Their deadlines are extended and then set at hand-off and
       start as in normal mode, and ``RING_TIMEOUT_NORMAL`` covers the longer
       of R_f and R_r, so it serves reversed launches too. Nodes 1 to k change
       path from S to P, so the P copy carries both time datagrams as NOP until
       their delays from the DC node table are written, with node 1's HOLD
       cleared, and the servo holds meanwhile. In the failing case the caught
       frames of a break in segment 200 are forwarded and complete within
       R_f + R_r, flagged as every caught frame is (V10). "Architecture",
       Breaks in reversed mode and Timeouts.
     - ``redundancy`` (a break while reversed enters broken mode and takes the
       position); ``acyclic`` (a caught copy that came back on S leaves by P
       with its copy bit kept and F set). The catching of a copy on S and the
       whole case at the top level are not covered
   * - V10
     - A node that skips the writes of an older cyclic frame still adds to the
       WKC as if it had written. After a break in segment 1 a forwarded frame of
       cycle c reaches nodes 2 to 256 after S copies of later cycles, so none of
       them applies its outputs, yet it returns with hop count N and full WKCs and
       is reported good, although the frames of the break's cycle must be flagged
       and never passed as good.
     - medium
     - Fixed. Every forwarded frame gets ``OVERTAKEN`` (bit 16 of the status
       word), which reports that nodes past the break may have skipped its
       outputs in favour of a later cycle's. The flag does not make the frame
       bad, because its inputs and WKCs are exact and the skipped outputs were
       superseded, so only the break's own cycle is flagged and the next
       cycle is complete with correct WKCs. Software repeats an output meant
       for one cycle only when its frame was overtaken. "Architecture",
       Forwarding and Break cost, and "Interface", Frame status word.
     - exercised by ``top_c1`` and ``top_c5``, which pass under both simulators on seed 1, and ``top_break_middle``, known failing because caught frames on its 256-node ring are lost rather than forwarded
   * - V11
     - Software writes the outputs of cycle n+1, waits for the responses, writes
       ``RING_OUTPUT_COMMIT`` 5 µs after a boundary and starts on cycle n+2 at
       6 µs. That burst is accepted before the swap becomes due at 21.25 µs (a
       10 µs lead), so it lands in the bank that is swapped, and the next frames
       carry one axis from cycle n+2 and the others from n+1. Nothing tells
       software to wait for ``COMMIT_PENDING`` to clear.
     - medium
     - From the cycle after a commit until the swap, every write burst to that
       ring's output image is refused with SLVERR and writes nothing, and
       software waits for ``COMMIT_PENDING`` to clear (at most one fast cycle
       plus 8.53 µs) before it writes the next cycle. The burst at 6 µs is
       refused, so cycle n+1 goes out whole. Holding the burst instead would
       stall the shared write channel, and the other ring's outputs, for up to
       a fast cycle. "Interface" states the rule under Process images,
       ``RING_OUTPUT_COMMIT`` and Meeting points, and "Architecture" under
       Outputs.
     - ``image_directed`` and ``image_short`` (writes refused while a commit is pending)
   * - V12
     - At healing to normal mode nodes k+1 to N stay on HOLD from before t0 until
       a full measurement has written their delays, which takes at least the rate
       baseline. ``DC_ROUNDS`` allows 2^30 ns, and a node whose rate is held for
       1.07 s under 0.1 ppm/s of wander drifts about 57 ns (half of 0.1 ppm/s
       times 1.07 s squared), against a limit of 20 ns.
     - medium
     - A measurement started by a healing uses a rate baseline of 2^24 ns
       (16.8 ms) whatever ``DC_ROUNDS`` holds and writes DELAY only. On the
       example ring a held node waits about 25 ms, 0.03 ns of drift at
       0.1 ppm/s, and a failed attempt is repeated up to four attempts in all,
       about 0.1 s and 0.5 ns. "Architecture", Healing, and "Interface", DC
       engine.
     - ``dc_heal`` and ``dc_heal_retry`` in the DC engine's own testbench
       (baseline between 2^24 and 2^25 ns with ``LOG2_BASELINE`` of 26, no
       OFFSET written, a third attempt after two lost latch frames);
       ``top_dc_heal`` at the top level (``LOG2_BASELINE`` of 30), known
       failing and not yet run against the block with the healing part
   * - V13
     - HOLD is cleared only at the end of a healing measurement that succeeds. A
       failed measurement (a lost latch frame, a new break event or ``ABORT``) or a
       core reset during healing leaves nodes k+1 to N on HOLD with no rule that
       clears it, and they pass 20 ns after about 0.63 s of wander. The restart
       after a core reset clears only OUTPUT_CYCLE.
     - medium
     - HOLD is cleared only in the datagram that writes DELAY (the two
       registers are adjacent), and every measurement sends it to every node.
       A healing measurement that still fails after four attempts, or ends on
       a new break or ``ABORT``, writes the held nodes the delay of their
       present path from the DC node table, with the repaired segment at its
       last measured delay, and clears their HOLD. They are then off by the
       change of that segment's delay until a measurement succeeds. Clearing
       HOLD without a delay, as proposed, would let those nodes take the time
       with a delay up to a whole ring wrong. After a core reset no time is
       sent until software starts a measurement, whose writes clear any HOLD
       left behind. "Architecture", Clock domains and resets, Healing and DC
       engine, and "Interface", DC engine.
     - ``dc_heal_fallback``, ``dc_heal_abort`` and ``dc_heal_break`` in the
       DC engine's own testbench (four lost attempts, ``ABORT``, and a new
       break past the healed segment, each ending with no HOLD left but node 1
       of a reversed reference ring); ``top_dc_heal`` at the top level
       (``ABORT`` after one round), which passes; ``top_heal_reset`` resets
       the core while ``HEALING`` is set and runs the ring again, which
       passes, though no test measures again afterwards to see the HOLD
       cleared
   * - V14
     - Nodes now process on both paths, but the protocol still names one
       processing path that two frames can contend for. If it is one path shared
       by both directions, a 1,000-byte frame forwarded into a gap that ends 1 µs
       before the next launch is still being processed at node k+2 on its way back
       for about 1.2 µs after the next S copy arrives there on its way in, and
       that S copy is discarded. The ``WKC_SHORT`` cycles of the ``RETURN`` rule fit neither
       reading, because contention discards frames whole and separate paths lose
       nothing.
     - low
     - The protocol gives each node two paths, one per direction, each with its
       own processing and transmitter, and contention is left only between a
       frame that arrives and one turned back into the same path, which the
       main device avoids. In the failing case the forwarded frame uses the
       path from port 0 to port 1 at node k+2 and the next S copy the other,
       so neither is lost. The return rule is restated as an order of outputs:
       a node reached by a new P copy before an old S copy skips the older
       outputs, so a forced ``RETURN`` flags the frames launched on S within Δ
       less the idle time before it as ``OVERTAKEN``, at most ceil(Δ / T)
       cycles, where ``WKC_SHORT`` never appeared. "Fieldbus protocol", Node
       processing, "Architecture", Healing, and "Interface", Redundancy.
     - not yet covered by a test of its own: the node models process each direction apart, and ``top_c6`` (a healing into reversed mode) passes with no frame discarded on a busy path at any node; ``top_heal_reversed`` checks the ``OVERTAKEN`` frames of a ``RETURN``, known failing because the return does not wait for the HOLD of every node
   * - V15
     - ``RING_LEAD`` is budgeted for building the longest frame with its table
       and image reads, but the output swap at the build time of slot 0 first
       waits for every accepted burst. Four accepted 256-beat write bursts with
       narrow beats need 2,048 core cycles (4.3 µs) of read-modify-write on the
       single-port bank, so a lead of 2 µs, which meets the stated budget, leaves
       slot 0 not launched without any stalled manager.
     - low
     - The finding is right, and the figure is larger. A narrow write beat takes
       three bank cycles, so four write bursts of 256 beats take 3,072 cycles
       (6.4 µs), and four read bursts of the output image add 1,024 (8.53 µs in
       all). The lead-time rule in "Architecture" adds this wait to the 1 µs
       build of the longest frame and its completion 256 ns before launch, and
       ``RING_LEAD`` must be 10 to 20 µs ("Interface", Ring settings).
     - not yet covered, the lead range is stated but not enforced
   * - V16
     - The deadline FIFO holds 1,024 entries per ring, but a caught frame sets up
       to three deadlines and entries leave only from the head. With 46 frames a
       cycle on the example ring and a break in segment 255, the first broken-mode
       launch heads the FIFO for about 436 µs while 434 extension entries and about
       640 launch entries queue behind it, some 1,076 in all. This load lies
       outside the break cost bound, but the behaviour of a full FIFO is not
       stated.
     - low
     - Each ring has four deadline FIFOs: launches in normal or reversed mode,
       launches in broken mode, extensions, and forwarding (hand-off and start).
       Every entry of one FIFO falls due a fixed time after it is set, so each
       stays in deadline order. The first three hold 1,024 entries and the
       forwarding FIFO 2,048, which covers every entry with both timeouts at
       most 500 µs and a lead time of at most 20 µs. A cyclic frame whose
       launch entry does not fit is not launched, a non-cyclic frame waits at
       the gate, and a frame whose later entry does not fit retires lost at
       once, each with ``ERR_DEADLINES_FULL``. In the failing case the 640
       launch entries and 434 extensions sit in separate FIFOs. "Architecture",
       Deadlines, and "Interface", Ring settings and Error log.
     - ``tag_tracker`` (extensions in their own FIFO, hand-offs);
       ``top_c5`` sets hand-off and start deadlines for its forwarded frames,
       which complete before them, and retires its cut frames lost from the
       extension FIFO (seen with a count in a scratch build). No test fills a
       deadline FIFO, so a full FIFO is not covered
   * - V17
     - The build request fixes the copies and mode of a frame a lead time before
       its launch, while the tag records say that the copies are set at launch.
       Read the first way, frames built for P alone and launched after detection
       are caught but not forwarded, because forwarding covers only frames launched
       before detection, and after a break in segment 0 they cannot be launched at
       all. The patch table also sets the copy bit only for the S copy of a dual
       launch and leaves a launch on S alone unlisted.
     - low
     - Copies are decided at launch. A frame is built once for both ports and
       handed to both muxes, and each mux decides 256 ns before the launch
       time from the mode and the state of its port (normal mode P, broken
       mode each port with link that is open, reversed mode S). A copy not
       sent is reported not launched and is not expected. A frame decided for
       P alone before detection is caught and forwarded like any other, and
       after a break in segment 0 a frame built earlier goes out on S. The
       deadline's timeout follows the mode of the build request, and the
       extension covers a frame built in normal mode and sent on both ports.
       The patch table lists cyclic frames on either port and DMA and DC
       engine frames on S, and every port's gate counts every cyclic launch.
       "Architecture", Copies at launch and Patches.
     - ``top_cyclic`` and ``top_random`` (copies decided at each mux in normal
       mode); ``top_break_first`` (frames built for P go out on S after a
       break in segment 0), ``top_break_last``, ``top_break_commit``,
       ``top_r10`` and ``top_c5`` check the copies of every launch against
       the mode and pass under both simulators on seed 1; ``acyclic`` (the
       copy bit and F of every word in every mode)
   * - P1
     - A later piece is lost. Pieces A and B of one tag: A returns with hop
       count N and B is truncated and dropped. If A completes the tag, B's
       areas keep the last cycle's inputs and the frame passes as good. If A
       does not, the deadline head is dropped at B's deadline and the held
       frame never retires, so no later cycle completes.
     - high
     - The record counts pieces sent and taken and the first index expected
       next, and marks arrival per piece. Only the last piece, with every
       earlier piece taken, completes or holds the frame, so a lost or cut
       piece leaves it to retire ``LOST`` at the forwarding deadline, which
       each piece's start renews, and its areas are zeroed. "Architecture",
       Forwarding in pieces; "Tag tracker", Pieces.
     - ``tag_tracker`` (phase "pieces": frames of up to four pieces, a fifth
       of the pieces lost, every retirement against the model, which allows
       completion only by the last piece after every earlier one);
       ``top_break_pieces_lost`` (a middle piece of three and the last of
       two returned with a bad FCS, each frame ``LOST`` and ``OVERTAKEN``
       and its cycle flagged)
   * - P2
     - The time-datagram patch hits every piece. The second piece of a caught
       system frame starts with a LOG_RD whose command and an input byte sit
       at the patched offsets, so a zero reaches the image as good data, or
       a WKC falls short and a complete frame is flagged.
     - high
     - The time datagrams become NOP only in the piece whose first index is
       0, and the system frame, the only frame with time datagrams, is never
       cut. "Architecture", Patches and Forwarding in pieces.
     - ``return_pieces`` (a system frame leaves whole, and no piece past
       index 0 carries the time datagram mark); ``acyclic`` (the patch of a
       whole forwarded frame); no test sends a later piece through the mux
   * - P3
     - A non-cyclic caught frame is cut at a short window. A 400-byte mailbox
       frame cut in two is taken whole by the DMA at the first piece, the
       second is dropped, and the slot is written back with zero inputs and
       WKC.
     - medium
     - Only a caught cyclic frame whose time on the wire plus ``RING_GUARD``
       exceeds ``RING_GAP`` is cut. Every other caught frame waits for a gap
       that holds it whole. "Architecture", Forwarding in pieces.
     - ``return_pieces`` (a frame of another unit and a frame that fits the
       largest gap leave whole); ``top_break_pieces_dma`` (a caught DMA
       frame passes a window of S too short for it and leaves whole in the
       next gap)
   * - P4
     - The header has no room for the piece index. Three spare bits remain
       while a full area holds 124 datagrams, so a piece that starts at
       datagram 38 cannot say so, and after a lost middle piece the next is
       checked against the wrong descriptors.
     - medium
     - A seven-bit first index and the last-piece mark go in byte 11, the
       last byte of the source address, in every frame with F set. Nodes
       neither interpret nor change it. "Fieldbus protocol", Pieces.
     - ``return_pieces`` (a 24-datagram frame cut at every window, with
       pieces that start past datagram 7); ``tag_tracker`` (first indices up
       to 120); ``acyclic`` and ``top_break_middle_fit`` (byte 11 of a frame
       forwarded whole); ``top_break_pieces`` and ``top_break_pieces_lost``
       (pieces from datagrams 11, 12 and 23 on the wire, checked byte for
       byte)
   * - P5
     - The bound leaves out the cost of pieces. Each piece adds 46 bytes of
       framing and each gap a guard band. On the ring of the middle-segment
       break test the backlog alone gives a flight of 569 µs, 597 µs with
       that overhead, against the 500 µs budget.
     - medium
     - The bound counts a piece's framing, one guard band per gap and the
       datagram bytes lost at each gap's end, requires the longest datagram
       with a piece's framing and the guard band to fit ``RING_GAP``, and
       takes the flight budget from the deadlines, the receive buffer space
       and the tags. The break tests' 256-node ring lies outside it at its
       tables' exchange of 600 bytes, because its 1,212-byte datagram fits
       no gap, and meets it up to 278 bytes. "Architecture", Break cost.
     - the figures of "Architecture", Break cost, computed from the test
       tables; ``top_break_middle`` and ``top_break_frame`` fail at the
       tables' exchange of 600 bytes and are listed in "Known issues"

Healing, time steps and forwarding rules
----------------------------------------

The later changes to the healing (HOLD request identifiers, opening times
from each node's own time, bounded port status reads), to time steps, to the
disable and enable of a ring and to forwarding in pieces were reviewed in the
same way by a reviewer who had no part in them and who read the requirements
and the specification alone. The reviewer worked every case by hand and
simulated nothing. Q1 and Q2 are fixed. Q3 is not fixed yet and is listed in
"Known issues".

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 38 14

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - Q1
     - The margin of a healing's opening time runs out. A held node may run
       100 ppm off with a 500 ppm correction, so its time error changes at
       up to 600 ppm and the 336 ns margin lasts 560 µs, not the 600 µs
       stated. Nothing bounds the age of the last time read at t0, which is
       at least two fast cycles. At a fast cycle of 500 µs a node 500 ppm
       off has moved 500 ns, so it opens its port early for a P copy
       launched before t0, that frame's copies do not merge and the healing
       loses a cycle.
     - high
     - Fixed. The opening times are taken only from time reads whose copies
       were launched at most 560 µs before t0, the newest before the HOLD
       answer. An older read writes nothing and the healing starts again
       from new reads. "Architecture" (Healing) states the resulting limit:
       four fast cycles, the round trip and the lead time together below
       560 µs.
     - ``redundancy`` unit test, stale time reads (``make test
       TEST=redundancy``)
   * - Q2
     - A time step passes stale inputs as good. With a 31.25 µs fast cycle,
       a 10 µs lead, slot 0 at offset 0 and slot 1 at 20 µs, a step at
       5 µs before boundary c drops slot 0 as ``NOT_LAUNCHED``, while slot 1
       had not reached its build time and keeps its status word and input
       areas of cycle c − 1. Cycle c completes with those inputs, and the
       status word has no cycle field, so the image mixes two cycles.
     - high
     - Fixed. After a step the scheduler requests every slot of the step
       cycle not yet requested at once with the epoch before the step, so the
       builder takes a tag for it and drops it, and it retires
       ``NOT_LAUNCHED`` with zero inputs and WKCs through the usual path. The
       builder and the transmit muxes drop the frames of the old epoch for
       the step cycle, and launch those of earlier cycles in the new time.
       "Interface" states the case in Ring settings and status and in its
       meeting points.
     - ``sched_table`` (every slot of the step cycle requested with the old
       epoch before the new boundary, for steps of both signs up to 1 s);
       ``top_step`` (at most one flagged cycle per step). No test reads the
       input image of a step cycle.
   * - Q3
     - The restated forwarding bound omits the forwarder's 40-byte margin.
       On the break tests' ring at an exchange of 365 bytes (``RING_GAP``
       7.32 µs, guard 1 µs) a 742-byte datagram meets the bound at
       7.304 µs, but the forwarder drops a cut frame holding it, because
       with the margin it needs 7.624 µs, so a later cycle is flagged on a
       ring that meets the stated bound.
     - medium
     - Not fixed. The bound should read 8 ns × (D + 86) + ``RING_GUARD`` ≤
       ``RING_GAP``, with 320 ns more subtracted per gap in the caught load,
       and the exchange limits of the test ring computed again.
     - none

Second breaks, time steps and receive resets
--------------------------------------------

The later changes to the handling of a second break while broken, the age
limit of the healing's time reads, time steps on the transmit path and at the
sync outputs, the S copy's egress time, the receive reset window, the return
of a caught copy that finds the forwarder busy and the clearing of arrival
marks at allocation were reviewed in the same way, by a reviewer who had no
part in them and who read the requirements and the specification alone. The
reviewer worked every case by hand on the 256-node example ring of
"Architecture" (cables of 100 ns, forward time 1,000 ns, return time 500 ns),
recomputed the 560 µs age limit, the isolation time and the receive reset
window, and simulated nothing. No fault could be shown in the receive reset
window, the sync outputs' boundary search, the S copy's egress time, the
return of a caught copy to the head of its queue or the clearing of arrival
marks. The designers have not answered yet, so none of
the findings below is fixed, and each one is listed in "Known issues".

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 38 14

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - T1
     - The single turn-back of a frame drops the caught frames of a reversed
       ring. With the ring reversed and a break in segment 200, the copies
       launched on S alone before detection return partial on S and are
       forwarded out of P with their copy bit kept and F set. Node 200 has to
       turn each of them back at its port 1, but the rule under review turned
       an S copy back at port 0 only, so node 200 drops it. Every caught frame
       retires ``LOST`` at its forwarding deadline, and the up to five cycles
       that "Architecture" (Breaks in reversed mode) completes are flagged.
       The rule has since been taken out of "Fieldbus protocol" (Ports and
       loop-back), which leaves frames between two breaks circulating, and
       the case holds again for any rule that turns a forwarded S copy back
       at port 0 only.
     - high
     - Not fixed.
     - none
   * - T2
     - The nodes between two breaks are taken as isolated too early. First
       break in segment 10, second in segment 250. An S copy that has just
       entered node 250 at the second break is processed down to node 11,
       turned back there, and reaches node 250 again on its other leg about
       408 µs later. Even a node that dropped it there would have received
       it that late, and under the present rule it circulates. The S copies
       show the second break within about 25 µs, so the manager takes node
       250 as isolated at least 380 µs before it is. Segment 250 is repaired
       inside that span, after a read launched past the manager's isolation
       time has found node 251 without link. Node 250 was not isolated when
       its port 1 gained link, so the port stays closed. The join then opens
       port 0 of node 251, and every S copy enters node 250, is turned back
       at node 11 and cannot leave through the closed port 1 of node 250,
       which is no longer isolated. Every frame misses its S copy and
       retires ``LOST``, in every cycle until the ring is enabled again.
     - high
     - Not fixed.
     - none
   * - T3
     - A join at the near break gives the nodes between a time about 100 µs
       off. Breaks in segments 100 and 200, then segment 100 joined. Node 150
       keeps the delay of its path through S written after the first break,
       63.7 µs, while its path from P is 164.0 µs. On the reference ring the
       P copy carries the source datagram as REF_TIME in broken mode, and
       every node after node 1 takes the time from it, so node 150 takes a
       time 100.3 µs off against the ±20 ns of the requirements. The
       remaining break then heals to normal mode (s_P + f_200 = 220 µs
       against s_S + r_201 = 33.6 µs), whose HOLD writes and new delays
       reach only nodes 201 to 256, so nodes 101 to 200 stay off until
       software starts a measurement.
     - high
     - Not fixed.
     - none
   * - T4
     - A healing that fails the 560 µs age check leaves its nodes held. The
       newest read at t0 is older than two fast cycles, the lead time and its
       own round trip, because t0 lies three fast cycles after a boundary
       announced at most one lead time before the HOLD answer. At a fast
       cycle of 300 µs and a lead time of 10 µs every attempt therefore
       fails, each after its HOLD answer, and the sequence goes back to step
       1 and asks for HOLD again. No measurement follows, so nothing clears
       HOLD. A held node runs at its last rate, and with 0.1 ppm/s of wander
       it leaves ±20 ns about 0.63 s after it was held. "Architecture"
       (Healing) has such a ring run on both ports without loss, but its
       held nodes are never synchronized again.
     - high
     - Not fixed.
     - none
   * - T5
     - A forward step makes the deadlines of frames in flight fall due early.
       Normal mode, ``DETECT`` set, a forward time of 281.6 µs,
       ``RING_TIMEOUT_NORMAL`` of 296 µs and ``RING_TIMEOUT_BROKEN`` of
       450 µs at T = 31.25 µs. A software step of +1 ms puts the system
       time, which the tracker compares with its deadlines, past the launch
       deadline and the extension of every frame launched in the last
       282 µs, whose copies are still on the ring. The first of them is a
       missing return that puts the ring into broken mode, and each of them
       retires ``LOST``, so about nine cycles before the step cycle are
       flagged. "Interface" (Ring settings and status) has the step cycle as
       the only cycle flagged by a step and no deadline honoured early. A
       step of +20 µs already passes the launch deadlines and breaks the
       ring, though the extension then keeps the frames.
     - high
     - Fixed. The tracker keeps deadlines in a time that steps do not move.
     - ``tag_tracker`` (time steps)
   * - T6
     - The 560 µs age limit rests on a bound that the protocol does not set.
       "Architecture" (Healing) takes it from the loop of the node models,
       which corrects by at most 500 ppm, while "Fieldbus protocol" bounds
       neither a node's correction nor the rate at which a held node runs.
       A node held at a correction of 1,000 ppm with an oscillator 100 ppm
       off moves 616 ns in 560 µs, past the 336 ns margin, so it opens its
       port for a frame launched before t0 and that frame's copies do not
       merge, as in Q1.
     - medium
     - Not fixed.
     - none

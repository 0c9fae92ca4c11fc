Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. Findings R1 to R11 come
from that review. Cases C1 to C6 were found by working further cases through
the corrected plan, and findings S1 to S7 while the specification was written.
Each fix named here is part of "Architecture" or "Fieldbus protocol". The last
column names the test or run that covers the finding once it exists.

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
     - not yet covered
   * - R2
     - A table commit swaps at the boundary, after the new slow cycle's first
       frames were already built from the old bank. The pacer then resumes in
       the new bank at a stale index, sending a slot twice or skipping it, and
       returns are checked against the wrong bank.
     - high
     - The swap happens at the first build request of the new slow cycle, the
       pacer restarts at the new bank's first slots, and each tag records the
       bank its frame was built from.
     - not yet covered
   * - R3
     - With a break next to one end of a long ring the two copies of a frame
       return far apart, and 8 KiB receive buffers overflow in every cycle
       while broken.
     - high
     - Superseded by C4.
     - not yet covered
   * - R4
     - Tags allocated in order are blocked by one unretired tag, so a break
       leaves hundreds of frames unlaunched. One timeout for both modes holds
       a normal cycle open for a broken-mode flight after a single bad FCS.
     - high
     - Free-list allocation with a 4-bit generation, 16 tags kept for
       non-cyclic frames, a per-ring deadline FIFO checked at its head, and
       separate normal and broken timeouts.
     - not yet covered
   * - R5
     - With a break in the first or last segment every frame still expects a
       copy on the dead port, retires at its deadline as lost with its good
       data zeroed, and the position never arrives.
     - high
     - Expected copies follow link state and mode at launch, a copy with hop
       count N completes the frame, and without a P copy the position is N
       minus the S copy's hop count.
     - not yet covered
   * - R6
     - After a 4 µs step, samples from frames launched before it still show
       4 µs and step the time back.
     - high
     - Each tag records the step epoch, older samples are discarded, and the
       median history and integrator restart after a step.
     - not yet covered
   * - R7
     - The copy engine after an input swap overwrites lines that the return
       processor has already written for the next cycle, and a short cycle can
       swap again mid-copy.
     - high
     - Any access to a line not yet copied has that line copied first, and
       the next swap waits for the copy to finish.
     - not yet covered
   * - R8
     - On a short ring the first slot returns before the second launches, so
       the cycle counts as complete and swaps after one frame.
     - medium
     - A cycle completes only when the pacer has passed its last slot and all
       its frames have retired.
     - not yet covered
   * - R9
     - An acyclic frame longer than every gap of the schedule never leaves the
       gate, has no tag or deadline, and eight of them stop the DMA of both
       rings without an error.
     - medium
     - The scheduler computes each port's largest gap at commit, the DMA
       rejects frames that cannot fit, a gate-wait timeout fails a frame, and
       one ring holds at most six acyclic slots.
     - not yet covered
   * - R10
     - Frames caught by a break must leave S through the acyclic gate while S
       also carries every dual launch. At high load they miss their deadlines
       and several cycles are lost.
     - high
     - Forwarded frames take the idle time of S ahead of other acyclic frames.
       The specification states the bound on ring length and cyclic load
       within which a break costs only its own cycle, and a caught frame that
       cannot be forwarded in time is lost and flagged.
     - not yet covered
   * - R11
     - One synchronizer observation of a GMII count adds a full core cycle to
       every timestamp, which breaks the one-period timestamp budget and
       enters the delay measurement and the servo.
     - medium
     - Each time map takes the earliest estimate over a window of count
       transitions, which the 480/125 MHz beat places 1/12 ns apart.
     - not yet covered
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
     - not yet covered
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
     - not yet covered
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
     - not yet covered
   * - C4
     - With a 280 µs ring at 60% load broken after node 1, the early copies of
       later cycles wait about 280 µs for their partners, some 21 KB, and
       16 KiB buffers drop copies in every cycle until the cable is repaired.
     - high
     - Receive buffers of 64 KiB per port, 524 µs of full-rate returns, which
       covers the 500 µs flight budget. A ring is supported when its longest
       copy flight is at most 500 µs. Past that a copy is dropped, logged and
       its frame flagged.
     - not yet covered
   * - C5
     - A forwarded frame returns on S behind copies of later cycles. The
       later copy waits at the head of the buffer for the forwarded frame's
       cycle to complete, and the forwarded frame behind it expires although
       it returned intact.
     - high
     - Each receive buffer keeps a second queue for frames with the F flag,
       which the return processor serves while the main queue's head waits.
     - not yet covered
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
     - not yet covered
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
     - not yet covered
   * - S3
     - The S copy never passes the reference node unless the break is in the
       first segment, so the nodes past the break get no time in broken mode,
       and 0.1 ppm/s of wander takes them past 20 ns within a second.
     - high
     - Once their new delays are written, the S copy carries the reference
       time with address 0xFFFF and the main device's time.
     - not yet covered
   * - S4
     - Positions count along each copy's path, so in broken mode a
       position-addressed datagram reaches a different node in each copy and
       the two answers are ORed together.
     - medium
     - A position-addressed datagram with a nonzero WKC in both copies flags
       its frame as a structure fault. Cyclic and DC traffic use configured and
       logical addresses.
     - not yet covered
   * - S5
     - A receiver reset of P counted as a link loss puts an intact ring into
       broken mode, and frames launched on S alone pass every node without
       being processed.
     - medium
     - Events caused by the block's own resets are not break events.
     - not yet covered
   * - S6
     - On a 280 µs ring at 60% cyclic load, a break near S catches about
       450 µs of frames. Their backlog takes 320 µs to clear through the idle
       time of S, which puts the last of them about 790 µs into flight against
       a 500 µs budget, so the break costs several cycles.
     - medium
     - None in the design, because S has too little idle time. The bound on
       ring length and load is stated, and a ring outside it loses the extra
       cycles flagged, never as good data.
     - not yet covered
   * - S7
     - Two neighbouring node oscillators within about 0.8 ppm of each other
       keep nearly the same quantization phase in all 16 latch rounds, so
       averaging does not remove up to 4 ns per timestamp.
     - medium
     - None yet. The limit is stated with the timestamp budget.
     - not yet covered

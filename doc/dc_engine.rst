DC engine
=========

Each ring has one ``bdc_dc_engine``. It measures the ring with latch rounds,
computes every segment's delay and every node's path delay, writes each
node's OFFSET, DELAY and DC_CONTROL, and from then on has the reference time
sent in every system frame. It also takes the servo's samples from the
returned system frames. The engine runs on the core clock ``clk`` with the
asynchronous reset ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Role
   * - ``bdc_dc_engine``
     - sequence of a measurement, its attempts and fallbacks, frame jobs,
       status and error records
   * - ``bdc_dc_engine_update``
     - path events, the updates they ask for (break, HOLD, return and release
       writes), the answers to HOLD requests and the paths in place
   * - ``bdc_dc_engine_convert``
     - conversion of launch and arrival counts to main device time, with the
       port latencies
   * - ``bdc_dc_engine_time``
     - reference time forms per copy, servo samples from the returned system
       copies and the servo's hold
   * - ``bdc_dc_engine_frame``
     - builds one engine frame at a time into its frame memory, takes its
       tag, offers it at the acyclic gate and serves the transmit mux's reads
   * - ``bdc_dc_engine_parse``
     - walks the returned engine frames, checks hop count and WKCs, and hands
       the input data of each node to the node table
   * - ``bdc_dc_engine_table``
     - node table of 256 entries behind the RAM wrapper, with the
       read-modify-write of each node result
   * - ``bdc_dc_engine_calc``
     - delay computation over the node table
   * - ``bdc_dc_engine_break``
     - walks of the node table that give nodes their path delay from S or
       from P, and the path times around a segment that the redundancy
       manager asks for at a healing
   * - ``bdc_dc_engine_mul``
     - 32 x 32 signed multiplier, one 16 x 16 product a cycle
   * - ``bdc_dc_engine_check``
     - check of the block datagrams of returned system frames, for the
       return processor
   * - ``bdc_dc_engine_alloc``
     - arbiter of the tracker's allocation port: builder, DC engine, then the
       reserved tag that the acyclic gate holds for the DMA. The grant, the
       request to the tracker and the response each pass a register, which
       adds three cycles to an allocation.

Measurement
-----------

A ``START`` that "Interface" accepts latches the node count, ``LOG2_ROUNDS``
(n) and ``LOG2_BASELINE`` (m). The measurement then runs 2^n latch rounds and
one rate frame, reads the nodes after each of them, computes, and writes.

A round sends a LATCH frame on P and waits for it to return on S with hop
count N and a WKC of N, then sends a LATCH frame on S and waits for its return
on P. The launch counts of both frames come from the transmit muxes' launch
reports and their arrival counts from the returns. Each count is converted
to system time through the transmit or receive map of its port, and the port's
latency is added for a launch and taken off for an arrival. Round r starts no
earlier than r x 2^(m-n) ns after the launch of the first P frame, so the
rounds spread over the rate baseline. The rate frame is one more LATCH frame
on P, sent no earlier than 2^m ns after the first, and it is the end of the
baseline.

After each round the engine reads every node with CFG_RD datagrams addressed
to REF_ADDRESS + j - 1 for node j, 16 nodes to a frame:

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Read
     - Registers
     - Use
   * - after round 0
     - 0x0020, 16 bytes
     - both latches, FORWARD_TIME and RETURN_TIME
   * - after later rounds
     - 0x0020, 8 bytes
     - both latches
   * - after the rate frame
     - 0x0020, 4 bytes
     - port 0 latch of the rate frame
   * - before the writes
     - 0x0030, 16 bytes
     - SYSTEM_TIME and OFFSET

Up to four engine frames are in flight at once. Every read datagram must
return with a WKC of 1 and every frame with hop count N.

The launch report gives the count of the SFD byte. The egress stamp is taken
one count later, where the first byte after the SFD is driven, and the arrival
stamp two counts after the returned SFD count, at the end of the count in
which that byte is sampled.

The time reads go one frame at a time, because each needs the egress time of
its own frame. The engine then writes each node, in one frame per 16 nodes,
two CFG_WR datagrams: OFFSET (0x0038, 8 bytes), and DELAY with DC_CONTROL
(0x0040, 6 bytes, HOLD clear). When every write has returned with its WKC the
state becomes running and ``DONE`` is set.

The mode at the ``START`` sets the port of the reads, the time reads and the
writes. In normal mode they go out on P. In reversed mode they go out on S,
and after the computation the node table is walked once for the paths from S
before the time reads, so that the offsets and the delays written are those
of the copy that reaches each node. Node 1 of the reference ring is then
written with HOLD set. The latch frames go out on both ports in either
mode.

Arithmetic
----------

For node j, L_j of a round is RECEIVE_TIME_1 - RECEIVE_TIME_0 modulo 2^32,
taken as unsigned, so a local time that wraps between the two latches gives
the right difference. The node table sums L_j over the rounds in ns (S_j).
The main device's sums S_0 (arrival at P less launch on P) and S_(N+1)
(launch on S less arrival at S) are kept in 1/256 ns.

The node's rate error over the baseline is e_j = (T_j - F_j) - D, where F_j
and T_j are the port 0 latches of the first P frame and of the rate frame,
modulo 2^32, and D is the main device's time between the two launches, in
ns. D is 2^m plus a small excess d, the wait at the acyclic gate. The node's
sum is brought onto the main device's time scale with two multiplies and two
rounding shifts, with no divide:

- c1 = round(S_j x e_j / 2^(m - 8)), in 1/256 ns;
- c2 = round(c1 x d / 2^m);
- S'_j = 256 x S_j - c1 + c2.

This is S_j x D / (D + e_j) to first order in e_j / D and d / 2^m. The terms
left out are of the order of (e_j / D)^2 and (d / 2^m)^2 times the correction
c1, which is at most about 100 ns, so they stay far below one 1/256 ns unit
for any gate wait shorter than a fast cycle. The segment delay is then

   d_j = round((S'_j - S'_(j+1) - 2^n x (f_j + r_(j+1))) / 2^(n+1))

in 1/256 ns, with f_0 and r_(N+1) zero, and the path delay of node j is
P_j = d_0 + ... + d_(j-1) + f_1 + ... + f_(j-1). Every rounding shift rounds
to nearest with ties to even.

The new offset of node j is OFFSET + E + round(P_j / 256) - SYSTEM_TIME, where
OFFSET and SYSTEM_TIME are the values read from the node and E is the egress
time of the read frame in whole ns. The node's SFD of that frame was at
E + P_j in the main device's time, so the written offset gives the node the
main device's time at that instant.

The computation walks the nodes once. By its state sequence each node takes
about 45 core cycles, most of them in the two multiplies, so a 256-node ring
is computed in about 24 µs.
Every step holds at most one 32-bit add, a 16 x 16 multiply or a 64-bit
shift, and the 64-bit sums are split over two cycles.

Node table
----------

One entry of 256 bits per node, in one ``bdc_ram_1r1w`` of ``Cfg.nodes``
entries:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bits
     - Content
   * - [31:0]
     - S_j, sum of L_j over the rounds, ns
   * - [63:32]
     - F_j, then e_j once the rate frame is read
   * - [95:64]
     - f_j, FORWARD_TIME, 1/256 ns
   * - [127:96]
     - r_j, RETURN_TIME, 1/256 ns
   * - [159:128]
     - d_(j-1), ``SEGMENT_DELAY`` of the DC node window
   * - [191:160]
     - P_j, ``PATH_DELAY``
   * - [255:192]
     - the OFFSET written to the node

The read port serves the node results of the returns first, then the
computation and the write frames, then the register window, which waits
while the engine uses the port. A write frame reads its node's entry as the
node's first datagram starts and keeps the values it builds from, because
the window and the updates read the port again during the datagram. Read
frames read no entry, because they are built while the results of the
frames before them update the table. ``DC_REF_DELAY`` is P_1 and
``DC_LAST_SEGMENT`` is d_N.

Frames
------

An engine frame carries the whole header: the ring's addresses and
EtherType, the tag word with the copy bit clear, hop count zero, the area
length, F and C clear, cycle number zero. It is padded to 60 bytes. The frame
module takes a tag of kind ``KIND_DC`` through the allocation arbiter, with
the one port it goes out on as the expected copy and the active table bank,
and then offers the frame with ``bdc_acyclic_req_t``. The transmit mux of that
port reads the words by index and sets the copy bit for S. The frame memory
holds 256 words behind the RAM wrapper.

The launch report of the frame's tag ends the frame's hold on the memory. A
frame reported as not launched fails the measurement with reason 1, and so
does a tag that retires lost. When the ring stops running while a frame is
offered and not yet taken by the gate, the offer is withdrawn at once and the
frame counts as not launched. Each frame in flight has an entry that holds
its tag and the tag's generation, and a return is matched to an entry only
when both agree (the generation is read from the tag word of the returned
header), so a late return of an earlier holder of the tag is dropped. A return with a hop count other than N or a
datagram whose WKC differs from the expected one (N for a LATCH, 1 for the
others) fails it with reason 2. Broken mode during the measurement fails it
with reason 3, and ``ABORT`` with reason 4. A step or load of the system
time (a change of ``epoch``) from the start of the measurement until
``DONE`` fails it with reason 5, because its round waits, its rate baseline,
its round-trip terms and its time reads are all main device times that must
come from one epoch. A step during the computation fails the measurement
when the computation ends. The computation cannot be stopped, and it uses
only times taken before the step. A failure logs ``ERR_DC_FAILED``
with its reason in ``TAG``, raises ``RING_DC`` and leaves every node as it
was. A lost or short frame of the writes made outside a measurement logs
``ERR_DC_FAILED`` with ``TAG`` 1 or 2, the reason it would have in a
measurement. Frames still in flight
then return unmatched and are dropped.

Reference time
--------------

In the running state with ``REF_TIME`` set the engine asks the builder for the
two time datagrams in every system frame (``time_dgs``) and gives the
transmit muxes the form of each datagram per copy (``time_form``). On the ring
that ``SERVO_CTRL.REF_RING`` selects, the P copy carries the source datagram
as REF_TIME and the main-time datagram as NOP. On the other ring the P copy
carries the main-time datagram as REF_TIME.

Both datagrams of a copy carry the egress time of that copy: the system time
of the launch count through the transmit map, plus 64 ns to the first byte
after the SFD and ``PORT_TX_LATENCY`` of the copy's port, rounded to ns. The
builder writes the time of P, and the transmit mux of S replaces it with the
time of S ("Ring transmit path", Transmit mux). A
returned system copy whose source datagram is REF_TIME with a nonzero WKC
gives a servo sample on the reference ring: the source datagram's data less
the main-time datagram's data, modulo 2^32 ns, in 1/256 ns, with the epoch of
the frame's tag. The engine asserts the servo's hold input of its ring while
it sends no time datagrams, and while the copy that reaches node 1 carries
the source datagram as NOP.

Breaks
------

When the ring enters broken mode the S copy carries both time datagrams as
NOP. When the redundancy manager gives the break's position k
(``PATH_POSITION``) while the engine is running, the engine walks the node
table from node N down to node k+1 and replaces each one's path delay with the
delay of its path from S, d_N + r_N + d_(N-1) + ... + r_(j+1) + d_j. It then
writes each of these nodes DELAY and DC_CONTROL in one CFG_WR datagram of 6
bytes at 0x0040, in frames of up to 16 nodes sent on S, with HOLD set in node
1 of the reference ring when k is 0 and clear otherwise. These frames return
on S from the nodes past the break, so their hop count is not checked, and
every WKC must be 1. When every write has returned the S copy carries the
main-time datagram as REF_TIME, and the source datagram too when k is 0. The
servo's hold input of the reference ring stays asserted from the break until
its position is known, and with k of 0 until these writes have returned. A
lost or short write frame logs ``ERR_DC_FAILED`` and leaves the S copy at NOP.
When the ring leaves broken mode the S copy returns to NOP.

A break while the ring is reversed changes the path of nodes 1 to k from S to
P. From ``PATH_BREAK`` the P copy carries both datagrams as NOP and the S copy
keeps the main-time datagram for nodes k+1 to N. At ``PATH_POSITION`` the
engine walks the table from node 1 up to node k, d_0 + f_1 + d_1 + ... +
f_(j-1) + d_(j-1), and writes those nodes DELAY with HOLD clear in frames on
P, which return on P from the nodes before the break. When every write has
returned the P copy carries the time again.

Healing and returns
-------------------

The manager asks for the path times around segment k (``heal_query``): s_P,
the path delay of node k from P, f_k, s_S, the path delay of node k+1 from S,
and r_(k+1), each rounded to whole ns, with zero for the main device's side
at k = 0 or k = N. It asks at a healing, and in reversed mode for the
largest path difference of a return (positions 0 and 1). The table holds the
path of the copy that reaches each node now, so the engine walks it without
writing, from P up to node k and from S down to node k+1, five core cycles a
node (about 1,300 cycles on 256 nodes). A query that comes while a walk or
an update runs is answered after it.

``PATH_HEAL_NORMAL`` with position k holds nodes k+1 to N, and
``PATH_HEAL_REVERSED`` nodes 1 to k: the engine writes each of them
DC_CONTROL (0x0044, 2 bytes) with HOLD set, in frames of up to 16 nodes on S
for the first and on P for the second. A lost or short HOLD frame logs
``ERR_DC_FAILED`` and the whole range is sent again, up to four times in all.

Each event that asks for HOLD writes (``PATH_HEAL_NORMAL``,
``PATH_HEAL_REVERSED`` and ``PATH_RETURN_PREPARE``) carries a request
identifier (``hold_id``), and the engine answers it exactly once with a
one-cycle ``hold_answer_valid`` and ``bdc_hold_answer_t``, which carries the
same identifier and ``ok``. The answer comes at least two cycles after the
event, and no two answers carry the same request.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - The request ends when
     - ``ok``
   * - every HOLD write has returned with a WKC of 1, or the range is empty
     - set
   * - the fourth sending of the range has failed
     - clear
   * - ``PATH_BREAK`` arrives before the writes have returned
     - clear
   * - a ``START`` is accepted before the writes have begun or returned
     - clear
   * - another update takes the place of the waiting writes
     - clear
   * - a newer HOLD request arrives (the older is answered in the cycle
       after it)
     - clear

Writes of an older request that are still in flight when a newer one
arrives are finished, but they answer nothing, and the newer request's
range is then written in full.

When the ring then leaves broken mode the engine starts a measurement of its
own with ``PATH_CHANGE`` set, 2^24 ns of rate baseline and ``LOG2_ROUNDS``
rounds. The computation writes the segment delays but leaves every node's
path delay as it was, because only the held nodes are written again. The
engine then walks the table for the new paths of the held nodes alone (from
P after a healing to normal mode, from S after one to reversed mode). The
held nodes ran at their last rate for the whole baseline and may be hundreds
of ns off, so each is given a new offset as in a first measurement: the
engine reads its SYSTEM_TIME and OFFSET, one frame at a time, and writes
OFFSET, DELAY and DC_CONTROL with HOLD clear, except node 1 of the reference
ring in reversed mode. The reads and writes go out on P after a healing to
normal mode and on S after one to reversed mode, so that the egress time and
the path of the offset belong to the same copy. The egress time of a read
frame on S takes ``PORT_TX_LATENCY`` of S. The state then becomes running
with ``DONE`` set. The time datagrams are sent throughout, and in reversed
mode the S copy carries the source datagram as NOP until node 1 has been
written. A healing of segment 0 into reversed mode, or of segment N into
normal mode, changes no node's path. Its HOLD request is answered with
``ok`` set and no write, and its measurement writes the segment delays and
then reads and writes no node.

A healing attempt that fails with reason 1, 2 or 5 is started again, up to
four attempts in all. A step while the next attempt waits to start does not
count against it, because no time is held then. The entries of the failed attempt's frames are marked stale:
the next attempt waits until they have returned or retired, and their results,
losses and WKCs are not counted. Every failed measurement marks its frames
stale in the same way, including a frame that the frame module still holds
and that leaves after the failure, and a frame whose return is being walked
stops giving results. The writes after a break begin only once the frame
module is empty and no frame is in flight, so a read frame of a measurement
that the break ended never joins them. After the fourth, or on ``ABORT``, the state returns to
running at once, with ``FAILED`` and the reason set and ``DONE`` clear, so the
reference time is still sent. Once the failed attempt's frames have returned
or retired, the engine walks the table for the present paths of the held
nodes with the segment delays of the last computation, reads their times and
writes them as above. A lost or short frame of this fallback logs
``ERR_DC_FAILED``, and once the frames in flight have returned the fallback
starts again from its walk, up to four tries in all. After the fourth failed
try the held nodes are written DELAY and DC_CONTROL (0x0040, 6 bytes) with
the delay of their present path and HOLD clear, as an update with no time
reads, so they keep their OFFSET. A lost or short frame of this release logs
``ERR_DC_FAILED``, and once the frames in flight have returned the whole
range is written again, up to four times in all. Another update that already
waits at the failure takes the place of the next sending, because it holds
or rewrites these nodes itself. A break ends the fallback as it ends an
attempt. In reversed mode the S copy carries the source datagram again when
these writes have returned.

When the ring breaks again during an attempt the state returns to running
with reason 3 and the break's own writes follow its position. The held nodes
on the far side of the new break take their path from S in those writes and
keep their OFFSET. Once those writes have returned, the held nodes on the
near side (k+1 to m after a healing of segment k to normal mode and a break
in segment m > k, m+1 to k after a healing to reversed mode and m < k) get a
fallback of their own: the table is walked for their path from P (from S
after a healing to reversed mode), and they are read and written OFFSET,
DELAY and DC_CONTROL with HOLD clear, in frames on that port. In broken mode
the frames of a fallback return from the break, so their hop count is not
checked and every WKC must be 1. The near side is taken from the last
position. A ``PATH_POSITION`` that moves the break while the writes of an
earlier position run or wait delays the fallback until the writes of the new
position have returned, and one that comes during the fallback ends it, so
that the fallback starts again after those writes. When the ring leaves
broken mode before the break's writes have returned, because the break was
found closed, every held node gets the fallback in normal mode instead, with
its path from P and its reads and writes on P.

``PATH_RETURN_PREPARE`` holds every node with DC_CONTROL writes in frames on
S, answered as above. These writes, like every update,
wait until a healing measurement and its fallback have ended. A retry of a
healing is started even while such an update waits, because the update
could not start before it. At ``PATH_RETURN_DONE`` the P
copy carries both datagrams as NOP, and the engine walks the table for every
node's path from P and writes it with HOLD clear in frames on P. The P copy
carries the time again once every write has returned.

Check of the block datagrams
----------------------------

``bdc_dc_engine_check`` keeps, for the last 32 fast cycles, what the builder
put ahead of slot 0's descriptors (``bdc_block_record_t``): whether the time
datagrams were there and the bytes of the block area. The return processor
asks for a returned system copy's cycle and gets the block length, so its own
descriptor check starts at byte 22 plus that length, and it streams the
copy's words from byte 20. The check compares the fixed bytes of the time
datagrams (command REF_TIME or NOP, O of 8, I of 0, the flags of the source
datagram, the upper address bytes, and 0xFFFF in the main-time datagram) and
walks the chain of queued datagrams by their lengths, which must end exactly
at the block's end.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``ctrl``, ``running``, ``table_bank``
     - in
     - ring settings, ring running, active table bank
   * - ``reference_ring``
     - in
     - this ring is ``SERVO_CTRL.REF_RING``
   * - ``now_ns``, ``epoch``, ``tx_map``, ``rx_map``
     - in
     - system time and its step epoch, transmit map, receive maps of P and S
   * - ``tx_latency``, ``rx_latency``
     - in
     - ``PORT_TX_LATENCY`` and ``PORT_RX_LATENCY`` of P and S
   * - ``settings``, ``status``
     - in, out
     - ``bdc_dc_ctrl_t`` and ``bdc_dc_status_t`` of the register group
   * - ``window_*``
     - in, out
     - node table entry for the DC node window, answered in order
   * - ``tag_req_*``, ``tag_rsp_*``
     - out, in
     - tag allocation through ``bdc_dc_engine_alloc``
   * - ``gate_valid/ready``, ``gate_frame``
     - out
     - the frame at the acyclic gate, ``bdc_acyclic_req_t``
   * - ``read_*``, ``data_*``
     - in, out
     - word reads of each transmit mux, data three cycles later, in order
   * - ``report_taken``, ``report``
     - in
     - launch reports of the transmit muxes
   * - ``return_*``, ``lost_*``
     - in
     - returned engine frames with ``bdc_dc_return_t``, lost engine tags
   * - ``time_dgs``, ``time_form``
     - out
     - time datagrams in the system frame, and their form per copy
   * - ``sys_dg_*``, ``sys_data*``
     - out, in
     - queued datagram source ``SYS_DC`` of the builder
   * - ``sys_return_*``
     - in
     - block area of each returned system copy
   * - ``broken``, ``reversed``, ``path_*``
     - in
     - broken and reversed mode, and path events from the redundancy manager
   * - ``heal_query_*``, ``heal_answer_*``
     - in, out
     - path times around a segment, ``bdc_heal_times_t``
   * - ``hold_answer_valid``, ``hold_answer``
     - out
     - answer to a HOLD request, ``bdc_hold_answer_t``
   * - ``sample_*``
     - out
     - servo sample and hold of the ring
   * - ``error_valid``, ``error_record``
     - out
     - ``ERR_DC_FAILED`` on the P port, with a reason in ``TAG``

Registers
---------

``bdc_regs_dc`` holds ``DC_CTRL``, ``DC_CMD``, ``DC_ROUNDS``, ``DC_STATUS``,
``DC_REF_DELAY`` and ``DC_LAST_SEGMENT`` of one ring and answers its DC node
window from the node table. It refuses a ``START`` while ``BUSY`` is set, which
the engine drives while an update, a fallback or a held ``START`` is pending
or running, and while its frame module or a frame in flight is not done. A
``START`` that the registers pass in the cycle an update begins is held in the
engine and runs when the update has ended, ahead of any update still
waiting. An entry's read waits until the engine leaves the
table's read port free, which takes a few cycles at most. ``bdc_regs_servo``
holds the servo's registers. Both answer their register group through
``bdc_regs_answer`` one cycle after the access.

Assertions
----------

Each module ends with its assertions: known control inputs, requests and
offers held until taken (an offer is withdrawn only when the ring stops, and
is then reported as not sent), no frame read while none is offered, no tag
response without a request, exactly one answer to each HOLD request with its
own identifier, no node result from a stale frame, no update begun while
another runs, no conversion while one is in progress, no more frames in flight than entries, node
results inside the table, no write of the table by the computation outside
the computing state, settings in range at the start of a computation, no
measurement done across a change of ``epoch``, and a single grant at the
allocation arbiter.

Verification
------------

The testbench (``dv/unit/dc_engine``) plays the tracker, the acyclic gate,
both transmit muxes, the ring and the return processor around the engine. Its
nodes have oscillators spread over ±100 ppm and forward and return times of
500 to 700 ns and 250 to 350 ns, and the segments are 5 to 400 ns long. The
nodes whose index is 2 modulo 4 have local times that wrap modulo 2^32 between
the two latches of round 3, and a test fails if fewer than three latch pairs
wrapped. An independent model in double precision takes the latched values
and the main device's timestamps and computes the delays with the exact
ratio of the two baselines. Every segment and path delay of the DC node
window is checked against the model (within 1/16 ns) and against the true
delay, each node's DELAY, OFFSET and HOLD against what was written, and each
node's system time at the instant of the time read. The main device's time
is the simulation time plus the steps made so far. A step takes a new epoch
and leaves the maps invalid for 150 cycles. Every failure must log
``ERR_DC_FAILED`` with the reason of ``DC_STATUS`` in ``TAG``, and every
record of a lost HOLD frame ``TAG`` 1.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``dc_exact``
     - 12 nodes, 16 rounds, latches in whole ns, no jitter, then the time
       datagram forms and a servo sample from a returned system copy
   * - ``dc_precise``
     - 20 nodes, 16 rounds, 8 ns timestamp quantization and ±2 ns of cable
       jitter, the ±3 ns target
   * - ``dc_long``
     - 256 nodes, one round
   * - ``dc_short``
     - 2 nodes, 16 rounds, quantized
   * - ``dc_lost``
     - the S latch frame of round 1 is lost, reason 1
   * - ``dc_silent``
     - node 4 does not answer its read, reason 2
   * - ``dc_abort``
     - ``ABORT`` while reading round 1 gives reason 4, and a new ``START``
       then measures the ring
   * - ``dc_broken``
     - broken mode during the reads gives reason 3 and no time datagrams
   * - ``dc_check``
     - block check of good copies and of copies with a wrong length, a wrong
       command and a wrong O, with and without time datagrams
   * - ``dc_break``
     - 10 nodes measured, then a break in segment 4: the S copy at NOP until
       nodes 5 to 10 hold their path from S, node 1 to 4 unchanged, then the
       healing query
   * - ``dc_break_first``
     - 6 nodes, a break in segment 0: every node rewritten, node 1 with HOLD,
       the servo held until then, the source datagram in the S copy
   * - ``dc_heal``
     - 10 nodes, a break in segment 4 healed to normal mode: HOLD in nodes 5
       to 10 alone before the ports open, a measurement with ``PATH_CHANGE``
       and a 2^24 ns baseline while ``LOG2_BASELINE`` is 26, then nodes 5 to
       10 with their path from P, a new OFFSET and HOLD clear, nodes 1 to 4
       untouched with ``PATH_DELAY`` still equal to their DELAY
   * - ``dc_heal_reversed``
     - 10 nodes, a break in segment 6 healed to reversed mode: HOLD in nodes 1
       to 6, the S copy with the main time and without the source until node
       1 is written, then nodes 1 to 6 with their path from S and node 1
       held; then a break in segment 3 of the reversed ring, with nodes 1 to
       3 written their path from P
   * - ``dc_heal_return``
     - the reversed healing of 8 nodes, then a return: HOLD in every node,
       the P copy at NOP until every node has its path from P with HOLD clear
   * - ``dc_heal_retry``
     - the first two latch frames of a healing lost, the third attempt
       measures
   * - ``dc_heal_fallback``
     - every attempt of a healing loses its first latch frame: after the
       fourth the held nodes get their present path, a new OFFSET and HOLD
       clear, reason 1, and the reference time is still sent
   * - ``dc_heal_abort``
     - ``ABORT`` during a healing to reversed mode: fallback writes, reason 4
   * - ``dc_heal_break``
     - a break in segment 6 during a healing of segment 3: reason 3, nodes 7
       and 8 their path from S, nodes 4 to 6 read again with their path from
       P and a new OFFSET, no HOLD left
   * - ``dc_heal_fallback_lost``
     - every attempt loses its first latch frame and the fallback its first
       time read: the error is logged, the fallback is tried again and gives
       the held nodes their present path, a new OFFSET and HOLD clear, and a
       ``START`` then measures the ring
   * - ``dc_heal_return_retry``
     - a healing to reversed mode loses its first latch frame, and the return
       is asked for in the cycle of the loss: the retry measures, the return's
       HOLD follows, and the return writes every node its path from P
   * - ``dc_heal_hold_lost``
     - the first HOLD frame of a healing is lost: the range is sent again and
       the healing completes
   * - ``dc_hold_failed``
     - every HOLD frame of a healing is lost: four sendings, four errors, an
       answer with ``ok`` clear, and no healing measurement
   * - ``dc_heal_fallback_release``
     - every attempt of a healing and every time read of its fallback are
       lost: four tries, then the held nodes have their present path, HOLD
       clear and their old OFFSET
   * - ``dc_heal_break_moved``
     - a break in segment 2 during a healing of segment 3, whose position is
       given as 5 and moves to 2 while the writes of nodes 6 to 8 run: nodes
       3 to 8 their path from S, no near-side fallback, no HOLD left
   * - ``dc_heal_break_moved_far``
     - a break in segment 5 during a healing of segment 3, whose position is
       given as 7 and moves to 5 during the fallback of nodes 4 to 7: nodes
       6 to 8 their path from S, nodes 4 and 5 a new OFFSET and their path
       from P, no HOLD left
   * - ``dc_heal_break_near_again``
     - a break in segment 2 during a healing of segment 3, then the healing
       of segment 2 to normal mode: nodes 3 to 8 held and written, nodes 1
       and 2 neither held nor written
   * - ``dc_heal_release_lost``
     - as ``dc_heal_fallback_release``, with the first frame of the release
       lost before it reaches a node: the range is written again and every
       held node is released
   * - ``dc_heal_first``
     - 6 nodes, a break in segment 0 healed to reversed mode: no node held,
       read or written by the healing, then a return
   * - ``dc_heal_break_closed``
     - a break during a healing of segment 3 is found closed before its
       position: reason 3, then nodes 4 to 8 read again with their path from
       P, a new OFFSET and HOLD clear
   * - ``dc_heal_stale``
     - 50 nodes, the first read pass of a healing has a short datagram in
       each of its four frames in flight: exactly one retry, then the
       healing measures
   * - ``dc_withdraw``
     - the ring stops while a frame waits at the gate: the offer is
       withdrawn, reason 1, and a ``START`` once the ring runs again
       measures it
   * - ``dc_start_busy``
     - a ``START`` during the writes of a return: ``BUSY`` while they run,
       and the measurement after them
   * - ``dc_reversed_start``
     - a ``START`` in reversed mode: no read on P, every node's delay of its
       path from S, its time at its time read and HOLD in node 1 alone
   * - ``dc_read_overlap``
     - 256 nodes, four rounds, the returns held back to come in pairs, the
       second started 0 to 13 cycles late in turn, so that read frames are
       built while earlier results update the table at every phase
   * - ``dc_window_writes``
     - 40 nodes measured and a break in segment 25, with the DC node window
       read every other cycle while the engine writes nodes: every node's
       DELAY and OFFSET as in the window and the model
   * - ``dc_heal_break_gate``
     - as ``dc_heal_break``, with a read frame of the healing held at the
       gate when the break comes and sent after the position is known: no
       node result outside a measurement, and the same writes
   * - ``dc_step_rounds``
     - 8 nodes, 4 rounds, a step of -73,860 ns while the P latch frame of
       round 1 is on the ring: reason 5, ``RING_DC``, no node written, then a
       ``START`` measures the ring in the new time
   * - ``dc_step_rate``
     - as ``dc_step_rounds``, with a step of +2,505,382,454 ns during the
       wait for the rate frame
   * - ``dc_heal_step``
     - 8 nodes, a break in segment 3 healed to normal mode, with a step of
       +150,000 ns while the P latch frame of round 1 of the first attempt
       is on the ring: the attempt fails, the next starts from round 0 and
       measures, and nodes 4 to 8 get their new path and an OFFSET in the
       new time

Measured figures
----------------

From ``make test`` with the tests named, under Verilator. The delay target is
±3 ns after 16 rounds.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Measured
     - Test
   * - worst segment against the true delay, seeds 1 to 3
     - 1.735 ns
     - ``dc_precise``
   * - worst segment against the model, seeds 1 to 3
     - 0.0021 ns
     - ``dc_precise``
   * - worst node time at the time read, seeds 1 to 3
     - 7.5 ns
     - ``dc_precise``
   * - worst segment against the model, 256 nodes
     - 0.0050 ns
     - ``dc_long``

Acyclic DMA
===========

``bdc_dma`` moves acyclic and mailbox frames between system memory and the
rings. It fetches descriptors and buffers through the AXI4 manager port into
eight shared 2 KiB slots, hands each frame to the acyclic gate of its ring,
takes the returned copy back into the slot, writes the datagram area back over
the buffer and writes the completion. The descriptor format, the order of the
transfers and the outcomes are those of "Interface", section DMA descriptors.
The block has one instance, in ``bdc_top``, beside the register group
``bdc_regs_dma``.

The unit runs on the core clock with the core reset. A valid/ready pair
transfers on a cycle with both high, and a sender holds its valid and payload
until the transfer, except for the frame offered to a ring (see Ring side).

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Role
   * - ``bdc_dma``
     - descriptor fetch, ring pointers, counters and status, and the wiring
       of the stages below
   * - ``bdc_dma_entries``
     - the eight descriptor entries and the slot state, written by every
       stage, and the matching of retirements to entries
   * - ``bdc_dma_assign``
     - descriptor check, and the slot stage in index order: the check
       against ``RING_GAP`` and the grant of a slot
   * - ``bdc_dma_gate``
     - the gate queue of each ring, the frame offered to the ring, the
       gate-wait timer and the order of mailbox frames
   * - ``bdc_dma_complete``
     - write-backs and completions in index order, the completion words,
       the write engine and the error records
   * - ``bdc_dma_read``
     - read address and read data channels: descriptor reads, buffer bursts,
       the burst tracker and the placement of buffer beats into slot lines
   * - ``bdc_dma_slots``
     - the slot memory behind ``bdc_ram_sp`` (1,024 lines of 128 bits), its
       arbiter and the frame words for the transmit muxes
   * - ``bdc_dma_return``
     - one per ring: matches a returned copy to its slot by tag, walks its
       datagrams for the WKCs, and writes it into the slot or merges it with
       the copy already there
   * - ``bdc_dma_stamp``
     - one per ring: converts the SFD counts of a frame's launch reports and
       of its returned copy into system time through the time maps
   * - ``bdc_dma_write``
     - write address, data and response channels: write-back bursts from a
       slot and the completion write
   * - ``bdc_regs_dma``
     - the DMA register group of "Interface", section DMA

Descriptor flow
---------------

Each descriptor between ``DMA_HEAD`` and ``DMA_FETCH`` has an entry, the
entry of index i being i mod 8. Fetching stops when eight entries are in use,
when ``ENABLE`` is clear, when the DMA is halted or when ``DMA_FETCH`` equals
``DMA_TAIL``. A descriptor read is two beats at ``DMA_BASE`` + 64i. The entry
address is formed over two cycles from ``DMA_BASE`` and ``DMA_FETCH``, so
fetches are at least four cycles apart.

Entries then pass three stages, each in index order.

1. Slot. A descriptor that is malformed or whose read failed is passed by.
   While its ring is running, a frame whose wire time plus ``RING_GUARD``
   exceeds ``RING_GAP`` is rejected as ``TOO_LONG``. Any other descriptor
   waits for a free slot, with its ring holding fewer than six, and for the
   buffer reader. The check and the decision take one cycle each, and a
   waiting descriptor repeats both, so a change of ``RING_GAP`` is seen.
2. Gate. Once its buffer is in the slot, the frame joins the gate queue of its
   ring. The head of the queue is offered to the ring unless it is a mailbox
   frame and an earlier mailbox frame of that ring has no result yet.
3. Completion. The head entry waits for its result. A returned frame is first
   written back, then every entry gets its completion write. ``DMA_HEAD``
   advances on the response to the completion write.

A slot is freed when the result of its frame is known. For a returned frame
that is after the last response of the write-back, because the write-back
reads the slot. A frame that retires lost while one of its copies is being
written keeps its slot until that copy's last line is in, so that the next
frame of the slot is not overwritten.

Slot memory
-----------

Slot s holds lines 128s to 128s + 127. Byte k of the frame is byte k of the
slot, so buffer byte j lands at slot byte 22 + j and each 16-byte beat is
split over two lines. The reader keeps the last six bytes of a beat for the
next line and writes a final line after the last beat. The 22 header bytes are
not stored. They are formed when a transmit mux reads a word, from the ring's
MAC addresses and ``RING_ETHERTYPE`` and from the tag given at release, with hop count zero, C and F clear and cycle number zero. Bytes from
22 + ``LENGTH`` up to the 60-byte minimum read as zero.

The memory port serves, in order of priority, the transmit muxes, the
returns of ring 0 and ring 1 (line writes, and the line reads of a merge),
buffer lines and write-back lines. A mux word takes one access. The write-back needs ⌈``LENGTH``/16⌉ + 1 line reads.

A returned copy is written into its slot from its first byte, four words to a
line, and its header bytes are overwritten with it. This holds for the first
copy of a frame and for a complete copy (``complete`` set in the return
information, hop count N), which replaces a partial copy written before it.
A copy that arrives after a complete one is dropped.

A second partial copy is merged by the rule of "Interface", section Merging
copies. Whether a datagram's input part is skipped, written or ORed depends on
both WKCs, and the WKC of a datagram follows its data. The return processor
therefore passes such a copy twice, as it does with a cyclic copy. The first
pass has ``preview`` set, writes nothing, and leaves one flag per datagram,
set when its WKC is not zero. Each first copy leaves the same flags of its own
in the last line of its slot (line 127, which no frame reaches), written after
its data. The second pass first reads that line back, then reads each line of
the slot before writing it, so every line costs a read and a write. A byte of
an input part keeps the first copy's value, takes the second copy's or is
ORed, by the two flags of its datagram. A WKC is the sum of the two, added
byte by byte with the carry of the low byte kept for the high byte, which can
lie in the next line. Up to 128 datagrams have flags, more than a frame of
1,492 bytes can hold. The read of the first copy's flags and the lines pass
through one queue in order, so the read always follows the last write of the
first copy.

A merge stores no datagram, so no buffer per ring is needed, and the cost is
time. A second partial copy takes its word count plus two cycles a datagram
for each pass, and four to five cycles a line for its writes.

The unit reports a copy as done when its last line has been written. A
retirement names the copies the tag accepted, and the result is set once the
tag has retired and that many copies are done. The next mailbox frame of the
ring therefore waits for the second copy. A merged frame has ``MERGED`` set,
the sum of both hop counts (saturating at 511) in ``HOP``, and the sums of both
copies' WKCs in ``WKC_SUM`` and ``WKC_FIRST``. ``LENGTH_ERROR`` is set when
both copies have a nonzero WKC for a datagram whose command is ``POS_RD``,
``POS_WR`` or ``POS_RW``.

While a copy streams in, ``bdc_dma_return`` walks its datagram chain over a
window of the last four words. It stops at the first datagram that does not
lie wholly within ``LENGTH`` or that follows one with more-follows clear,
as a node does. A datagram costs two cycles in which the stream is held, so
a copy of n datagrams takes its word count plus 2n cycles.

Ring side
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``frame_valid[r]``, ``frame[r]``
     - out
     - the head of ring r's gate queue: slot, 22 + ``LENGTH`` and the
       descriptor index. The valid can fall while ``frame_ready`` is low,
       when the gate-wait limit is reached.
   * - ``frame_ready[r]``, ``release_tag[r]``
     - in
     - the gate released the frame, with its reserved tag and generation in
       the same cycle
   * - ``read_valid[p]``, ``read_ready[p]``, ``read[p]``
     - in, out, in
     - word request of the mux of port p (2r + c): slot and word index
   * - ``data_valid[p]``, ``data[p]``
     - out
     - the word, two cycles after the request is taken, in request order and
       without backpressure
   * - ``launch_valid[p]``, ``launch[p]``
     - in
     - every launch report of the mux of port p, as the tracker takes it
   * - ``return_valid[r]``, ``return_ready[r]``, ``return_word[r]``,
       ``return_tag[r]``, ``return_info[r]``
     - in, out, in
     - an accepted copy of an acyclic tag, whole, from the return processor,
       with its arrival port, SFD count, ``complete`` (hop count N) and
       ``preview`` (first of the two passes of a second partial copy)
   * - ``retire_valid[r]``, ``retire[r]``
     - in
     - the retirement of an acyclic tag as the tracker gives it
       (``retire_ready`` is always high)

A retirement is matched to its frame by ``rec.slot``, tag and generation, and
one that matches no released frame is ignored. A lost retirement, or one with
no copy returned, gives ``LOST``. Otherwise the result waits until every copy
named in ``rec.returned`` is done, whichever comes first. ``RETURNED_P`` and
``RETURNED_S`` name the ports on which the copies arrived, and ``INGRESS_NS``
is that of the first copy.

A launch report with ``launched`` set whose tag names a frame in flight gives
``EGRESS_NS``: the system time of the count after its SFD count (the first
byte after the SFD) through the transmit map, plus the port's
``PORT_TX_LATENCY``. The P copy's time replaces the S copy's, and
the S copy's is kept only while P has none. The first word of a returned copy
gives ``INGRESS_NS`` in the same way through the receive map of its arrival
port, less ``PORT_RX_LATENCY``, at the end of the count after its SFD count,
which is where the first byte after the SFD is sampled. Each ring converts one count a cycle, eight
cycles after the event, and keeps at most one waiting event of each kind,
which is enough because a frame gives at most one of each.

The gate-wait timer of a ring counts nanoseconds from the low byte of a
steady time (``bdc_steady_time``) while the head frame is offered, and
saturates at 2^32 − 1 ns. A step or load of the system time does not move the
steady time, so the wait is elapsed time whatever the steps during it. The
tick that shows a step counts 2 ns, which can only lengthen the wait, by less
than 1 ns a step. The timer restarts for every frame. The frame is rejected in
the cycle after the count exceeds ``DMA_GATE_TIMEOUT``.

Manager port
------------

Every request uses ID 0, INCR bursts of 16-byte beats, ``AxCACHE`` 0b0011 and
``AxPROT`` 0b010. Buffer bursts are at most 16 beats and end at a 4 KiB
boundary. Burst addresses advance with a 32-bit add whose carry reaches the
upper half in the next cycle, so a burst is issued at most every three cycles.
A descriptor read waits in a register of its own, and a request that has been
shown keeps the read address channel until it is taken.

Up to eight read bursts are tracked in a FIFO, and read data is taken only
while the line queue has room for a beat and the final line. Writes come from
one job at a time, a write-back or a completion. Write data of a burst follows
the handshake of its address, and at most eight write bursts are open. The
write data channel leaves from a two-beat register slice, so ``WVALID``,
``WDATA``, ``WSTRB`` and ``WLAST`` come from flops and a beat can go out in
every cycle. The
last beat of a write-back has strobes for the bytes up to ``LENGTH`` only.

Outcomes
--------

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Case
     - Result
     - Record
     - Slot
   * - error response on the descriptor read
     - ``ERROR``, 1
     - ``ERR_DMA_AXI``
     - none taken
   * - malformed descriptor
     - ``ERROR``, 2
     - ``ERR_DMA_DESCRIPTOR``
     - none taken
   * - wire time plus guard above ``RING_GAP``
     - ``REJECTED``, 1
     - ``ERR_DMA_TOO_LONG``
     - none taken
   * - error response on a buffer read
     - ``ERROR``, 3
     - ``ERR_DMA_AXI``
     - freed after the last beat
   * - gate wait above ``DMA_GATE_TIMEOUT``
     - ``REJECTED``, 2
     - ``ERR_DMA_GATE_TIMEOUT``
     - freed at once
   * - lost retirement
     - ``LOST``
     - the ring's ``ERR_LOST``
     - freed at once
   * - WKC sum below ``EXPECTED_WKC``
     - ``WKC_SHORT``
     - ``ERR_WKC_SHORT``
     - freed after the write-back
   * - error response on the write-back
     - ``ERROR``, 4
     - ``ERR_DMA_AXI``
     - freed after the write-back
   * - error response on the completion write
     - unchanged
     - a further ``ERR_DMA_AXI``
     - as for the result

Records of the DMA carry the descriptor's ring and bits [9:0] of its index,
except ``ERR_WKC_SHORT``, which carries the frame's tag as for a cyclic frame.
They are logged when the completion write starts, in index order. The
completion of a returned frame holds every field. That of a ``LOST`` frame
holds ``TAG``, ``GEN``, ``EGRESS_NS``, ``BROKEN``, ``RETURNED_P`` and
``RETURNED_S``, and those of ``REJECTED`` and ``ERROR`` hold ``DONE``,
``RESULT`` and ``DETAIL`` alone. A descriptor whose read failed raises no
``DMA_DONE``, because its ``IRQ`` flag was never read.

``HALTED`` is set when the completion of a failed descriptor has been written.
Entries fetched before then go on to their completions. ``RESTART`` clears
``HALTED`` and fetching resumes at ``DMA_FETCH``.

A ring that is disabled while it holds frames does not stop the DMA. Frames
still queued wait at its gate until they are released or reach
``DMA_GATE_TIMEOUT``, and frames in flight retire at their deadlines as
``LOST``. With ``DMA_GATE_TIMEOUT`` zero a queued frame can wait for good and
holds every later completion behind it.

A core reset clears every entry, slot and counter. The manager's valid
outputs are low from the assertion of reset, and no response of a burst issued
before the reset is expected afterwards. After the release the DMA is disabled
with ``DMA_HEAD``, ``DMA_FETCH`` and ``DMA_TAIL`` at zero, and software
rebuilds the descriptor ring.

Registers
---------

``bdc_regs_dma`` answers the group at 0x0600 on the register block's
external access port, with its done pulse one cycle after the access. It holds
``DMA_CTRL``, ``DMA_BASE``, ``DMA_SIZE``, ``DMA_TAIL`` and
``DMA_GATE_TIMEOUT``, and reads the rest from ``bdc_dma_status_t``. A write of
``DMA_SIZE`` pulses ``reset_ring``, which sets ``DMA_HEAD``, ``DMA_FETCH`` and
``DMA_TAIL`` to zero. ``RESTART`` is a one-cycle pulse. The refusals are those
of "Interface", section DMA, plus ``LOG2_ENTRIES`` outside 1 to 16, a write of
a read-only register and any word above ``DMA_ERROR_INDEX``.

Verification
------------

The unit testbench in ``dv/unit/dma`` runs ``bdc_dma`` and ``bdc_regs_dma``
against ``bdc_axi_memory_model`` with the DMA rules checked, and changes the
memory's latency, ready and valid rates every few thousand cycles. Both rings
are modelled: the gate takes frames at random and hands out reserved tags,
the muxes read each frame, from the two ports of the ring in turn, and check every byte
against the frame built from the posted buffer, and the nodes write inputs and
WKCs into every datagram they would process. Copies come back before or after
their retirement, with stray copies of unknown tags and stale retirements
mixed in. The reference computes each descriptor's result, completion bytes,
written-back buffer and error records from the descriptor and from what the
ring did, and checks them when ``DMA_HEAD`` passes the descriptor.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Content
   * - ``dma_normal``
     - 120 descriptors of 1 to 1,492 bytes on both rings, mailbox and
       interrupt flags, ``EXPECTED_WKC`` now and then above the sum, 10 %
       lost, buffers across 4 KiB boundaries
   * - ``dma_errors``
     - as above, with descriptor read errors, malformed descriptors, buffer
       read and write-back errors, completion write errors, ``TOO_LONG``
       against a random gap and guard, and gate timeouts on a ring whose gate
       closes for long spells
   * - ``dma_halt``
     - ``HALT_ON_ERROR`` set, failures from malformed descriptors, read errors
       and gate timeouts; ``DMA_FETCH`` must stand still while halted, and
       ``RESTART`` resumes
   * - ``dma_reset``
     - a core reset in mid-transfer, a register read in the first cycle
       after it, and a new descriptor ring run to completion
   * - ``dma_merge``
     - 80 descriptors, 60 % mailbox frames, with random bytes posted in the
       input parts.
       70 % of the returned frames come back in broken mode as two partial
       copies, one on each port in either order, the second passed twice as
       the return processor does, with the retirement before, between or
       after them. Each datagram is processed by the P half, the S half, both
       or neither. In half of these frames a datagram with a position command
       can be processed by both halves, and in the rest by one at most. The
       reference merges the two copies by the rule of "Interface",
       section Merging copies, and expects ``RETURNED_P``, ``RETURNED_S``,
       ``MERGED``, ``LENGTH_ERROR`` and the sum of the two hop counts. One
       frame in five has a complete copy, first (the tag retires with it
       alone) or second (it replaces the partial copy).
   * - ``dma_steps``
     - 100 descriptors with a 2,500 ns ``DMA_GATE_TIMEOUT`` and a ring whose
       gate seldom takes a frame, while the system time is stepped every
       0.6 to 3.7 µs: small steps either way, steps back of 60 to 150 µs,
       steps forward of 10 to 27 ms, and jumps to a random time below
       2^40 ns as a load gives. The testbench keeps its own elapsed time, and
       a frame that is rejected before it has waited ``DMA_GATE_TIMEOUT``, or
       released more than 100 ns after that, fails the test

They run with ``make test TEST='dma_normal dma_errors dma_halt dma_reset dma_merge dma_steps'``.
The DMA uses ID 0 alone, as "Interface" requires, so out-of-order completion
across IDs cannot arise at this port and is not tested.

Image memory and image port
===========================

Each ring has one ``bdc_image_mem``, which holds the output image and the
input image of the ring, and the block has one ``bdc_image_port``, which is
the AXI4 subordinate onto the images of both rings. The address map, the
responses and the swap rules seen at the pins are given in "Interface",
sections Process images and AXI4 image port. This page describes how the two
units meet them.

Banks
-----

Every image has two banks of 1,024 lines of 128 bits, each bank on its own
single-port RAM behind ``bdc_ram_sp``. One bank is the front and the other the
back, and a swap exchanges the roles. The logic around one pair of banks is
``bdc_image_banks``, instantiated once for each image.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Image
     - Bank
     - Client
   * - output
     - back
     - image port, reads and writes with byte strobes
   * - output
     - front
     - frame builder, reads
   * - input
     - back
     - return processor, reads and writes with byte strobes
   * - input
     - front
     - image port, reads, with the status words and counters beside them

The RAMs have no write mask, so a write whose strobes are not all set is a
read-modify-write. It reads the line, merges the strobed bytes in the next
cycle and writes the line in the cycle after that. A later request on the
same bank waits until the merged line is written.

After a core reset the control state returns to its reset values and both
banks of both images are written with zero, one line per cycle in every
bank at once, which takes 1,024 cycles. Every ready of the unit stays low
until this clear has ended, so a read returns zero before the first write.
The status words and the two counters are flops and are reset to zero.

Output swap
-----------

A commit pulse from the register block sets the commit flag. At the swap
point from the scheduler, the output image is due to swap if the flag was
set before that cycle. A commit in the cycle of the swap point waits for the
next swap point, and a commit while a commit is pending or a swap is due has
no further effect. ``commit_pending`` is high from the cycle after the
commit until the cycle after the swap, and is read as ``COMMIT_PENDING``. It
is held in a flop of its own, equal to the commit flag or the due state,
because the image port decides on it whether to refuse a write.

The swap becomes due in the cycle after the swap point, so that no input of
the unit reaches ``core_out_swap_due`` or a ready within the cycle. From then
until the swap, ``core_out_swap_due`` is high, the image port starts no new
read burst on the output image of the ring, and builder reads are held. The
swap itself takes place once the port's busy signal for the image is low,
the request queues and pipelines of both banks are empty and the copy of the
previous swap has finished. Every burst accepted before the commit therefore
lands in the old back bank, and the builder never reads a front bank that
mixes two cycles. A swap point with no commit leaves the banks as they are,
and the builder reads the same front bank again.

While ``commit_pending`` is high, the image port refuses every write burst
to the output image of the ring, so the committed back bank is not changed
between the commit and the swap. A refused burst never counts in the busy
signal, and the swap never waits for it. The swap wait is therefore set by
the bursts accepted before the commit and by the reads, as "Interface"
states under Process images.

The swap point must reach the unit at least one cycle before the builder's
first image read of the new cycle, because reads taken up to and including
the cycle of the swap point read the old front bank. The scheduler sends the
swap point from a register when it releases slot 0's lead point, and slot 0's
build request reaches the builder at least seven cycles later, after the
launch count conversion, so the first image read follows well after.

Input swap
----------

The tag tracker signals a completed cycle with ``input_swap_valid`` and the
cycle number. The unit takes it when no input swap is due, and
``input_swap_ready`` comes from flops. The swap becomes due in the cycle after
it is taken. From then until the swap, ``core_in_swap_due`` is high, the image
port starts no new burst on the input image or the status words of the ring,
and writes and reads of the return processor and status word writes are
held. They are also held in every cycle after one in which a completion was
offered and not taken, so a completion that waits for the previous swap is
covered from the moment that swap ends. The swap waits for the port's busy
signal, empty pipelines and the end of the previous copy, as the output swap
does. At the swap the front status words are loaded from the back set,
``STATUS_CYCLE`` takes the cycle number and ``INPUT_SWAPS`` increments.

The return processor must have every write of a cycle accepted before the
tracker signals that cycle's completion, and must not offer a write or a
status word of the next cycle in the cycle in which that completion is
first offered. A write taken in that cycle lands in the bank that is about
to become the front. The return processor holds the next cycle's work until
its fill cycle moves on, so this holds when the fill cycle moves no earlier
than the completion is offered. A lost frame's input areas and WKCs are
zeroed by the return processor with ordinary writes, so the unit has no
separate zero-fill request.

Status words
------------

The 64 status words of a ring are held as 16 bits each (``HOP`` and the seven
flags) in a back set, written by the return processor, and a front set, read
through the image port. The swap copies the whole back set into the front
set in one cycle, so a slot that is not written in a cycle keeps its word.
Status reads travel through the input image's front request queue without
using the RAM, which keeps them in order with the image reads of the same
burst.

Copy engine
-----------

A swap hands the new back bank the lines that were written into the old back
bank since the previous swap. Each image keeps two maps of 1,024 bits: lines
written since the swap, and lines still to be copied. At the swap the first
map becomes the second and is cleared. Each map has a summary of 32 bits, one
per word of 32 lines.

The walk takes the lowest word with its summary bit set, then the lowest line
of that word, and claims it, which clears its bit. One cycle later the
claimed line is read from the front bank, and two cycles after the read it is
written into the back bank. The walk claims one line per cycle, and a word
found empty clears its summary bit. Copy writes do not mark a line as
written.

A back-bank request to a line that is still to be copied has that line copied
ahead of the walk, and the request then proceeds. A request to a line that
has been claimed, or whose copy is between read and write, waits for that
copy. When a client and the copy both want a port, they take turns.

Image port
----------

The port takes up to four read bursts and four write bursts. ``s_axi_arready``
and ``s_axi_awready`` come from flops and depend only on the reset clear and
the number of bursts outstanding, never on the address. Each burst is
classified when it is accepted, into a queue as deep as the outstanding
limit: by its ring, by whether it reaches the output image or the input image
and status words, and by whether its type, size and length are legal. A burst
counts in the busy signal of its image from its acceptance until its last
beat has entered the image's request queue.

A write burst to an output image is refused when it is accepted in a cycle in
which ``out_commit_pending`` of its ring is high. The flag comes from the
flop in the image memory and is only stored with the burst in its queue, so
no path runs from it to a ready. A refused burst takes all of its beats from
the write data channel, sends none of them to the image, stays out of the
busy count and gets SLVERR. A write burst accepted in the cycle of the commit
itself sees the flag still low, so it is written and the swap waits for it.
Output writes are accepted again from the cycle after the swap.

A read burst accepted while the swap of its image is due belongs to the next
swap. It is marked late in its queue and counted apart, and it stays out of
the busy signal, so the due swap does not wait for it. It waits at the head of
its queue until the swap is done and joins the busy count in the first cycle
in which the swap is no longer due, so the next swap of that image waits for
it. The port keeps one generation bit per image, which flips each time the
image's swap stops being due. A late burst records the bit when it is
accepted and is held only while the bit is unchanged, so a late burst still
queued when the following swap becomes due is part of that swap. Later bursts
of the same channel wait behind a held one, as they would behind a low ready.
Write bursts are never late, because an output swap is due only while a
commit is pending and a write to the input image writes nothing.

The read engine walks one burst at a time and hands one beat per cycle to its
image, beside an order queue that records where each beat's data will come
from. Returned lines wait in one queue per ring image, sized by credits, and
the read data channel takes them in burst order. The read data pins are
driven straight from a register, and a second register takes the beat in
flight when the manager stalls. Beats in an unmapped range, and beats of a
FIXED burst, are answered by the port with zero data. The
write engine writes each beat with its strobes, limited to the beat's byte
lanes, and skips a beat whose strobes are all clear. The write response is
queued when the last beat has entered the image's queue, ahead of every later
access to that image.

Per ring, reads and writes of the output image share the image's request
queue and take turns when both are waiting. A request that is not taken keeps
its turn until it is.

Where the interface leaves the outcome open, the port does the following. A
beat in an unmapped range gets DECERR even in a FIXED burst. A burst with a
size over 16 bytes, or a WRAP burst whose length is not 2, 4, 8 or 16 beats,
is treated as a FIXED burst.

Ports of the image memory
-------------------------

The request and response structs are ``bdc_image_req_t`` and
``bdc_image_rsp_t``. Responses have no ready, and every client takes them in
request order.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - core clock and reset
   * - ``ready``
     - out
     - the clear after reset has ended
   * - ``core_out_req_valid``, ``_ready``, ``core_out_req``
     - in, out, in
     - image port access to the output back bank
   * - ``core_out_rsp_valid``, ``core_out_rsp``
     - out
     - read data of the output back bank
   * - ``core_out_busy``
     - in
     - a burst on the output image is in progress
   * - ``core_out_swap_due``
     - out
     - the output swap is due, so no new burst may start on it
   * - ``core_in_req_valid``, ``_ready``, ``core_in_req``
     - in, out, in
     - image port read of the input front bank
   * - ``core_in_req_status``
     - in
     - the read is of status line ``line`` (0 to 15), or of the counter line (16)
   * - ``core_in_rsp_valid``, ``core_in_rsp``
     - out
     - read data of the input front bank or status line
   * - ``core_in_busy``
     - in
     - a burst on the input image or status words is in progress
   * - ``core_in_swap_due``
     - out
     - the input swap is due, so no new burst may start on it
   * - ``builder_req_valid``, ``_ready``, ``builder_req``
     - in, out, in
     - builder read of the output front bank
   * - ``builder_rsp_valid``, ``builder_rsp``
     - out
     - builder read data
   * - ``return_req_valid``, ``_ready``, ``return_req``
     - in, out, in
     - return processor access to the input back bank
   * - ``return_rsp_valid``, ``return_rsp``
     - out
     - return processor read data
   * - ``status_valid``, ``_ready``, ``status_slot``, ``status``
     - in, out, in, in
     - status word write into the back set
   * - ``commit``
     - in
     - ``RING_OUTPUT_COMMIT`` pulse
   * - ``commit_pending``
     - out
     - ``COMMIT_PENDING``, from a flop, also to the image port
   * - ``output_swap_valid``, ``output_swap``
     - in
     - swap point pulse from the scheduler
   * - ``output_bank``, ``input_bank``
     - out
     - ``OUTPUT_BANK`` and ``INPUT_BANK``, the front banks
   * - ``output_copy_busy``, ``input_copy_busy``
     - out
     - a copy is in progress
   * - ``input_swap_valid``, ``_ready``, ``input_swap``
     - in, out, in
     - cycle completion with its cycle number
   * - ``input_cycle``, ``input_swaps``
     - out
     - ``RING_INPUT_CYCLE`` and ``RING_INPUT_SWAPS``

Ports of the image port
-----------------------

The AXI4 signals are those of "Interface", section AXI4 image port. The ring
side has one set of the signals below per ring, indexed by ring.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``image_ready``
     - in
     - ``ready`` of each ring's image memory
   * - ``out_req_valid``, ``_ready``, ``out_req``
     - out, in, out
     - to ``core_out_req``
   * - ``out_rsp_valid``, ``out_rsp``
     - in
     - from ``core_out_rsp``
   * - ``out_busy``, ``out_swap_due``
     - out, in
     - to ``core_out_busy``, from ``core_out_swap_due``
   * - ``out_commit_pending``
     - in
     - from ``commit_pending``, refuses output writes
   * - ``in_req_valid``, ``_ready``, ``in_req``, ``in_req_status``
     - out, in, out, out
     - to ``core_in_req``
   * - ``in_rsp_valid``, ``in_rsp``
     - in
     - from ``core_in_rsp``
   * - ``in_busy``, ``in_swap_due``
     - out, in
     - to ``core_in_busy``, from ``core_in_swap_due``

Latency and bandwidth
---------------------

Cycles are core cycles. The measured figures come from ``make test`` with the
image tests, whose testbench prints them.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Quantity
     - Figure
   * - builder read, request taken to response
     - 3 cycles without a waiting copy, at most 5 measured (image_directed,
       image_random, image_short)
   * - builder wait for ready outside a swap
     - at most 1 cycle, by the turns, and 1 measured
   * - builder bandwidth while a copy runs
     - at least one line every two cycles (3.84 GB/s), twice the builder's
       32 bits per cycle
   * - return processor read, taken to response
     - 3 cycles on a copied line, at most 15 measured, and the testbench
       fails above 32
   * - partial write
     - three cycles of the back bank
   * - copy of 1,024 lines
     - 1,027 cycles (2.14 µs) with no client, 2,051 cycles (4.27 µs)
       measured with the builder reading every cycle (image_directed)
   * - copy bound
     - 2,128 cycles, checked by an assertion
   * - image port, full-width INCR bursts
     - one beat per cycle in each direction when reads and writes go to
       different RAMs
   * - first transfer after reset
     - about 1,026 edges after the release, checked against 1,100

Assertions
----------

``bdc_image_banks`` checks that requests are held until taken, that no bank
is accessed in the cycle of its swap, that no client reaches a line before
its copy, that a copy write and a merged write never meet, that no line is
copied twice at once and that a copy ends within 2,128 cycles.
``bdc_image_mem`` checks the swap handshakes, that no return, status or
builder request is taken while its swap is held and that ``commit_pending``
equals the commit flag or the due state. ``bdc_image_port`` checks the busy
counts, that no burst starts on an image whose swap is due, that an output
swap is due only while a commit is pending, that no output write joins the
busy count while a commit is pending, the outstanding limits, that every
accepted burst finds room in its queue and that no ready is high before the
images are cleared. Its write engine checks that a refused burst sends no
request to an image and is never answered OKAY.

Tests
-----

The testbench (``dv/unit/image``) drives both units together and compares
every read, builder line, return line, status word and response with its own
model of the images, written from "Interface". The model refuses an output
write taken while ``COMMIT_PENDING`` of its ring was high, before the edge of
acceptance. A write taken in the cycle of the commit may go either way, so
the model applies its data only once its response shows which, and the
testbench holds that ring's swap points until then.

``image_directed`` adds these cases of the commit rule on ring 0: writes of
every size and strobe pattern while a commit is pending, with reads of the
output image beside them and writes to ring 1 that must be taken; a full read
of the back bank afterwards; four refused bursts held in their write data
while the swap takes place; a stream of single-line writes across the swap;
and one write put up at each of the five cycles from two before the commit to
two after it. After each swap the builder reads every line of the front bank,
so the frames of the committed cycle are checked to carry exactly the
committed data. ``image_random`` and ``image_short`` meet the same rule at
random, with commits and swap points on timers, and each test requires at
least ten refused writes and ten output reads while a commit was pending.

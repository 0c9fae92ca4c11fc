Receive path
============

Each ring receives its returns through three units. One ``bdc_rx_buffer`` per
port stores every frame that the MAC delivers and passes on only those that
ended with a good FCS. ``bdc_return_proc`` serves the buffers of both ports
of its ring, checks each copy against its tag and its slot's descriptors,
writes the inputs and WKCs into the input image and writes the frame status
words. The tag tracker holds the tag records that the return processor reads
and updates.

Every unit runs on the core clock ``clk`` with the asynchronous reset
``rst_n``. A valid/ready pair transfers on a cycle with both high, and the
sender holds its valid and payload until the transfer. A port marked "pulse"
is high for one cycle and has no ready.

Receive buffer
--------------

The buffer is one single-port RAM of ``Cfg.rx_buffer_bytes`` (64 KiB, 16,384
words) behind ``bdc_ram_sp``, used as a ring of frames. A frame is written
from its first word, two words after the end of the frame before it. When its
end word arrives with a clean status, the two words in front of it are
written with its length, status and forwarded flag and with its SFD count,
and the frame is then released to its queue. A frame that fails is never
released, and the write pointer returns to its start.

The MAC side is never stalled. ``mac_ready`` is high from the first cycle
after reset, and a word is written in the cycle it arrives. The two header
writes of a frame and every read wait for a cycle without a MAC word, so the
buffer needs two idle cycles between the ends of frames. The line rate leaves
about 75.

Queues
~~~~~~

The main queue holds the stored frames in arrival order. Each frame whose
fieldbus header has F set (bit 14 of bytes 18-19) also has its start address
pushed into the forwarded queue, a FIFO of 1,024 entries. The head of each
queue is read from the two header words of its frame and shown with
``bdc_rx_desc_t``: the word address of the frame's first word, its length in
bytes, its status and its SFD count.

The return processor can serve the forwarded queue while the main head
waits. A frame with F set that reaches the main head is never shown there.
It waits until the forwarded queue has popped it, and is then passed over,
which frees its space. Space is therefore freed in arrival order, by pops of
the main queue and by the passing of served forwarded frames.

The reader pops a head only after it has issued the last read of that frame.
A pop of the main queue frees the frame's space in the next cycle. A pop of
the forwarded queue frees nothing until the main queue passes the frame.

Arrival reports
~~~~~~~~~~~~~~~

When a frame is released to its queue and its tag word names the buffer's
ring, the buffer pulses ``arrival_valid`` with ``bdc_arrival_t`` (the tag
word, the cycle number of bytes 20-21, the hop count of bytes 16-17 and F)
to the tag tracker and the redundancy manager. A frame shorter than 24 bytes
is not reported. Forwarded returns are reported like any other frame, with
the first index and the last-piece mark of their piece field in byte 11. Releases are at least two cycles
apart, so the pulses are too.

Drops
~~~~~

Each frame that is not stored is reported once, two cycles after its end
word, because every MAC word is registered before it is used.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Frame
     - Report
   * - any bit of its status set
     - error record with the first failing check in the order of "Interface",
       section Error log, and a ``EVENT_TRUNCATED`` event with the port's
       copy unless a reset window is open; tag zero
   * - clean, EtherType other than ``ethertype``
     - ``foreign_drop`` pulse, no record
   * - clean, found the buffer full
     - ``ERR_BUFFER_FULL`` with the tag of bytes 14-15 when they arrived, and
       the whole tag word on the ``full`` port for the return processor
   * - started while ``port_enable`` was low
     - the error record of a failing status only, with no event and no
       ``foreign_drop``

``port_enable`` is registered and read with the first word of each frame, so
a frame is dropped whole or kept whole. The MAC has counted such a frame
already, and the buffer still logs its failing checks. A frame that starts
before the bit is cleared is kept.

A frame finds the buffer full when one of its words, or the two header words
with its first word, does not fit. It is dropped even if space is freed
before its end. The ``full`` port holds four tags. A tag that finds it full
is lost and only the error record remains.

Reset windows
~~~~~~~~~~~~~

A receive reset leaves the cable intact, so the buffer keeps the returns that
it spoils from counting as a break. ``reset_quiet`` is set while
``port_ready`` is low, and stays set until ``timeout_ns`` plus 4,096 ns have
passed since ``port_ready`` was last seen low. The window is a wait in
elapsed time, so it is counted in steady time (``bdc_steady_time``, fed from
``now_low_ns`` and ``epoch``), which a step or load of the system time does
not move. A step inside the window therefore neither ends nor holds it, and
each step makes it close less than 1 ns later. The window opens again at
every reset of the core. While it is set, a failed frame logs
its error record but raises no event. The ring masks the tracker's missing
return of a copy expected on the port with the same signal, because a copy
expected during the reset is lost at a deadline that can lie up to one normal
timeout after the port is ready again. The margin covers the tracker's delay
in reporting a head that falls due together with others.

A transmit reset cuts off the copy on the wire, which then returns truncated
on an intact ring within one round trip. A second window of the same form
follows ``tx_ready`` in place of ``port_ready``. While it is open, a failed
frame also logs its record and raises no event. The tag of a failed frame
cannot be trusted, so the window covers every truncated return rather than
the cut copy alone. It leaves the missing returns and ``reset_quiet`` alone,
because a cut copy is no longer expected once its launch report reaches the
tracker. ``tx_ready`` is the MAC's own flag without the time map, so that a
time step does not open the window. It falls at the second or third core
edge after the transmit reset asserts and rises at the 37th to 39th core edge
after the MAC's transmit reset is released ("MAC", Latencies). The window
opens at the second core edge after ``tx_ready`` falls, so a failed frame
whose last word is taken at that edge or later raises no event. It closes in
the same way as the receive window after ``tx_ready`` rises.

Ports
~~~~~

=============================  =====  =============================================
Port                           Dir    Use
=============================  =====  =============================================
``port``                       in     port number, for records and events
``ethertype``                  in     the ring's EtherType
``port_ready``                 in     receive domain of the port ready, with its
                                      time map valid
``tx_ready``                   in     transmit domain of both ports of the ring
                                      ready
``port_enable``                in     the port's ``PORT_ENABLE`` bit
``now_low_ns``                 in     low 32 bits of the system time
``epoch``                      in     step epoch of the time base
``timeout_ns``                 in     ``RING_TIMEOUT_NORMAL``
``reset_quiet``                out    receive reset window open
``mac_valid/ready/word``       in     MAC receive words, ``bdc_mac_rx_t``
``main_valid``, ``main_head``  out    head of the main queue, ``bdc_rx_desc_t``
``main_pop``                   in     pop the main head
``forward_valid``,             out    head of the forwarded queue
``forward_head``
``forward_pop``                in     pop the forwarded head
``read_valid/ready/address``   in     word read, word address
``read_data_valid``,           out    read data, one cycle after the transfer
``read_data``
``full_valid/ready/tag``       out    tags of copies dropped on a full buffer
``arrival_valid``,             out    frame of the ring released, pulse,
``arrival``                           ``bdc_arrival_t``
``event_valid``,               out    truncated returns, pulse, ``bdc_event_t``
``event_record``
``error_valid``,               out    error records, pulse, ``bdc_error_t``
``error_record``
``foreign_drop``               out    frame of a foreign EtherType dropped, pulse
=============================  =====  =============================================

Error records leave ``time_ns`` at zero, because the error log stamps the
time.

Reset
~~~~~

A reset empties both queues and the buffer. Every port is low in reset, and
``mac_ready`` and ``read_ready`` rise at the first rising edge after the
release, so the first transfer is taken at the second. Words that arrive
after the release inside a frame that started before it are dropped until the
next start of frame.

Verification
~~~~~~~~~~~~

``bdc_rx_buffer_tb`` (``make test TEST=rx_buffer``) drives frames of 60 to
1,514 bytes into a buffer of 8 KiB, so that it fills and wraps often, with
failing, foreign and forwarded frames mixed in. Two readers with random
backpressure check every byte, length and SFD count of both queues against
the frames sent. A model of the space in use, freed in arrival order, decides
which frames must be stored and which must be dropped, exactly when no reader
runs. Phases cover the forwarded queue served while the main head waits, 80
frames on a disabled port, which must be dropped with only the records of
their failing checks, a full buffer, and a reset with frames stored and one in progress, followed by
a word and a read in the first cycle that the ports allow. A cycle watchdog
ends a hung run.

Known limits
~~~~~~~~~~~~

- MAC words that arrive back to back for a whole frame block the head
  fetches and the reads of the return processor until the frame ends. The
  testbench runs at up to four times the line rate.

Return processor
----------------

The return processor takes one copy at a time through four stages: header,
lookup, check and update. The header stage reads the first six words of a
queue head. The lookup stage asks the tracker for the copy's tag record. The
check stage reads a cyclic copy twice, 32 bits a cycle. The first pass checks
its datagram headers and area length against the descriptors and writes
nothing. The second pass, which follows only a clean first pass, streams the
datagrams into the input image. The update stage reports the copy to the
tracker. While one copy is checked, the header of the next is read.

Queues
~~~~~~

The four queue heads (main and forwarded of P, main and forwarded of S) are
served round robin. A queue whose frame is in one of the stages is passed
over until its head is popped. A cyclic copy (C set) whose cycle number is
later than the cycle being filled is held at its head, and the queue is
passed over until the fill cycle reaches it. The comparison is made on the
low 16 bits, and a copy up to 2^15 cycles ahead counts as later. Every other
copy goes on to the lookup. A copy with the other ring's number is dropped at
the header stage with ``ERR_UNKNOWN_TAG``.

A home copy, one at the head of a main queue that came back on the port it
was launched from (copy bit equal to the arrival port) with F clear and a hop
count below N, is looked up whatever its cycle. When its record expects that
copy alone and ``forward_open`` is set for the other port, the copy is caught:
it is passed whole on the ``catch`` port and handed to forwarding by an update
with ``forwarded`` set, and it writes nothing. The forwarder holds one caught
copy at a time, so when ``catch_free`` is low at the lookup the copy is put
back instead: its update changes nothing, and its queue is held until
``catch_free`` is set, when the copy is picked and looked up again. Only that
queue waits, so the other port's returns go on. A home copy that is not caught
and whose cycle is later than the fill cycle is put back in the same way, and
its queue is held as above. Any other home copy is checked like every copy.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Copy
     - Record
     - Outcome
   * - tag not in flight
     - ``ERR_UNKNOWN_TAG``
     - dropped, counted in ``copy_dropped``
   * - tag in flight with another generation
     - ``ERR_STALE_GEN``
     - dropped, counted
   * - cycle number older than the fill cycle, or other than the record's
     - ``ERR_STALE_GEN``
     - dropped, counted
   * - copy not expected, or already returned
     - none
     - dropped, counted
   * - length other than max(60, 22 + area length)
     - ``ERR_LENGTH``
     - dropped, nothing written, frame flagged ``LENGTH_ERROR``
   * - datagram header other than the descriptor's
     - ``ERR_STRUCTURE``
     - dropped, nothing written, frame flagged ``LENGTH_ERROR``
   * - area length other than the descriptors' sum, or for a piece the sum
       of the descriptors it holds
     - ``ERR_LENGTH``
     - dropped, nothing written, frame flagged ``LENGTH_ERROR``
   * - piece whose first index is not the one its record expects
     - ``ERR_STALE_GEN``
     - dropped, nothing written, frame left to retire ``LOST``
   * - a position datagram counted by both copies
     - ``ERR_STRUCTURE``
     - accepted and merged, ``LENGTH_ERROR``

The system frame (slot 0) starts with the block area that the builder puts
ahead of slot 0's descriptors. The builder reports its layout per cycle
(``block_record``), and ``bdc_dc_engine_check`` inside the return processor
keeps the last 32. When the slot of a system copy is read, the checker gives
the block area's length for the copy's cycle, the first pass checks the
descriptors from byte 22 plus that length, and the checker walks the block
area in the same pass. A block area other than the one sent drops the copy
with ``ERR_STRUCTURE``. A copy of a cycle that the checker does not know is
checked as one without a block area. The second pass of an accepted system
copy with a block area passes that area on ``sys_return`` (frame word 5 to the
word with its last byte, no ready) with the copy's ``bdc_dc_return_t``, for
the DC engine and the redundancy manager.

A datagram header matches when its command, address, output length and
input length are those of its descriptor, its more-follows flag is set on
every datagram but the last, and its reserved bits are zero. A dropped copy is
not counted in ``copy_dropped``, takes no copy bit and clears its arrival mark
in the tracker (``unarrive``). Its frame keeps the data of its other copy, if
one is accepted, and otherwise retires lost at its deadline. The cycle
number is compared because the generation alone lets a stale copy through
(see "Tag protocol", section Decisions).

A copy of a DC engine or acyclic frame is passed whole, one
``bdc_word_t`` a cycle with ``sof``, ``eof`` and ``bytes``, to the
``dc`` or ``acyclic`` port with its tag and a ``bdc_dc_return_t`` (arrival
port, hop count, SFD count, epoch and cycle of the record, F), which hold for
the whole frame. On the ``acyclic`` port ``complete`` marks a copy with hop
count N. A copy that is neither the first of its frame nor complete is passed
twice, the first time with ``preview`` set, because the DMA needs its WKCs
before its data to merge it. Its head is popped after the second pass. A
caught copy leaves the same way on the ``catch`` port with
``bdc_catch_t``. Its ``time_dgs`` is set for a cyclic slot 0 frame whose byte
22 holds ``REF_TIME`` or ``NOP``.

Pieces
~~~~~~

A caught cyclic copy whose time on the wire plus ``RING_GUARD`` exceeds
``RING_GAP`` is forwarded in pieces ("Architecture", Forwarding in pieces).
The return processor passes it whole on the ``catch`` port as before, with
``cuttable`` set in ``bdc_catch_t`` for a cyclic frame other than the system
frame, and ``bdc_return_pieces`` cuts it (see Forwarder).

A returned frame with F set carries its first index f and its last-piece
mark L in byte 11 ("Fieldbus protocol", Pieces). Its datagrams are checked
from byte 22 against the descriptors f, f + 1 and on of the slot, in the bank
recorded for the tag, and its area length against the sum of those it holds.
The check passes take the descriptors from f to the slot's last, and the
datagrams of a piece must end exactly at the end of its area. The last piece
must also end with the slot's last descriptor. A piece that does not fails
the length check, and one whose datagram headers differ from the descriptors
(the more-follows flag included, which a piece keeps as it returned) fails
the structure check. The second pass writes each datagram into the same input
area, by the same rules, as the same datagram of a whole forwarded copy. The
frame's flags are kept over its pieces, so a WKC shortfall in an earlier
piece still flags the frame.

The update of a piece carries f, L and the number of datagrams it holds. The
tracker takes the piece only when f is the index it expects, and answers
through the lookup record, so a piece whose f is not the expected one is
dropped without writing, counted as stale, and leaves the frame to retire
``LOST``.

Writes
~~~~~~

The input part of a datagram and its WKC are contiguous both in the frame and
in the image (``IN_OFFSET`` to ``IN_OFFSET`` + ``IN_LEN`` + 1), so the check
stage moves them as one run of bytes. Runs are gathered into 128-bit lines
with byte strobes. The first copy of a frame, and a copy with hop count N,
write their lines. A second partial copy ORs its input bytes into the line,
which takes a read of the line first, unless the first copy's WKC of that
datagram was zero, in which case it writes. The WKC written by a second copy
is the sum of both, taken from a table of first-copy WKCs kept per
descriptor. An OR with a zero input part is the same as skipping the
datagram, because inputs are sent as zero.

A frame's status word and the zero bytes of a lost frame are written when
the tracker retires its tag. Only cyclic retirements are taken here. An
acyclic one is passed on ``acyclic_retire`` with a valid/ready pair, and a DC
engine one on ``dc_retire`` as a pulse. A retirement of a later cycle than the fill
cycle is kept in a table of 32 cycles by 64 slots and carried out when its
cycle becomes the fill cycle.

Status word
~~~~~~~~~~~

The return processor keeps, per tag, the ports on which copies were
accepted, ``MERGED``, ``LENGTH_ERROR``, ``WKC_SHORT`` and the hop count, and
writes them into the status word at retirement.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value at retirement
   * - ``RETURNED_P``, ``RETURNED_S``
     - a copy was accepted on that port
   * - ``LOST``
     - the tag retired at its deadline with a copy expected
   * - ``NOT_LAUNCHED``
     - the tag retired with no copy expected, or the frame was refused a tag
       or a deadline entry
   * - ``MERGED``
     - a second partial copy was merged into the first
   * - ``LENGTH_ERROR``
     - a copy dropped for its length or structure, a position datagram
       counted by both copies, or a copy dropped on a full buffer
   * - ``WKC_SHORT``
     - the copy that completed the frame left a datagram's WKC below
       ``EXPECTED_WKC``
   * - ``HOP``
     - the first copy's hop count, the sum for a merged frame, the complete
       copy's for a frame completed after a partial copy
   * - ``OVERTAKEN``
     - the frame was handed to forwarding (the record's ``forwarded``), or it
       was sent on S alone with its launch time in the window of the last
       return to P (``overtake_valid``, ``overtake_from``, ``overtake_span``
       from the redundancy manager); never on a lost frame

Forwarder
~~~~~~~~~

``bdc_return_pieces`` sits between the return processor's ``catch`` port and
the acyclic arbiter. It stores one caught copy whole in a ``bdc_ram_1r1w`` of
512 words, which frees the receive buffer at hand-off, and offers it to the
arbiter with the same word stream and ``bdc_catch_t``, whole or one piece at
a time. ``store_free`` is set while the store holds no frame, and the return
processor passes a caught copy only then. The next caught copy waits at the
head of its receive buffer queue until the last piece of the frame before it
has been issued, the frame is given up, or it is dropped.

A frame is cut when ``cuttable`` is set, the frame is not a system frame and
its wire time plus ``guard_ns`` exceeds ``gap_ns``. The unit then walks the
datagram chain in the store, three cycles a datagram, and keeps each
datagram's end offset, up to 128 datagrams. A chain that does not end with
the area is sent whole. For each piece it takes the room of the port the
frame leaves by (``room_ns``, from that port's transmit mux, refreshed every
cycle), and walks the ends from the piece's first datagram, one a cycle, for
as long as the piece with its framing and a 40-byte margin fits the room.
The piece is built from the store as it streams: the header words with the
piece's area length, then the datagrams from byte 22, shifted by the piece's
start, and zero padding to 60 bytes. Two store reads make one word, which is
far faster than the port can send. ``first`` and ``more`` go with the piece
to the arbiter, which passes them to the tracker's ``start`` and the mux's
piece field.

The offer is taken by the arbiter (``out_sent``, the word goes to a mux) or
drained. A drained piece gives up the rest of its frame. A frame that can
never be forwarded is dropped at once (see "Architecture", Forwarding in
pieces), and a piece that finds no room for a slow cycle, counted in fast
cycles like the arbiter's wait, gives up the rest of its frame. Both waits
are counted by one module, ``bdc_fast_cycle_wait``, which marks the time when
the wait starts, adds ``fast_cycle_ns`` to the mark each time that much has
passed, and reports the wait over once ``slow_multiple`` fast cycles (at
least one) have been counted.

==========================  =====  ===============================================
Port                        Dir    Use
==========================  =====  ===============================================
``enable``                  in     ring enable; a waiting frame is given up when low
``now_low_ns``              in     low half of the system time
``fast_cycle_ns``           in     fast cycle length, for the wait of a piece
``slow_multiple``           in     fast cycles a slow cycle
``gap_ns``, ``guard_ns``    in     ``RING_GAP`` and ``RING_GUARD``
``room_valid``,             in     room of each port before its next cyclic launch,
``room_ns``                        from its transmit mux
``in_valid/ready/word``     in     caught copy, ``bdc_word_t``
``in_info``                 in     ``bdc_catch_t``, valid with the first word
``store_free``              out    the store holds no frame
``out_valid/ready/word``    out    whole frame or piece, to the acyclic arbiter
``out_info``                out    ``bdc_catch_t`` of the piece
``out_sent``                in     the word taken leaves by a port, not drained
==========================  =====  ===============================================

Contract with the tag tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The return processor and the tracker exchange the package's lookup, update
and retire structs. Every port is valid/ready except the lookup response.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Rule
   * - ``lookup_valid/ready/lookup``
     - out
     - tag and generation of a copy; at most one lookup outstanding
   * - ``lookup_rsp_valid/lookup_rsp``
     - in
     - exactly one response per accepted lookup, one cycle or more after it;
       ``valid`` when the tag is in flight with that generation, ``live``
       when it is in flight at all, and the record while it is in flight
   * - ``update_valid/ready/update``
     - out
     - exactly one update per lookup, in lookup order; ``returned`` holds
       the copy's bit when the copy was accepted and is zero when it was
       dropped; ``complete`` is set for a copy with hop count N, and for a
       piece only for the last one; ``forwarded`` for a caught copy;
       ``unarrive`` holds the copy's bit for a caught copy and one dropped for
       its length or structure; ``piece``, ``first`` and ``datagrams`` for a
       returned piece
   * - ``retire_valid/ready/retire``
     - in
     - every retirement of a cyclic frame, in the order they happen; ``lost``
       for a deadline, and a frame with no copy expected counts as not
       launched
   * - ``fill_cycle``
     - in
     - number of the oldest cycle that has not completed
   * - ``drained``
     - out
     - nothing of the fill cycle is left in the return processor; from a
       flop, and low in the cycle after each high cycle

The lookup reads the record as it stands after every update accepted in
an earlier cycle (the tracker answers exactly one cycle later). The tracker retires a tag when it accepts an update that
completes it, so its retirement follows the update.

The return processor sends a lookup only when its check stage is empty or
hands its copy to the update stage in that cycle, and never while a copy of
the same tag is in the check or update stage. The tracker never retires a
tag at its deadline between accepting a lookup for it and accepting the
matching update. These are the two interlocks of "Tag protocol", section
Record pipeline, and no bypass is used.

A cycle completes only when the tracker has retired all its frames, the
return processor has taken every retirement of it and ``drained`` is high.
``drained`` is computed from the state of the cycle before and drops for one
cycle after each high cycle, so that a swap taken on a high cycle has moved
``fill_cycle`` before ``drained`` can rise again. This keeps ``fill_cycle``
off every output path.
A retirement may come up to 31 cycles ahead of the fill cycle, which covers
the 32 cycles that the tracker counts.

Events and records
~~~~~~~~~~~~~~~~~~

An accepted or caught copy raises up to three redundancy events, which leave
one a cycle on ``event_valid`` in this order: ``EVENT_WRONG_PORT`` when it
returned on the port it was launched from (a forwarded copy never does),
``EVENT_SHORT_HOP`` when its hop count is below N, and ``EVENT_WKC_SHORT``
when it completed a frame from partial copies with a WKC below
``EXPECTED_WKC``. ``port`` is the arrival port. The update of the next copy
waits until they have left. Every accepted or caught copy is also reported on
``seen_valid`` with ``bdc_copy_seen_t`` (copy bit, arrival port, hop count,
F, the record's ``broken``, ``dual`` when the record expects both copies,
and ``complete``), from which the redundancy manager takes the break position
and finds a closed ring. An accepted copy is reported at its update, and a
caught copy as soon as the lookup catches it, because it may wait long for a
gap on the other port before its update. When both fall in one cycle the
caught copy's report follows a cycle later.

The two ports' full-buffer tags are taken in turns, one port a cycle. A
taken tag is held a cycle in a register before it marks its tag and
generation for ``LENGTH_ERROR``. A retirement taken in that cycle matches the
held tag, and when the held tag and a copy dropped for its length or
structure name one tag in the same cycle, the later generation is kept.
``error_valid`` has three sources: the update stage (checks of a copy), the
retirements (``ERR_WKC_SHORT``) and the header stage (a copy of the other
ring). ``ERR_LOST`` is not logged here. ``copy_dropped`` pulses once for
every dropped copy, and ``hops_valid`` with ``hops`` for every copy accepted
on S from a frame launched in normal mode.

Ports
~~~~~

===============================  =====  ===========================================
Port                             Dir    Use
===============================  =====  ===========================================
``ring``, ``node_count``         in     ring index and N
``fill_cycle``                   in     oldest incomplete cycle, from the tracker
``forward_open``                 in     ports that can take a caught frame
``main_*``, ``forward_*``        both   queue heads and pops of both buffers, P
                                        then S
``read_*``                       both   word reads of both buffers
``full_*``                       both   tags dropped on a full buffer
``lookup_*``, ``update_*``,      both   tag tracker, see the contract above
``retire_*``
``acyclic_retire_*``             out    retirements of acyclic frames, valid/ready
``dc_retire_*``                  out    retirements of DC engine frames, pulse
``table_read_*``                 out    slot and descriptor reads, valid/ready
``table_data_*``                 in     read data one cycle after the transfer
``image_req_*``                  out    input back bank lines, valid/ready
``image_rsp_*``                  in     line reads, in order, no ready
``status_*``                     out    status word of a slot, valid/ready
``dc_*``, ``acyclic_*``          out    whole frames with their tag and
                                        ``bdc_dc_return_t``
``catch_*``                      out    caught copies, whole, ``bdc_catch_t``
``catch_free``                   in     the forwarder holds no caught copy
``block_record_*``               in     block layout of each system frame
``sys_return_*``                 out    block area of accepted system copies
``seen_valid``, ``seen``         out    copies accepted or caught, pulse
``event_*``                      out    redundancy events, pulse
``error_valid``,                 out    three records, pulse
``error_record``
``copy_dropped``                 out    pulse per dropped copy
``hops_valid``, ``hops``         out    hop count of a normal-mode return on S
``drained``                      out    nothing of the fill cycle left
===============================  =====  ===========================================

Every memory sits behind the RAM wrapper: the per-tag flags (1,024 x 14),
the first-copy WKCs (1,024 x 16) and the pending retirements (2,048 x 4).

Verification
~~~~~~~~~~~~

``bdc_return_proc_tb`` (``make test TEST=return_proc``) runs the return
processor with two real receive buffers of 4 KiB and behavioural models of
the tracker, the table and the input image written from "Interface" and this
page. Frames of eight slots with random descriptors are returned as the
nodes would return them, and every image byte and status word is compared
at each cycle completion with a model of the merge rules of "Interface",
section Merging copies. The copies cover good returns, bad FCS, wrong tag,
stale generation, another cycle number, the other ring, wrong length, bad
structure, a position datagram counted by both copies, WKC shortfall, two
partial copies merged in both orders, a complete copy after a partial one, a
late copy after completion, lost and not launched frames, and forwarded
returns, and one DC engine frame checked word by word on its port. Phases
hold a later cycle at the head of S while P completes the
fill cycle, serve the forwarded queue past a held main head, catch a home
copy of P that first waits for a busy forwarder while every copy of S is
accepted, fill the buffer of S until copies are dropped, and reset with copies in flight and a
retirement offered from the release. A copy with a wrong length or bad
structure must write nothing, and its frame retires lost with
``LENGTH_ERROR``. The tracker model reports a lookup of a tag that is held, a
lookup of a later cycle other than of a home copy, and an update out of
order. The image is compared at each completion, which the testbench takes
only in a cycle with ``drained`` high. Every ready has random backpressure
except ``acyclic_ready``, and a cycle watchdog ends a hung run. The image
model also fails a request that changes before it is taken.

``bdc_rx_buffer_tb`` also checks that every stored frame of the buffer's
ring is reported once, in order, with its tag word, cycle number and hop
count. It drops ``port_ready`` in mid-traffic and sends failed frames while
the port is not ready and while the window is still open, which must log
their records without an event, and after the window, which must raise one.
It checks that the window closes between the timeout plus the margin and
24 ns later, after that receive reset, after power-up and after a reset in
mid-frame. It then drops ``tx_ready`` at the falling edge that drives the
end word of a failed frame, which must raise an event, and later one edge
earlier, which must not. Failed frames while the transmitters are not ready,
and one whose end word is taken just before the timeout plus the margin after
``tx_ready`` rises, must log their records without an event and leave
``reset_quiet`` clear. One whose end word is taken just after the timeout
plus the margin plus 24 ns must raise an event. Each window is then opened
twice more, with a step of the time 1 µs after the port or the transmitters
are ready again, once back by 76,533 ns and once forward by 5 ms. Every
window must stay open, and close, by the same rules in elapsed time as
without the step.

Known limits
~~~~~~~~~~~~

- A cyclic copy is read from its buffer twice, which doubles the read time
  of the return processor. At 32 bits a cycle the two passes of a 1,514-byte
  frame take about 760 cycles (1.6 µs), against 12 µs on the wire.
- The unit testbench catches one copy, which first waits at its head while
  ``catch_free`` is low and the copies of S are accepted. Two caught copies
  in a row run only at the top level, and ``top_break_pieces`` on seed 1
  catches two copies per ring without ever finding the forwarder busy, so
  no top-level test puts a caught copy back.
- The unit testbench gives no block layout, so the block check and
  ``sys_return`` run only at the top level and in the checker's own test
  (``make test TEST=dc_check``).
- Two slots whose descriptor ranges overlap share the first-copy WKCs.
- No test sends an acyclic frame.


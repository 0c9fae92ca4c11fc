Register block
==============

``bdc_regs`` is the AXI4-Lite subordinate of the block. It holds the
configuration and status registers of "Interface", section Register map, the
error log and the interrupt controller, and it reaches each ring's frame table
through the table port of ``bdc_sched``. Every register lives in the core
domain. The block is split into one module per register group under a common
access engine.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``bdc_regs``
     - AXI4-Lite channels, access engine, group decode, interrupt causes
   * - ``bdc_regs_global``
     - identification, ``BDC_CONTROL``, ``BDC_STATUS``, ``BDC_SCRATCH``, port
       latencies, effective link and its change detection
   * - ``bdc_regs_time``
     - time snapshot, load, step, rate and epoch
   * - ``bdc_regs_irq``
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``IRQ_FORCE``, ``IRQ_PENDING`` and the
       ``irq`` output
   * - ``bdc_regs_error_log``
     - the error log FIFO, ``ERR_COUNT``, ``ERR_DROPPED`` and ``ERR_CTRL``
   * - ``bdc_regs_ring``
     - one per ring: ring settings and status, slot and descriptor windows,
       port statistics, the enable check and the table clear after reset

Access pipeline
---------------

The write address, write data and read address are each captured in a holding
register. A channel's ready is low while its holding register is full, and
the register is freed when the response of that access is taken, so one write
and one read are in progress at most. All readies stay low until
``init_done`` is set, which is 1,024 core cycles after the core reset is
released and after both rings have cleared their tables.

One access engine executes the accesses one at a time. When a write and a
read are both waiting, the engine alternates between them. Each access takes
these steps, each ending in a register:

1. The engine takes the access and its address.
2. The address is decoded into one group. An address outside every group, or
   a write with a clear byte strobe, is answered with SLVERR at this step and
   reaches no group.
3. The group executes the access in the cycle it is addressed and registers
   its read value, its refusal flag and a done pulse. Most groups answer in
   one cycle. A time command, a table window access and the ring enable check
   take longer (see below).
4. The engine selects the answering group's registered value into
   ``s_axil_rdata`` and raises ``s_axil_bvalid`` or ``s_axil_rvalid``.

Each group's read mux is registered, and so is the group select, so no path
is longer than a 32-bit compare. A refused access returns zero data with
SLVERR and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Held in the engine until
   * - any other register
     - the group's done pulse in the cycle after it was addressed
   * - ``TIME_CMD`` with ``LOAD`` or ``STEP``
     - eight cycles have passed, by which the time base has published the new
       time and epoch
   * - slot or descriptor read
     - the table read through the scheduler's port has returned
   * - slot or descriptor write
     - the entry has been read, merged with the written word and written back
   * - ``RING_CTRL`` setting ``ENABLE``
     - the enable check has finished

An assertion in ``bdc_regs`` fails when one access holds the engine for 120
cycles. An access that waits behind another is not covered by it. Its
response bound of 128 cycles rests on the enable check being the longest
access, with 16 multiply steps and 64 slot reads.

A write to one word of a slot or descriptor leaves the other words of the
entry as they were, because the table port writes whole entries. The engine
is the only writer of the table, so the read and the write of one update
cannot be separated by another write.

Ring enable check
~~~~~~~~~~~~~~~~~

A write that sets ``ENABLE`` of a disabled ring starts a check before the bit
is set. The slow cycle length is formed from ``RING_FAST_CYCLE`` and
``RING_SLOW_MULTIPLE`` by shift and add, one bit of the multiple per cycle,
and any carry past 32 bits counts as too long. Every slot is then read, and
the write is refused when slot 0 is not valid or a valid slot's offset is not
below the length of its class. The ranges of the settings are compared
continuously into registered flags. A failed check answers SLVERR and leaves
the ring disabled.

Table clear
~~~~~~~~~~~

After the core reset each ring group writes zero into its 64 slots and 512
descriptors through the table port, one entry per cycle, which takes 576
cycles. The register port stays closed until both rings have finished.

Error log
---------

Every unit that logs errors has its own record input, a valid bit and a
``bdc_error_t``, and the registers add one input per port for the fall of
the effective link. Any number of inputs can be valid in one cycle.

The records of one cycle are registered, and in the next cycle each valid
record is given a rank, the number of valid records from lower-numbered
inputs. Record i is written to entry write pointer + rank(i), all in the same
cycle, and its time is the system time of that cycle. The room is the depth
(32) less the records held, plus one when ``ERR_POP`` removes a record in the
same cycle. Records whose rank is at or above the room are dropped, which is
the only way a record is lost. The dropped records are added to
``ERR_DROPPED`` (saturating at 0xFFFF), set ``OVERFLOW`` and raise
``ERROR_OVERFLOW``. Every record, kept or dropped, raises ``ERROR``. The order
of records of one cycle is the input order, which "Interface" leaves free.

``FLUSH`` empties the log, and the records that arrive in the same cycle are
kept. ``CLEAR_OVERFLOW`` in a cycle that drops a record leaves ``OVERFLOW``
set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Records
   * - ring r, P and S
     - ``ERR_TX_LATE`` and ``ERR_TX_ABORTED`` from the transmit mux reports
   * - port p
     - ``ERR_LINK_DOWN`` when the effective link falls

Interrupts
----------

A cause is a one-cycle pulse. ``IRQ_STATUS`` takes its new value as the old
value less the bits cleared by a write, ORed with the causes and the bits of
``IRQ_FORCE``, so a cause in the cycle of its clear leaves the bit set. The
``irq`` output is a register of ``IRQ_STATUS`` and ``IRQ_ENABLE`` and follows
a change one cycle later.

Implemented groups
------------------

The groups of the units present in this build are implemented. The others
answer every access with SLVERR, as unmapped addresses do, because storage
with no effect would mislead software.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Group
     - State
     - Notes
   * - identification, global control, port latencies
     - implemented
     - ``PORT_ENABLE`` gates the effective link only, because the MAC has no
       enable input yet. The latencies are held but used by no unit yet.
   * - time base
     - implemented
     - ``TIME_RATE`` is always writable, because no servo exists to own it.
   * - interrupts
     - implemented
     - the DC engine, DMA, servo and latch causes are never raised
   * - error log
     - implemented
     - see Error log
   * - ring settings and status
     - implemented
     - see below
   * - slot and descriptor windows
     - implemented
     - the table is plain, see below
   * - port statistics
     - implemented
     - read from the MAC counters, cleared by ``RING_STATS_CLEAR``
   * - servo (0x0200)
     - SLVERR
     - unit not built
   * - sync and latch (0x0300)
     - SLVERR
     - unit not built
   * - DMA (0x0600)
     - SLVERR
     - unit not built
   * - ring redundancy (0x0080) and DC engine (0x00C0)
     - SLVERR
     - units not built
   * - DC node window (0x1000)
     - SLVERR
     - unit not built

The table of each ring is plain: the slot and descriptor windows read and
write the one bank that the scheduler runs from, so an edit takes effect at
once. ``RING_TABLE_COMMIT`` performs no check and no swap. It is answered
with OKAY and raises the ring's ``TABLE`` cause at once, as a commit whose
``BUSY`` has cleared. ``RING_TABLE_STATUS`` reads zero apart from the bits the
scheduler reports, and ``RING_GAP`` reads 0xFFFFFFFF.

The ring status and counters come from the ring as levels and one-cycle
events (``bdc_ring_status_t``). The registers keep ``RING_INPUT_SWAPS``,
``RING_INPUT_CYCLE``, ``RING_FRAMES_LOST``, ``RING_NOT_LAUNCHED`` and
``RING_DROPPED`` from those events, so a clear and an event in the same cycle
leave a count of one. ``RUNNING`` is set by the first build request after
``ENABLE``. The redundancy manager has not joined the ring, so the mode and
break position fields stay zero. ``RING_OUTPUT_COMMIT`` is passed to the ring
as a pulse.

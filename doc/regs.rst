Register block
==============

``bdc_regs`` is the AXI4-Lite subordinate of the block. It decodes every
address of "Interface", section Register map, holds the configuration and
status registers of the block and of each ring, the error log and the
interrupt controller, and reaches each ring's frame table through the table
port of ``bdc_sched``. The groups of the DMA, servo, sync and latch unit,
redundancy manager and DC engine sit beside their units and answer through
the external group port. Every register lives in the core domain.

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
       table commit and status, port statistics, the enable check and the
       table clear after reset
   * - ``bdc_regs_sync``
     - ``SYNC_*`` and ``LATCH_*`` of the sync and latch unit, in ``bdc_top``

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
access, with 16 multiply steps and 64 slot reads, and on every external group
answering within 100 cycles.

External groups
~~~~~~~~~~~~~~~

The groups of other units are indexed by ``REG_EXT_*`` of ``bdc_pkg`` and
share one access port, which ``bdc_top`` wires to each unit's group module.
The parameter ``EXT_PRESENT`` names the groups that are connected, and the
addresses of any other group are unmapped. The block connects all nine, and
``EXT_PRESENT`` and the count of error inputs (``ERROR_INPUTS``) default to
the block's values, ``REG_EXT_PRESENT`` and ``REG_ERROR_INPUTS`` of
``bdc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 26 20 30 24

   * - Index
     - Group
     - Addresses
     - Word offset
   * - ``REG_EXT_SERVO``
     - servo
     - 0x0200 to 0x02FF
     - [5:0]
   * - ``REG_EXT_SYNC``
     - sync and latch
     - 0x0300 to 0x03FF
     - [5:0]
   * - ``REG_EXT_DMA``
     - DMA
     - 0x0600 to 0x06FF
     - [5:0]
   * - ``REG_EXT_RED`` + r
     - redundancy
     - ring base + 0x080 to 0x0BF
     - [3:0]
   * - ``REG_EXT_DC`` + r
     - DC engine
     - ring base + 0x0C0 to 0x0FF
     - [3:0]
   * - ``REG_EXT_DC_NODE`` + r
     - DC node window
     - ring base + 0x1000 to 0x1FFF
     - [9:0]

``ext_access_valid`` is a one-cycle pulse per access with the write flag,
the word offset from the group base and the write data. The group answers
with exactly one ``ext_done`` pulse, at least one cycle later, with its read
data and its refusal flag, and the read data are zero on a refusal or a
write. A group refuses an address of its window that holds no register, a
write to a register whose fields are all read-only, and a write that a rule of
"Interface" refuses. The strobe check is made before any group is addressed.
``bdc_regs_answer`` registers a group's answer one cycle after its access from
the group's refusal flag and read value, and asserts the rules above. The DMA,
redundancy, sync, interrupt, servo and DC engine groups answer through it.
The DC node window answers when the node table has returned the entry, and
the other groups register their answer themselves.

Units raise their interrupt causes on ``unit_cause``, by the bit numbers
``IRQ_*`` of ``bdc_pkg``, and the break and healed causes of a ring are also
taken from the ring status. Their error records join the inputs of the error
log.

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

Table commit
~~~~~~~~~~~~

A write of ``COMMIT`` to ``RING_TABLE_COMMIT`` sends a commit request through
the table port and is answered once the scheduler has taken it, and a commit
while ``BUSY`` is set is refused. The scheduler checks the shadow, swaps the
banks and copies the new active bank back ("Ring transmit path", section
Commit). ``RING_TABLE_STATUS`` and ``RING_GAP`` are read from the ring status,
and the end of a commit or its rejection raises the ring's ``TABLE`` cause.
Slot and descriptor accesses reach the shadow bank, and the enable check reads
the active bank.

Table clear
~~~~~~~~~~~

After the core reset each ring group zeroes the 64 slots and 512
descriptors of both banks through the table port, one slot and one
descriptor of one bank per request, which takes 1,024 cycles. The register
port stays closed until both rings have finished, which is at most a few
cycles after the 1,024 cycles of the block's own clear.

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
   * - ring r
     - the records of the ring's units, each from its own input
   * - DMA, DC engine of ring r, redundancy manager of ring r
     - one input each, tied off while the unit is not connected
   * - port p
     - ``ERR_LINK_DOWN`` when the effective link falls

Interrupts
----------

A cause is a one-cycle pulse. ``IRQ_STATUS`` takes its new value as the old
value less the bits cleared by a write, ORed with the causes and the bits of
``IRQ_FORCE``, so a cause in the cycle of its clear leaves the bit set. The
``irq`` output is a register of ``IRQ_STATUS`` and ``IRQ_ENABLE`` and follows
a change one cycle later.

Groups
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Group
     - Notes
   * - identification, global control, port latencies
     - ``PORT_ENABLE`` gates the effective link, and the receive buffer of
       the port drops the frames that start while its bit is clear.
   * - time base
     - ``TIME_RATE`` reads the rate that the time base applies after its
       clamp, and a write to it is refused while ``SERVO_CTRL.ENABLE`` is
       set.
   * - interrupts
     - every cause of "Interface", section Interrupts
   * - error log
     - see Error log
   * - ring settings and status, slot and descriptor windows, statistics
     - see Table commit
   * - sync and latch
     - ``bdc_regs_sync``, one cycle per access; a write of ``LATCH_STATUS``
       is a one-cycle clear mask to the unit
   * - servo, DMA, redundancy, DC engine, DC node window
     - external groups of their units, unmapped while their unit is not
       connected

The ring status and counters come from the ring as levels and one-cycle
events (``bdc_ring_status_t``). The registers keep ``RING_INPUT_SWAPS``,
``RING_INPUT_CYCLE``, ``RING_FRAMES_LOST``, ``RING_NOT_LAUNCHED`` and
``RING_DROPPED`` from those events, so a clear and an event in the same cycle
leave a count of one. ``RUNNING`` is set by the first build request after
``ENABLE``. ``RING_OUTPUT_COMMIT`` is passed to the ring as a pulse.

Interface
=========

Barito-DC is seen from outside as four GMII ports, three AXI ports, four sync
outputs, four latch inputs and one interrupt. Software configures the block and
reads its status through the AXI4-Lite register port. The application cores
reach the process images of both rings through the AXI4 subordinate port. The
block fetches acyclic frames from system memory and writes them back through
the AXI4 manager port. This page defines everything that can be observed at
these pins. The wire format of frames and the registers of the nodes are given
in "Fieldbus protocol", and the units behind the pins in "Architecture".

Ring r (0 or 1) uses GMII port 2r as its primary port (P) and port 2r+1 as its
secondary port (S). Throughout this page p is a port number (0 to 3), r a ring
number and k = 2r+i the number of sync output or latch input i of ring r.
System time is a 64-bit count of nanoseconds with a 32-bit fraction, and every
time in a register is system time unless stated otherwise.

Ports
-----

Clocks and resets
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz (period 25/12 ns)
   * - ``rst_n``
     - in
     - 1
     - core reset
   * - ``gmii_tx_clk``
     - in
     - 1
     - transmit clock, 125 MHz, shared by the four transmitters
   * - ``gmii_tx_rst_n``
     - in
     - 1
     - transmit domain reset
   * - ``gmii_rx_clk[3:0]``
     - in
     - 4
     - receive clock of port p, 125 MHz from its PHY
   * - ``gmii_rx_rst_n[3:0]``
     - in
     - 4
     - receive domain reset of port p

Every reset is active low. It is asserted asynchronously and released
synchronously to its own clock inside the block.

GMII
~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 14 48

   * - Port
     - Dir
     - Width
     - Domain
     - Meaning
   * - ``gmii_txd[3:0][7:0]``
     - out
     - 4 x 8
     - transmit
     - transmit data of port p
   * - ``gmii_tx_en[3:0]``
     - out
     - 4
     - transmit
     - transmit enable of port p
   * - ``gmii_tx_er[3:0]``
     - out
     - 4
     - transmit
     - transmit error of port p
   * - ``gmii_rxd[3:0][7:0]``
     - in
     - 4 x 8
     - receive p
     - receive data of port p
   * - ``gmii_rx_dv[3:0]``
     - in
     - 4
     - receive p
     - receive data valid of port p
   * - ``gmii_rx_er[3:0]``
     - in
     - 4
     - receive p
     - receive error of port p
   * - ``link_up[3:0]``
     - in
     - 4
     - asynchronous
     - link status of port p from its PHY, high when the link is up

The pins keep the timing of IEEE 802.3 clause 35 at the block's edge. The
transmit outputs are valid at least 2.5 ns before and held at least 0.5 ns
after each rising edge of ``gmii_tx_clk``. The receive inputs of port p need
only the 2.0 ns setup and 0 ns hold before and after each rising edge of
``gmii_rx_clk[p]`` that the clause guarantees at the receiver.

.. list-table:: GMII pin timing at the block's pins, in ns
   :header-rows: 1
   :widths: 40 20 20 20

   * - Pins
     - Clock
     - Setup
     - Hold
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er`` (driven)
     - ``gmii_tx_clk``
     - 2.5
     - 0.5
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er`` (sampled)
     - ``gmii_rx_clk[p]``
     - 2.0
     - 0

AXI4-Lite register port
~~~~~~~~~~~~~~~~~~~~~~~

All signals are in the core domain. The port is a subordinate with 32-bit data
and a 16-bit byte address.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_awaddr``
     - in
     - 16
     - write address
   * - ``s_axil_awprot``
     - in
     - 3
     - write protection, ignored
   * - ``s_axil_awvalid``
     - in
     - 1
     - write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - write address ready
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_axil_wvalid``
     - in
     - 1
     - write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - write data ready
   * - ``s_axil_bresp``
     - out
     - 2
     - write response, OKAY or SLVERR
   * - ``s_axil_bvalid``
     - out
     - 1
     - write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - write response ready
   * - ``s_axil_araddr``
     - in
     - 16
     - read address
   * - ``s_axil_arprot``
     - in
     - 3
     - read protection, ignored
   * - ``s_axil_arvalid``
     - in
     - 1
     - read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - read address ready
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - read response, OKAY or SLVERR
   * - ``s_axil_rvalid``
     - out
     - 1
     - read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - read data ready

AXI4 image port
~~~~~~~~~~~~~~~

All signals are in the core domain. The port is a subordinate with 128-bit
data, a 32-bit byte address and a 4-bit ID.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awid``
     - in
     - 4
     - write ID
   * - ``s_axi_awaddr``
     - in
     - 32
     - write address
   * - ``s_axi_awlen``
     - in
     - 8
     - beats in the burst, minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - bytes per beat, as a power of two
   * - ``s_axi_awburst``
     - in
     - 2
     - burst type
   * - ``s_axi_awlock``
     - in
     - 1
     - exclusive access, treated as a normal access
   * - ``s_axi_awcache``
     - in
     - 4
     - memory type, ignored
   * - ``s_axi_awprot``
     - in
     - 3
     - protection, ignored
   * - ``s_axi_awvalid``
     - in
     - 1
     - write address valid
   * - ``s_axi_awready``
     - out
     - 1
     - write address ready
   * - ``s_axi_wdata``
     - in
     - 128
     - write data
   * - ``s_axi_wstrb``
     - in
     - 16
     - write byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - last beat of the burst
   * - ``s_axi_wvalid``
     - in
     - 1
     - write data valid
   * - ``s_axi_wready``
     - out
     - 1
     - write data ready
   * - ``s_axi_bid``
     - out
     - 4
     - response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - write response
   * - ``s_axi_bvalid``
     - out
     - 1
     - write response valid
   * - ``s_axi_bready``
     - in
     - 1
     - write response ready
   * - ``s_axi_arid``
     - in
     - 4
     - read ID
   * - ``s_axi_araddr``
     - in
     - 32
     - read address
   * - ``s_axi_arlen``
     - in
     - 8
     - beats in the burst, minus one
   * - ``s_axi_arsize``
     - in
     - 3
     - bytes per beat, as a power of two
   * - ``s_axi_arburst``
     - in
     - 2
     - burst type
   * - ``s_axi_arlock``
     - in
     - 1
     - exclusive access, treated as a normal access
   * - ``s_axi_arcache``
     - in
     - 4
     - memory type, ignored
   * - ``s_axi_arprot``
     - in
     - 3
     - protection, ignored
   * - ``s_axi_arvalid``
     - in
     - 1
     - read address valid
   * - ``s_axi_arready``
     - out
     - 1
     - read address ready
   * - ``s_axi_rid``
     - out
     - 4
     - read data ID
   * - ``s_axi_rdata``
     - out
     - 128
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - read response of the beat
   * - ``s_axi_rlast``
     - out
     - 1
     - last beat of the burst
   * - ``s_axi_rvalid``
     - out
     - 1
     - read data valid
   * - ``s_axi_rready``
     - in
     - 1
     - read data ready

AXI4 DMA port
~~~~~~~~~~~~~

All signals are in the core domain. The port is a manager with 128-bit data, a
64-bit byte address and a 4-bit ID. Its signals are those of the image port
with the prefix ``m_axi_`` and the directions reversed, except that
``m_axi_awaddr`` and ``m_axi_araddr`` are 64 bits wide.

Sync, latch and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 14 48

   * - Port
     - Dir
     - Width
     - Domain
     - Meaning
   * - ``sync_out[3:0]``
     - out
     - 4
     - core
     - bit k is sync output i of ring r, active high
   * - ``latch_in[3:0]``
     - in
     - 4
     - asynchronous
     - bit k is latch input i of ring r
   * - ``irq``
     - out
     - 1
     - core
     - interrupt, level, active high

Interface timing
----------------

GMII transmit
~~~~~~~~~~~~~

All transmit outputs change on the rising edge of ``gmii_tx_clk``. A frame is
sent as seven preamble bytes (0x55), the SFD (0xD5), the frame from its
destination address through its padding, and the four FCS bytes.
``gmii_tx_en`` is high from the first preamble byte through the last FCS byte.
Frames on one port are separated by at least 12 idle byte times (96 ns) with
``gmii_tx_en`` low. A frame shorter than 60 bytes before the FCS is padded with
zeros to 60 bytes, so the shortest frame on the wire takes 84 byte times
including preamble and gap.

``gmii_tx_er`` is low except when a frame in progress is cut short by a core
reset or a transmit underrun. The transmitter then drives ``gmii_tx_er`` high
with ``gmii_tx_en`` for one byte and drops ``gmii_tx_en`` on the next. The
frame is counted as aborted. No frame is cut short by a reset of the transmit
domain itself, because the outputs then go low at once.

The launch time of a cyclic frame is the time at which its first preamble byte
is driven. It is met on the ``gmii_tx_clk`` edge nearest to it, so the first
preamble byte starts within ±4 ns of the launch time plus the error of the
transmit time map (about 0.1 ns). The egress timestamp is the system time of
the edge that drives the first byte after the SFD, plus the port's
``PORT_TX_LATENCY``. For a cyclic frame that edge comes exactly 64 ns after
the edge of the first preamble byte.

GMII receive
~~~~~~~~~~~~

The receiver samples its inputs on the rising edge of its own
``gmii_rx_clk[p]``. A frame starts when ``gmii_rx_dv`` rises and ends when it
falls. It may begin with any number of preamble bytes from zero to seven
before the SFD. Bytes before the first 0xD5 are discarded, and a frame without
an SFD is ignored. Frames separated by a single idle byte are received
correctly.

The receiver checks each frame as follows, and a frame that fails any check
is dropped, counted and logged (see Error log).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Failing frame
   * - FCS
     - CRC-32 over destination address to FCS does not match
   * - runt
     - fewer than 64 bytes from destination address through FCS
   * - oversize
     - more than 1,518 bytes from destination address through FCS
   * - receive error
     - ``gmii_rx_er`` high in any byte while ``gmii_rx_dv`` is high
   * - overflow
     - the frame did not fit the port's FIFO or receive buffer

A frame that passes these checks but carries an EtherType other than its
ring's ``RING_ETHERTYPE`` is counted in ``FRAMES_IN`` and dropped without a
log record. ``gmii_rx_er`` while ``gmii_rx_dv`` is low is ignored. The ingress timestamp is
the system time of the ``gmii_rx_clk[p]`` edge that samples the first byte
after the SFD, minus the port's ``PORT_RX_LATENCY``.

Link status
~~~~~~~~~~~

``link_up[p]`` passes through a two-stage synchronizer in the core domain. A
level held for at least three core cycles is seen. The effective link of port p
is up while the synchronized ``link_up[p]`` is high and bit p of
``BDC_CONTROL.PORT_ENABLE`` is set. It is shown in ``BDC_STATUS.LINK`` and is
the link that the redundancy manager uses. Every change raises the ``LINK``
interrupt cause, and a fall also logs ``ERR_LINK_DOWN``. The first rise after a
core reset is a change. A reset of a GMII
domain does not change the effective link (see Resets).

AXI4-Lite
~~~~~~~~~

The port has one write and one read in progress at most. It accepts the next
write address only after the response of the previous write has been taken
(``s_axil_bvalid`` and ``s_axil_bready`` both high), and the next read address
only after the previous read data have been taken. The write address and write
data may arrive in either order or together. Address bits [1:0] are ignored.

The response comes within 128 core cycles after the access has been accepted
(write address and data both taken, or read address taken), provided the
manager holds ``s_axil_bready`` or ``s_axil_rready`` high. A write has taken
effect by the cycle in which its response becomes valid, and a read value is
sampled between the read address handshake and the cycle its response becomes
valid. The block executes at most one register access per core cycle. When a
read and a write are in progress together their order is free, as in the AXI
protocol, and a manager that needs them ordered waits for the write response
before it issues the read.

Every write must have all four byte strobes set. The response is SLVERR and
the write has no effect in these cases:

- the address is not mapped;
- any byte strobe is clear;
- every field of the register is read-only (RO);
- a rule given with the register refuses the write (a value out of range, a
  setting that is fixed while its ring is enabled, a table window that is busy).

A read of an unmapped address returns zero with SLVERR. Write-only (WO)
fields and reserved bits read as zero, and writes to reserved bits and to RO
fields of a register that also holds writable fields are ignored. Reads have
no side effect, except the two listed in Register map.

AXI4 image port
~~~~~~~~~~~~~~~

The port accepts INCR bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 or
16 beats, with any size from 1 to 16 bytes per beat. A FIXED burst gets SLVERR,
or DECERR in a range that answers DECERR, returns zero data and has no effect. A burst must not cross a 4 KiB boundary, and the outcome of
one that does is not defined. A write with narrow beats or with clear byte
strobes is carried out by read-modify-write of the 128-bit line, which the
manager sees only as latency. In a narrow read beat the byte lanes outside
the beat are not defined. The lock, cache and protection signals are
ignored, so an exclusive access gets OKAY and never EXOKAY.

Up to four read bursts and four write bursts are accepted at once. Each
channel completes its bursts in the order it accepted them, for every ID, and
the read data of two bursts are never interleaved. A write response is given
after the last beat has been written, and a read burst accepted after that
response returns the written data. Otherwise the order between a read and a
write is free, whether they have the same ID or not, as in the AXI protocol.
With full-width INCR bursts and no back-pressure the port moves one beat per
core cycle in each direction.

The responses per address range are given in Process images. A read burst
gets a response per beat. A write burst gets one response, and a write burst
of which any beat falls outside an output image writes nothing: its response
is DECERR when a beat falls into an unmapped range and SLVERR otherwise.

A swap of an image waits until every burst accepted on that image before the
swap became due has finished, and from the moment a swap is due the port
starts no new burst on that image until the swap is done. A burst accepted
while the swap is due waits in the port and belongs to the next swap, as do
the bursts accepted after it on the same channel. A burst therefore sees
exactly one bank. A manager that stalls the read data or write data of an
accepted burst delays the swap of that image. A delayed output swap can leave the first frames of
the cycle not launched, and a delayed input swap holds back the returns of
the next cycle in the receive buffers, which may then overflow. A write burst
to an output image never waits in this way, because a swap of that image is
due only while a commit is pending, and such a burst is then refused (see
Process images). Only reads of the output image, and every access to the
input image and status words, wait for the swap.

AXI4 DMA port
~~~~~~~~~~~~~

The DMA issues INCR bursts of full 16-byte beats (``AxSIZE`` 4), of 1 to 16
beats, that never cross a 4 KiB boundary. It uses ID 0 for every read and
every write, so it relies on responses in order. ``AxLOCK`` is 0, ``AxCACHE``
is 0b0011 and ``AxPROT`` is 0b010 on every request. At most eight read bursts
and eight write bursts are outstanding. Write data beats are never sent ahead
of their write address. All manager valid signals are low while the core is in
reset. The DMA's transfers are listed in DMA descriptors.

Sync outputs
~~~~~~~~~~~~

Sync output k pulses once in every fast cycle of ring r, or once in every slow
cycle when ``SYNC_CTRL.SLOW`` is set. With B the system time of the cycle
boundary, the output rises on the first core clock edge at which the system
time is at least B + ``SYNC_PHASE`` and falls on the first edge at which it is
at least B + ``SYNC_PHASE`` + ``SYNC_WIDTH``. Each edge therefore comes within
one core period (2.083 ns) after its programmed time, plus the fixed delay of
the output path. The output is low while the ring is not running, while
``SYNC_CTRL.ENABLE`` is clear, when ``SYNC_WIDTH`` is zero, and when
``SYNC_PHASE`` is not below the cycle length. A width that reaches the next
pulse holds the output high. New settings take effect at the next boundary.

After a step or load of the system time the outputs pulse in every cycle that
the ring runs on the grid of the new time (Ring settings and status), from the
boundary after the step on, and a boundary that the ring runs again is pulsed
again. A pulse of the step cycle whose rise has not come when the ring has
found that boundary is not sent. A pulse in progress at the step is neither
cut to a runt nor held high.

Latch inputs
~~~~~~~~~~~~

``latch_in[k]`` passes through a two-stage synchronizer. A level must be held
for at least three core cycles (6.25 ns) to be seen, and a shorter pulse may be
missed. An enabled edge records the nanosecond part of the system time of the
core clock edge that first samples the new level, less the synchronizer's
fixed delay. The recorded time t satisfies t_edge ≤ t ≤ t_edge + 4.17 ns,
where t_edge is the time of the edge at the pin, so the resolution is one core
period. Every input has its own rising and falling record, so edges on
several inputs in the same core cycle are all recorded, with the same time.
The record is held until software clears it (see Sync and latch).

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` is set whose bit in
``IRQ_ENABLE`` is set. It is driven from a register and follows a change of
either within two core cycles.

Resets
------

Each clock domain can be reset on its own. While the logic behind a port is in
reset, that port accepts no transfer. The outcome of a reset of one domain
alone is given below. An asynchronous FIFO between the core and a GMII domain
is flushed on both sides when either side is reset, and the frames in it are
lost.

Core reset
~~~~~~~~~~

While ``rst_n`` is low every ready output of both AXI subordinates is low,
``s_axil_bvalid``, ``s_axil_rvalid``, ``s_axi_bvalid`` and ``s_axi_rvalid``
are low, every valid and ready output of the DMA port is low, ``irq`` and
``sync_out`` are low, and the transmitters send idle. A frame in progress on a
transmitter when the core reset is asserted is cut short with ``gmii_tx_er``
as described under GMII transmit. Frames received while the core is in reset
are dropped.

Every register returns to its reset value. After release the block clears
both banks of the process images, the frame status words, both banks of the
frame tables, the DC node tables, the error log and the tag free lists, which
takes 1,024 core cycles. Both AXI subordinates keep their readies low until
this clear has ended, and accept their first transfer no later than the
1,100th rising edge of ``clk`` after ``rst_n`` rises. Both rings and the DMA
are then disabled, and nothing is transmitted until software enables a ring.

Transmit reset
~~~~~~~~~~~~~~

While ``gmii_tx_rst_n`` is low all four transmitters drive ``gmii_tx_en``,
``gmii_tx_er`` and ``gmii_txd`` low. Frames queued for the transmitters are
discarded. Every cyclic frame whose launch time falls from the assertion of
the reset until the transmit domain is ready again is not launched. Its status
word has ``NOT_LAUNCHED`` set, and it logs the record given below for its lead
point. A copy whose transmission was cut off by the reset is treated as not launched on that port,
so no copy is expected from it, and its truncated return is no break event. Acyclic frames wait at the gate while the
transmitters are in reset, and their gate-wait time keeps running.

The block tells the return of a cut copy from that of a break by time alone.
A truncated return is dated by the rising edge of ``gmii_rx_clk`` of its port
that samples its last byte on ``gmii_rxd``. A truncated return on either port
of a ring is no break event if that edge lies from 21.5 ns before the
assertion of ``gmii_tx_rst_n`` until the ring's ``RING_TIMEOUT_NORMAL`` plus
4.096 µs plus 50.5 ns after its release. It is a break event if the edge lies
30.5 ns or more before the assertion, or from ``RING_TIMEOUT_NORMAL`` plus
4.096 µs plus 81 ns after the release. In the two bands between, either
outcome may occur, depending on the phase of the clocks and on synchronizers
that resolve late. ``RING_TIMEOUT_NORMAL`` and the 4.096 µs are counted at the
rate of the system time, and a step or load of the time inside the window
neither shortens nor lengthens it. This holds for a reset of any length. A
break in that window is still detected from link status, from missing
returns, and from copies that return on their launch port or with a hop count
below N.

The transmit domain is ready no later than 256 ``gmii_tx_clk`` cycles
(2.048 µs) after ``gmii_tx_rst_n`` rises, once its time map is valid again.
``BDC_STATUS.TX_READY`` shows it. A cyclic frame whose lead point (its launch
time less ``RING_LEAD``) lies at least 2.048 µs after the release is launched
normally. A frame whose launch time falls earlier is either launched on time
or not launched, and is never launched late. When a step or load of the time
comes after the release, the lead point is compared with the release in
elapsed time, so the frames of the new grid launch normally.

A frame requested before the reset (its lead point before the assertion)
whose launch time falls after the assertion is never launched on the transmit
count that restarts after the release, because it was requested on the map
before the reset. It is not launched, however long after the release its
launch time lies, so its status word has ``NOT_LAUNCHED`` set, and each of its
copies logs ``ERR_TX_ABORTED``. A frame whose lead point lies from the
assertion until the domain is ready is not launched either and logs
``ERR_NOT_LAUNCHED``. For a lead point within 10 ns after the assertion either
of the two records may be logged.

Receive reset
~~~~~~~~~~~~~

While ``gmii_rx_rst_n[p]`` is low the receiver of port p ignores its inputs,
and the core treats the port as unable to receive. A frame that the port was
receiving is ended as truncated and logs ``ERR_RX_TRUNCATED``. Copies expected
on the port during the reset do not arrive, so their frames are lost at their
deadlines and flagged. The cable is intact, so none of this is a break event.
Launches continue on the port and the ring keeps its mode.

The block tells these returns from those of a break by time alone. A
truncated return on port p, and a missing return of a copy expected on port p,
are no break event from the assertion of ``gmii_rx_rst_n[p]`` until
``RING_TIMEOUT_NORMAL`` plus 4.096 µs after port p is ready again, and a step
or load of the time inside the window does not move its end. A break in
that window is still detected from link status, from copies that return on
their launch port or with a hop count below N, and from the other port.

Port p is ready again no later than 256 ``gmii_rx_clk[p]`` cycles (2.048 µs)
after ``gmii_rx_rst_n[p]`` rises, once its time map is valid again.
``BDC_STATUS.RX_READY`` shows it. A frame whose ``gmii_rx_dv`` rises after the
port is ready is received normally. A frame whose ``gmii_rx_dv`` rises in the
``gmii_rx_clk`` cycle before the port is ready may be received or dropped. A
frame that starts earlier, or is in progress at the release, is dropped
without a count or a log record.

A receive reset of any length, one shorter than a core cycle included, has
the outcome given above. The same holds for a transmit reset.

Register map
------------

The register port decodes a 16-bit byte address into the groups below. Every
register is 32 bits wide and aligned to four bytes. Offsets in the group
tables are relative to the group base. An address outside every listed
register is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Base
     - Size
     - Group
   * - 0x0000
     - 0x100
     - identification, global control, port latencies
   * - 0x0100
     - 0x100
     - time base
   * - 0x0200
     - 0x100
     - servo
   * - 0x0300
     - 0x100
     - sync and latch
   * - 0x0400
     - 0x100
     - interrupts
   * - 0x0500
     - 0x100
     - error log
   * - 0x0600
     - 0x100
     - DMA
   * - 0x4000
     - 0x4000
     - ring 0
   * - 0x8000
     - 0x4000
     - ring 1

The access types are RW (read and write), RO (read only), W1C (read, and write
one to clear) and WO (write only, reads as zero). Only two reads have a side
effect: a read of ``TIME_NS_LO`` takes the time snapshot, and a read of
``ERR_POP`` removes the oldest error record.

Identification and global control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``BDC_ID``
     - RO
     - 0x42444300
     - [31:0] block identifier
   * - 0x004
     - ``BDC_VERSION``
     - RO
     - 0x00010000
     - [31:16] major version, [15:0] minor version
   * - 0x008
     - ``BDC_CONFIG0``
     - RO
     - 0x20884042
     - [3:0] rings, [7:4] ports, [15:8] slots per ring, [19:16] acyclic
       slots, [23:20] outstanding DMA reads, [31:24] error log depth
   * - 0x00C
     - ``BDC_CONFIG1``
     - RO
     - 0x04000200
     - [15:0] datagram descriptors per ring, [31:16] tags per ring
   * - 0x010
     - ``BDC_CONTROL``
     - RW
     - 0x0000000F
     - [3:0] ``PORT_ENABLE``, one bit per port. A port whose bit is clear
       sends idle once any frame in progress has ended, drops what it
       receives and counts as link down. Its statistics and error records
       still count what it receives.
   * - 0x014
     - ``BDC_STATUS``
     - RO
     - 0x00000000
     - [3:0] ``LINK``, effective link state per port; [7:4] ``RX_READY``,
       receive domain p out of reset and ready; [8] ``TX_READY``, transmit
       domain out of reset and ready
   * - 0x018
     - ``BDC_SCRATCH``
     - RW
     - 0x00000000
     - [31:0] free for software, no effect
   * - 0x040 + 8p
     - ``PORT_TX_LATENCY[p]``
     - RW
     - 0x00000000
     - [23:0] added to every egress timestamp of port p, unsigned, in units
       of 1/256 ns
   * - 0x044 + 8p
     - ``PORT_RX_LATENCY[p]``
     - RW
     - 0x00000000
     - [23:0] subtracted from every ingress timestamp of port p, unsigned, in
       units of 1/256 ns

The reset values of ``BDC_CONFIG0`` and ``BDC_CONFIG1`` are those of the
default configuration. A build with another configuration reads its own
values. ``BDC_STATUS`` reads as zero only until the GMII domains are ready.

Time base
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``TIME_NS_LO``
     - RO
     - 0x00000000
     - [31:0] bits [31:0] of the nanosecond count. The read takes the
       snapshot and returns its low word.
   * - 0x004
     - ``TIME_NS_HI``
     - RO
     - 0x00000000
     - [31:0] bits [63:32] of the snapshot's nanosecond count
   * - 0x008
     - ``TIME_FRAC``
     - RO
     - 0x00000000
     - [31:0] fraction of the snapshot, in units of 2^-32 ns
   * - 0x00C
     - ``TIME_EPOCH``
     - RO
     - 0x00000000
     - [7:0] step epoch of the snapshot
   * - 0x010
     - ``TIME_LOAD_LO``
     - RW
     - 0x00000000
     - [31:0] bits [31:0] of the time to load
   * - 0x014
     - ``TIME_LOAD_HI``
     - RW
     - 0x00000000
     - [31:0] bits [63:32] of the time to load
   * - 0x018
     - ``TIME_STEP_LO``
     - RW
     - 0x00000000
     - [31:0] bits [31:0] of the step, signed, in ns
   * - 0x01C
     - ``TIME_STEP_HI``
     - RW
     - 0x00000000
     - [31:0] bits [63:32] of the step
   * - 0x020
     - ``TIME_CMD``
     - WO
     - 0x00000000
     - [0] ``LOAD``, [1] ``STEP``
   * - 0x024
     - ``TIME_RATE``
     - RW
     - 0x00000000
     - [31:0] rate correction, signed, in units of 2^-32 ns per core tick

The snapshot holds the nanosecond count, the fraction and the epoch of one
core cycle, the cycle in which the read of ``TIME_NS_LO`` is executed, and
keeps them until the next such read. Software reads ``TIME_NS_LO`` first and
then any of the other three.

The time advances every core tick by 2 ns and 357,913,941 fraction units, plus
one fraction unit on every tick on which the modulo-12 remainder, increased by
4, reaches 12 or more, plus ``TIME_RATE``. ``LOAD`` sets the nanosecond count
to ``TIME_LOAD``, and the fraction and the remainder to zero. ``STEP`` adds
``TIME_STEP`` to the nanosecond count and leaves the fraction. Either command
is applied between two ticks, before the write response, and increments the
step epoch (modulo 256). A write with both bits set is refused. A software
command and a servo step that fall on the same tick are resolved in favour of
the software command, and the servo's step is dropped.

While the servo is enabled ``TIME_RATE`` reads the servo's output and a write
to it is refused. A write of a value outside ±4,473,924 (500 ppm of the
nominal step) is refused. A new rate is added to every tick from at most four
core cycles after the write's response.

Servo
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``SERVO_CTRL``
     - RW
     - 0x00000004
     - [0] ``ENABLE``; [1] ``REF_RING``, ring whose reference node is tracked;
       [2] ``STEP_ENABLE``, allow the servo to step the time
   * - 0x004
     - ``SERVO_KP``
     - RW
     - 0x00000000
     - [15:0] ``MANTISSA``, unsigned; [21:16] ``SHIFT``
   * - 0x008
     - ``SERVO_KI``
     - RW
     - 0x00000000
     - [15:0] ``MANTISSA``, unsigned; [21:16] ``SHIFT``
   * - 0x00C
     - ``SERVO_CLAMP``
     - RW
     - 0x00444444
     - [31:0] integrator limit, unsigned, in rate units
   * - 0x010
     - ``SERVO_STEP_THRESHOLD``
     - RW
     - 0x00002710
     - [31:0] offset above which the servo steps, unsigned, in ns
   * - 0x014
     - ``SERVO_STATUS``
     - RO
     - 0x00000000
     - [0] ``RUNNING``, enabled and at least one sample taken; [1] ``HOLD``,
       no sample in the last completed cycle of the reference ring, or the
       ring's hold input asserted, and clear while ``ENABLE`` is clear;
       [2] ``SETTLING``, enabled with fewer than three samples since the
       sample history last restarted
   * - 0x018
     - ``SERVO_OFFSET``
     - RO
     - 0x00000000
     - [31:0] median offset of the last update, signed, in units of 1/256 ns
   * - 0x01C
     - ``SERVO_INTEGRATOR``
     - RO
     - 0x00000000
     - [31:0] integrator, signed, in rate units
   * - 0x020
     - ``SERVO_SAMPLES``
     - RO
     - 0x00000000
     - [31:0] samples taken
   * - 0x024
     - ``SERVO_DISCARDS``
     - RO
     - 0x00000000
     - [31:0] samples discarded because their frame was launched before the
       last step
   * - 0x028
     - ``SERVO_STEPS``
     - RO
     - 0x00000000
     - [31:0] steps applied by the servo

The servo takes at most one sample per completed cycle of the reference ring.
A sample is the reference node's time less the main device's time at the same
instant, taken modulo 2^32 ns as a signed value, in units of 1/256 ns and
saturated to 32 bits. A sample that arrives while an update is in progress or
while the ring's hold input is asserted is ignored and counted nowhere. The
DC engine asserts the hold input while the ring's system frames carry no time
datagrams, that is before a measurement has finished, after one has failed,
and while ``DC_CTRL.REF_TIME`` is clear.

The sample history restarts at a software load or step, at a step of the
servo, while the hold input is asserted, while ``ENABLE`` is clear and when
``REF_RING`` changes. The update uses e, the median of the last three samples
(or the latest sample while ``SETTLING``):

- if ``STEP_ENABLE`` is set and \|e\| exceeds ``SERVO_STEP_THRESHOLD``, the
  time is stepped by e rounded to whole ns, the integrator is cleared, the
  sample history restarts and ``SERVO_STEPS`` increments;
- otherwise the integrator becomes I + round(``KI.MANTISSA`` × e /
  2^``KI.SHIFT``), clamped to ± the smaller of ``SERVO_CLAMP`` and
  4,473,924, and the rate becomes round(``KP.MANTISSA`` × e /
  2^``KP.SHIFT``) + I, clamped to ±4,473,924.

A rounded term above 2^28 in magnitude is held at 2^28 before it is added.
Every rounding is to nearest, ties to even. A positive rate makes the main
device's time run faster. When a cycle completes without a sample the rate is
held. Changes to the gains take effect at the next update, and clearing
``ENABLE`` holds the last rate.

Sync and latch
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000 + 0x10k
     - ``SYNC_CTRL[k]``
     - RW
     - 0x00000000
     - [0] ``ENABLE``; [1] ``SLOW``, pulse once per slow cycle
   * - 0x004 + 0x10k
     - ``SYNC_PHASE[k]``
     - RW
     - 0x00000000
     - [31:0] delay of the rising edge after the cycle boundary, in ns
   * - 0x008 + 0x10k
     - ``SYNC_WIDTH[k]``
     - RW
     - 0x00000000
     - [31:0] pulse width, in ns
   * - 0x080 + 0x20k
     - ``LATCH_CTRL[k]``
     - RW
     - 0x00000000
     - [0] ``RISE``, record rising edges; [1] ``FALL``, record falling edges
   * - 0x084 + 0x20k
     - ``LATCH_STATUS[k]``
     - W1C
     - 0x00000000
     - [0] ``RISE_VALID``; [1] ``FALL_VALID``; [2] ``RISE_MISSED``, a rising
       edge came while ``RISE_VALID`` was set; [3] ``FALL_MISSED``
   * - 0x088 + 0x20k
     - ``LATCH_RISE_LO[k]``
     - RO
     - 0x00000000
     - [31:0] bits [31:0] of the rising edge time, in ns
   * - 0x08C + 0x20k
     - ``LATCH_RISE_HI[k]``
     - RO
     - 0x00000000
     - [31:0] bits [63:32] of the rising edge time
   * - 0x090 + 0x20k
     - ``LATCH_FALL_LO[k]``
     - RO
     - 0x00000000
     - [31:0] bits [31:0] of the falling edge time, in ns
   * - 0x094 + 0x20k
     - ``LATCH_FALL_HI[k]``
     - RO
     - 0x00000000
     - [31:0] bits [63:32] of the falling edge time

An enabled edge that arrives while its ``VALID`` bit is clear records its time
and sets ``VALID``. The time is then held, so the two words read together. An
edge that arrives while ``VALID`` is set is not recorded and sets ``MISSED``.
Every recorded edge raises the ``LATCH`` interrupt cause.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - one bit per cause, set by the cause
   * - 0x004
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - one bit per cause
   * - 0x008
     - ``IRQ_FORCE``
     - WO
     - 0x00000000
     - writing one sets the cause bit in ``IRQ_STATUS``
   * - 0x00C
     - ``IRQ_PENDING``
     - RO
     - 0x00000000
     - ``IRQ_STATUS`` and ``IRQ_ENABLE``

A cause sets its bit whether it is enabled or not. When a cause occurs in the
same cycle as a write that clears its bit, the bit stays set.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``RING0_CYCLE``
     - a cycle of ring 0 completes and its input image swaps
   * - 1
     - ``RING1_CYCLE``
     - the same for ring 1
   * - 2
     - ``RING0_FRAME_ERROR``
     - a completed cycle of ring 0 has a frame with ``LOST``,
       ``NOT_LAUNCHED``, ``WKC_SHORT`` or ``LENGTH_ERROR`` in its status
   * - 3
     - ``RING1_FRAME_ERROR``
     - the same for ring 1
   * - 4
     - ``RING0_BREAK``
     - ring 0 enters broken mode
   * - 5
     - ``RING1_BREAK``
     - the same for ring 1
   * - 6
     - ``RING0_HEALED``
     - ring 0 returns to normal mode
   * - 7
     - ``RING1_HEALED``
     - the same for ring 1
   * - 8
     - ``RING0_TABLE``
     - a table commit of ring 0 ends (``BUSY`` clears) or is rejected
   * - 9
     - ``RING1_TABLE``
     - the same for ring 1
   * - 10
     - ``RING0_DC``
     - the DC engine of ring 0 finishes its measurement or fails
   * - 11
     - ``RING1_DC``
     - the same for ring 1
   * - 12
     - ``LINK``
     - the effective link state of any port changes
   * - 13
     - ``ERROR``
     - an error is logged, or dropped because the log is full
   * - 14
     - ``ERROR_OVERFLOW``
     - an error record is dropped because the log is full
   * - 15
     - ``DMA_DONE``
     - a completion is written for a descriptor with its ``IRQ`` flag set
   * - 16
     - ``DMA_ERROR``
     - a descriptor completes with ``LOST``, ``REJECTED`` or ``ERROR``
   * - 17
     - ``DMA_HALTED``
     - the DMA halts on an error
   * - 18
     - ``SERVO_STEP``
     - the servo steps the time
   * - 19
     - ``SERVO_HOLD``
     - the servo enters hold
   * - 20
     - ``LATCH``
     - any latch input records an edge

Bits [31:21] are reserved.

Error log
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ERR_POP``
     - RO
     - 0x00000000
     - [7:0] ``CODE``; [9:8] ``PORT``; [12] ``RING``; [25:16] ``TAG``;
       [31] ``VALID``. The read removes the oldest record and returns it.
   * - 0x004
     - ``ERR_TIME_LO``
     - RO
     - 0x00000000
     - [31:0] bits [31:0] of the time of the record last popped, in ns
   * - 0x008
     - ``ERR_TIME_HI``
     - RO
     - 0x00000000
     - [31:0] bits [63:32] of the same time
   * - 0x00C
     - ``ERR_COUNT``
     - RO
     - 0x00000000
     - [5:0] ``COUNT``, records held (0 to 32); [16] ``OVERFLOW``, a record
       has been dropped since the last clear
   * - 0x010
     - ``ERR_DROPPED``
     - RO
     - 0x00000000
     - [15:0] records dropped since the last clear, saturating
   * - 0x014
     - ``ERR_CTRL``
     - WO
     - 0x00000000
     - [0] ``CLEAR_OVERFLOW``, clears ``OVERFLOW`` and ``ERR_DROPPED``;
       [1] ``FLUSH``, removes every record

The log is a FIFO of 32 records, each with the fields of ``bdc_error_t``. A
read of ``ERR_POP`` when the log is empty returns zero (``VALID`` clear, code
``ERR_NONE``), removes nothing and leaves ``ERR_TIME`` unchanged. Otherwise it
returns the oldest record with ``VALID`` set and copies its time into
``ERR_TIME_LO`` and ``ERR_TIME_HI``. A new record that finds the log full is
dropped, and the records already held are kept.

The time of a record is the system time at which the core logged the error. It
is never earlier than the event and is meant for ordering, not for
measurement. When several units log in the same cycle the records enter in a
fixed order that this page leaves free, and none is lost unless the log is
full. Every record raises the ``ERROR`` cause. ``PORT`` and ``TAG`` are zero
where the table below gives them no meaning.

.. list-table::
   :header-rows: 1
   :widths: 8 26 40 26

   * - Code
     - Name
     - Logged when
     - ``PORT`` and ``TAG``
   * - 0x01
     - ``ERR_RX_FCS``
     - a received frame has a bad FCS
     - port of arrival
   * - 0x02
     - ``ERR_RX_TRUNCATED``
     - a frame is cut short by a link loss, a receive reset or a receive
       FIFO flush
     - port of arrival
   * - 0x03
     - ``ERR_RX_OVERSIZE``
     - a received frame is longer than 1,518 bytes
     - port of arrival
   * - 0x04
     - ``ERR_RX_RUNT``
     - a received frame is shorter than 64 bytes
     - port of arrival
   * - 0x05
     - ``ERR_RX_OVERFLOW``
     - a received frame did not fit the MAC's FIFO
     - port of arrival
   * - 0x06
     - ``ERR_BUFFER_FULL``
     - a copy found its receive buffer full and was dropped
     - port of arrival, tag of the copy if its header had arrived
   * - 0x07
     - ``ERR_UNKNOWN_TAG``
     - a copy carries a tag that is not in flight, or a ring number other
       than its port's, including a copy that arrives after its frame has
       completed
     - port of arrival, tag of the copy
   * - 0x08
     - ``ERR_STALE_GEN``
     - a copy's generation differs from its tag's, or a returned piece
       whose first index is not the one expected
     - port of arrival, tag
   * - 0x09
     - ``ERR_LENGTH``
     - a copy's length differs from the length sent
     - port of arrival, tag
   * - 0x0A
     - ``ERR_STRUCTURE``
     - a copy's datagram headers differ from those sent
     - port of arrival, tag
   * - 0x0B
     - ``ERR_WKC_SHORT``
     - a frame retires with a datagram whose summed WKC is below its
       expected WKC
     - P port of the ring, tag
   * - 0x0C
     - ``ERR_LOST``
     - a frame reaches its deadline before every expected copy has
       arrived
     - P port of the ring, tag
   * - 0x0D
     - ``ERR_NOT_LAUNCHED``
     - a cyclic frame is not launched because no port of its ring can
       transmit (transmit domain in reset or not ready, no link)
     - P port of the ring
   * - 0x0E
     - ``ERR_TAGS_EXHAUSTED``
     - a cyclic frame is not launched because the free list is empty
     - P port of the ring
   * - 0x0F
     - ``ERR_BUILD_LATE``
     - a cyclic frame is not launched because it was not built by its
       launch time
     - P port of the ring, tag
   * - 0x10
     - ``ERR_TX_LATE``
     - a timed copy reached its transmitter after its launch count
     - port of launch, tag
   * - 0x11
     - ``ERR_TX_ABORTED``
     - a copy was cut short on the wire
     - port of launch, tag
   * - 0x12
     - ``ERR_RX_ERROR``
     - a received frame had ``gmii_rx_er`` set
     - port of arrival
   * - 0x13
     - ``ERR_LINK_DOWN``
     - the effective link of a port falls
     - that port
   * - 0x14
     - ``ERR_DMA_AXI``
     - the DMA port got SLVERR or DECERR
     - ``TAG`` holds bits [9:0] of the descriptor index, ``RING`` the
       descriptor's ring, ``RING`` 0 after a failed descriptor read
   * - 0x15
     - ``ERR_DMA_DESCRIPTOR``
     - a DMA descriptor is malformed
     - descriptor index as above
   * - 0x16
     - ``ERR_DMA_TOO_LONG``
     - an acyclic frame cannot fit its ring's largest gap
     - descriptor index
   * - 0x17
     - ``ERR_DMA_GATE_TIMEOUT``
     - an acyclic frame waited at the gate longer than
       ``DMA_GATE_TIMEOUT``
     - descriptor index
   * - 0x18
     - ``ERR_DC_FAILED``
     - the DC engine of a ring fails, also for each frame of its node reads
       and writes outside a measurement that is lost (``TAG`` 1) or returns
       short (``TAG`` 2), while ``DC_STATUS`` shows no failure
     - P port of the ring, ``TAG`` holds the failure reason of
       ``DC_STATUS``
   * - 0x19
     - ``ERR_DEADLINES_FULL``
     - a deadline did not fit its FIFO, so a cyclic frame is not launched,
       or a frame retires lost at once
     - P port of the ring, tag

A frame that is not launched logs exactly one record, with the first reason in
the order ``ERR_TAGS_EXHAUSTED``, ``ERR_DEADLINES_FULL``, ``ERR_BUILD_LATE``,
``ERR_NOT_LAUNCHED``. A frame dropped at its transmit ports logs
``ERR_TX_LATE`` or ``ERR_TX_ABORTED`` instead, on the ports given under Ring
settings and status and Transmit reset. A frame not launched because
``ENABLE`` was cleared before its build time logs none, unless the free list
or a deadline FIFO refuses it.
A received frame that fails several checks logs one record, with the first
failing check in the order ``ERR_RX_OVERFLOW``, ``ERR_RX_ERROR``,
``ERR_RX_TRUNCATED``, ``ERR_RX_OVERSIZE``, ``ERR_RX_RUNT``, ``ERR_RX_FCS``.

DMA
~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``DMA_CTRL``
     - RW
     - 0x00000002
     - [0] ``ENABLE``, fetch posted descriptors; [1] ``HALT_ON_ERROR``, halt
       after a failed descriptor instead of skipping it
   * - 0x004
     - ``DMA_CMD``
     - WO
     - 0x00000000
     - [0] ``RESTART``, leave the halted state
   * - 0x008
     - ``DMA_BASE_LO``
     - RW
     - 0x00000000
     - [31:0] bits [31:0] of the descriptor ring address; bits [5:0] must be
       zero
   * - 0x00C
     - ``DMA_BASE_HI``
     - RW
     - 0x00000000
     - [31:0] bits [63:32] of the descriptor ring address
   * - 0x010
     - ``DMA_SIZE``
     - RW
     - 0x00000004
     - [4:0] ``LOG2_ENTRIES``, the ring holds 2^n descriptors, n from 1 to 16
   * - 0x014
     - ``DMA_TAIL``
     - RW
     - 0x00000000
     - [15:0] index one past the last descriptor posted by software
   * - 0x018
     - ``DMA_HEAD``
     - RO
     - 0x00000000
     - [15:0] index of the oldest descriptor without a completion
   * - 0x01C
     - ``DMA_FETCH``
     - RO
     - 0x00000000
     - [15:0] index of the next descriptor to fetch
   * - 0x020
     - ``DMA_GATE_TIMEOUT``
     - RW
     - 0x000F4240
     - [31:0] longest wait of an acyclic frame at the gate, in ns; zero
       turns the limit off
   * - 0x024
     - ``DMA_STATUS``
     - RO
     - 0x00000004
     - [0] ``RUNNING``, enabled and not halted; [1] ``HALTED``; [2] ``IDLE``,
       no descriptor between ``DMA_HEAD`` and ``DMA_FETCH``; [7:4] reads
       outstanding; [11:8] acyclic slots held by ring 0; [15:12] acyclic
       slots held by ring 1
   * - 0x028
     - ``DMA_COMPLETED``
     - RO
     - 0x00000000
     - [31:0] completions written
   * - 0x02C
     - ``DMA_FAILED``
     - RO
     - 0x00000000
     - [31:0] completions written with ``LOST``, ``REJECTED`` or ``ERROR``
   * - 0x030
     - ``DMA_ERROR_INDEX``
     - RO
     - 0x00000000
     - [15:0] index of the last descriptor that failed

Indices count modulo the ring size 2^n, and a write of ``DMA_TAIL`` of 2^n
or more is refused. The ring is empty when ``DMA_TAIL`` equals ``DMA_HEAD``,
so software keeps at most 2^n − 1 descriptors posted and only moves
``DMA_TAIL`` forward. ``DMA_BASE_LO``, ``DMA_BASE_HI`` and ``DMA_SIZE`` are
refused while ``ENABLE`` is set or ``IDLE`` is clear, and so is a base with any
of bits [5:0] set. A write to ``DMA_SIZE`` sets ``DMA_HEAD``, ``DMA_FETCH`` and
``DMA_TAIL`` to zero. The behaviour of the DMA is described in DMA
descriptors.

Ring windows
~~~~~~~~~~~~

Ring r occupies 0x4000 bytes from 0x4000 × (r + 1). The offsets below are
relative to that base.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Offset
     - Size
     - Contents
   * - 0x0000
     - 0x080
     - ring settings, image and table control, ring status
   * - 0x0080
     - 0x040
     - redundancy
   * - 0x00C0
     - 0x040
     - DC engine
   * - 0x0100
     - 0x040
     - statistics of port 2r (P)
   * - 0x0140
     - 0x040
     - statistics of port 2r+1 (S)
   * - 0x0400
     - 0x200
     - slot window, 64 entries of 8 bytes
   * - 0x1000
     - 0x1000
     - DC node window, 256 entries of 16 bytes
   * - 0x2000
     - 0x2000
     - descriptor window, 512 entries of 16 bytes

Ring settings and status
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``RING_CTRL``
     - RW
     - 0x00000000
     - [0] ``ENABLE``
   * - 0x004
     - ``RING_ETHERTYPE``
     - RW
     - 0x000088B5
     - [15:0] EtherType of every frame of the ring
   * - 0x008
     - ``RING_SRC_MAC_LO``
     - RW
     - 0x00000000
     - [31:0] source address bytes 2 to 5
   * - 0x00C
     - ``RING_SRC_MAC_HI``
     - RW
     - 0x00000000
     - [15:0] source address bytes 0 and 1
   * - 0x010
     - ``RING_DST_MAC_LO``
     - RW
     - 0xFFFFFFFF
     - [31:0] destination address bytes 2 to 5
   * - 0x014
     - ``RING_DST_MAC_HI``
     - RW
     - 0x0000FFFF
     - [15:0] destination address bytes 0 and 1
   * - 0x018
     - ``RING_NODES``
     - RW
     - 0x00000000
     - [8:0] N, the number of nodes on the ring, 1 to 256
   * - 0x020
     - ``RING_START_LO``
     - RW
     - 0x00000000
     - [31:0] bits [31:0] of the time of cycle 0's boundary, in ns
   * - 0x024
     - ``RING_START_HI``
     - RW
     - 0x00000000
     - [31:0] bits [63:32] of the same time
   * - 0x028
     - ``RING_FAST_CYCLE``
     - RW
     - 0x000F4240
     - [31:0] fast cycle length in ns, 31,250 to 1,000,000
   * - 0x02C
     - ``RING_SLOW_MULTIPLE``
     - RW
     - 0x00000001
     - [15:0] slow cycle length in fast cycles, at least 1, with a slow cycle
       of at most 10,000,000 ns
   * - 0x030
     - ``RING_LEAD``
     - RW
     - 0x00002710
     - [31:0] lead time in ns, below the fast cycle length; see below for
       the range in which every frame is built in time
   * - 0x034
     - ``RING_GUARD``
     - RW
     - 0x000003E8
     - [31:0] guard band in ns, at least 112 and below the fast cycle
       length
   * - 0x038
     - ``RING_TIMEOUT_NORMAL``
     - RW
     - 0x0007A120
     - [31:0] deadline after launch of a frame built in normal or reversed
       mode, in ns, at least 1
   * - 0x03C
     - ``RING_TIMEOUT_BROKEN``
     - RW
     - 0x000F4240
     - [31:0] deadline after launch of a frame built in broken mode or
       extended, and after the hand-off and the start of a forwarded frame,
       in ns, at least 1
   * - 0x040
     - ``RING_OUTPUT_COMMIT``
     - WO
     - 0x00000000
     - [0] ``COMMIT``, swap the output image at the next swap point
   * - 0x044
     - ``RING_IMAGE_STATUS``
     - RO
     - 0x00000000
     - [0] ``COMMIT_PENDING``; [1] ``OUTPUT_BANK``, bank read by the frame
       builder; [2] ``INPUT_BANK``, bank read by the image port
   * - 0x048
     - ``RING_INPUT_SWAPS``
     - RO
     - 0x00000000
     - [31:0] input swaps since reset, which is also the number of cycles
       completed
   * - 0x04C
     - ``RING_INPUT_CYCLE``
     - RO
     - 0x00000000
     - [31:0] number of the cycle whose inputs and status words are visible
   * - 0x050
     - ``RING_TABLE_COMMIT``
     - WO
     - 0x00000000
     - [0] ``COMMIT``, make the shadow table active at the next slow cycle
   * - 0x054
     - ``RING_TABLE_STATUS``
     - RO
     - 0x00000000
     - [0] ``BUSY``, the table windows are locked; [1] ``PENDING``, a commit
       waits for its swap; [2] ``ACTIVE_BANK``; [3] ``REJECTED``, the last
       commit was rejected; [11:8] ``REASON`` of the rejection
   * - 0x058
     - ``RING_GAP``
     - RO
     - 0xFFFFFFFF
     - [31:0] largest gap between cyclic frames of the active table, in ns
   * - 0x060
     - ``RING_STATUS``
     - RO
     - 0x00000000
     - [0] ``RUNNING``, cycles are being launched; [1] ``DRAINING``,
       disabled with frames still in flight; [2] ``BROKEN``; [3] ``P_LINK``;
       [4] ``S_LINK``
   * - 0x064
     - ``RING_CYCLE``
     - RO
     - 0x00000000
     - [31:0] number of the cycle of the latest build request
   * - 0x068
     - ``RING_HOPS``
     - RO
     - 0x00000000
     - [8:0] hop count of the latest copy that returned on S in normal
       mode; [31] ``VALID``
   * - 0x06C
     - ``RING_FRAMES_LOST``
     - RO
     - 0x00000000
     - [31:0] frames retired with ``LOST``
   * - 0x070
     - ``RING_NOT_LAUNCHED``
     - RO
     - 0x00000000
     - [31:0] frames with ``NOT_LAUNCHED``
   * - 0x074
     - ``RING_DROPPED``
     - RO
     - 0x00000000
     - [31:0] copies dropped with ``ERR_UNKNOWN_TAG`` or ``ERR_STALE_GEN``,
       and copies that arrived after their frame had completed
   * - 0x078
     - ``RING_STATS_CLEAR``
     - WO
     - 0x00000000
     - [0] clear the statistics of port P; [1] those of port S; [2] clear
       ``RING_FRAMES_LOST``, ``RING_NOT_LAUNCHED`` and ``RING_DROPPED``

The source and destination addresses are sent in the order byte 0 first. For
the address 02:00:5E:10:20:30, ``HI`` holds 0x0200 and ``LO`` holds
0x5E102030.

``RING_ETHERTYPE``, the MAC addresses, ``RING_NODES``, ``RING_START``,
``RING_FAST_CYCLE``, ``RING_SLOW_MULTIPLE`` and ``RING_LEAD`` are refused
while ``ENABLE`` is set or the ring is draining. ``RING_GUARD`` and the
timeouts can be written at any time and apply to the next gate decision and
the next launch. A write of ``RING_GUARD`` below 112 is refused.

The deadline of a frame is its launch time plus ``RING_TIMEOUT_NORMAL`` when
it was built in normal or reversed mode, and plus ``RING_TIMEOUT_BROKEN`` when
it was built in broken mode. A frame whose ``RING_TIMEOUT_NORMAL`` deadline
falls due while the ring is broken, or whose missing return puts the ring into
broken mode, is extended once, to its launch time plus
``RING_TIMEOUT_BROKEN``. A normal deadline that falls due while the ring is
broken is no missing return, so it is no break event and sets no bit of
``RED_EVENTS``. A caught frame gets the deadline of its hand-off to
forwarding plus ``RING_TIMEOUT_BROKEN``, and then that of its release by the
acyclic gate, or that of each of its pieces, on the other port plus
``RING_TIMEOUT_BROKEN``. A frame is never declared lost while
every copy that it expects has been stored whole with a good FCS in its
receive buffer before the deadline, or one copy with hop count N has. It then
retires when its copies are taken from the buffers. The deadlines of a ring
are kept in four FIFOs in the order of "Architecture", section Deadlines,
which also gives their sizes. A deadline is kept in time that a step or load
of the system time does not move, so it falls due its timeout after the
launch, hand-off or start in elapsed time, whatever the steps in between,
apart from the new deadline that a step takes for a frame built before it,
given below. A deadline is never honoured early, and a frame whose deadline
finds no room is not launched, or retires lost at once, and logs ``ERR_DEADLINES_FULL``.

Both timeouts must be at most 500 µs, because the returns of later cycles wait
in the receive buffers until an earlier frame has retired, and the deadline
FIFOs are sized for that. ``RING_TIMEOUT_NORMAL`` must cover the longer of the
ring's forward and return times, and ``RING_TIMEOUT_BROKEN`` the sum of the
two, each with 14.3 µs for the reception and check of the longest frame
("Architecture", section Timeouts). The reset value of
``RING_TIMEOUT_BROKEN`` is above the limit and must be set by software.

Cycle n of the ring has its boundary at ``RING_START`` + n × ``RING_FAST_CYCLE``,
and a slow cycle begins at every n that is a multiple of
``RING_SLOW_MULTIPLE``. Setting ``ENABLE`` is refused when a setting above is
out of its range, when slot 0 of the active table is not valid, or when a valid
slot of the active table has an offset that is not below the cycle length of
its class. The timeouts are not checked, and values above 500 µs are
forbidden. Otherwise the ring starts with the smallest n that begins a slow
cycle and whose build time (boundary minus ``RING_LEAD``) is later than the
write. A slow boundary whose build time lies within 10 ns after the write
may be passed over for the next. Cycle numbers are 32 bits wide and wrap.

Clearing ``ENABLE`` ends the run with the cycle in progress, the cycle of the
last boundary whose build time has passed. A frame of that cycle whose build
time lies before the write is built and launched as usual. Every later frame
of that cycle is not launched: it takes a tag and retires with
``NOT_LAUNCHED`` and zero inputs and WKCs, counts in ``RING_NOT_LAUNCHED``
and logs no error. A frame whose build time lies within 10 ns of the write
may fall on either side. The cycle then completes once its launched frames
have retired, and its input image swaps as usual with a status word for each
of its frames. No frame of a later cycle is requested. The ring is draining
until its last tag has retired, its last cycle has completed and the frame
builder has finished every request of the run. Setting ``ENABLE`` while
draining is refused.

While a ring is disabled, the next cyclic launch of each of its ports, which
the acyclic gate compares against (see Meeting points), is the earliest launch
of a frame that the builder took before the disable and that has not yet been
sent. When there is none, it is the later of ``RING_START`` and the current
time plus ``RING_LEAD``. A frame not launched because of the disable is not
counted. An acyclic frame released while the ring is disabled
therefore ends a guard band before the first cyclic launch after an enable,
provided that ``RING_START`` lies at least ``RING_LEAD`` after the write of
``ENABLE`` and is not moved earlier after the frame's release. On a disabled
ring whose ``RING_START`` has passed, an acyclic frame whose time on the wire
plus ``RING_GUARD`` exceeds ``RING_LEAD`` waits at the gate.

``RING_LEAD`` must be at least 10,000 and at most 20,000. The lower figure
covers the output swap's wait for accepted image bursts (8.53 µs, see
Process images), the build of the longest frame and its completion 256 ns
before launch. The upper figure is what the launch queues hold (30 launches
of the shortest frame). A value outside this range is accepted, but then a
cycle's first frames can be built late and not launched, or later frames
requested late.

A step or load of the system time, by ``TIME_CMD`` or by the servo, leaves
the cycle grid where it is in system time, at ``RING_START`` + n ×
``RING_FAST_CYCLE``, so a running ring moves to the grid of the new time. The
boundary after a step is the first boundary of the grid whose build time
lies at least 1,024 ns after the first value of the new time. A boundary
whose build time lies 1,024 ns to 1,040 ns after that value may be taken or
passed over. Its cycle gets the number one above that of the last cycle whose
build time was passed before the step, so the cycle numbers keep counting
through the step. A slow cycle begins at the new boundary when its n is a
multiple of ``RING_SLOW_MULTIPLE``. Otherwise the fast slots launch in the
rest of that slow cycle and the slow slots launch again from the next slow
boundary. Every frame launched after a step launches at its boundary plus its
offset in the new time. The acyclic gate stays closed on the ring's ports from
the step until the new boundary has been found, which takes at most 250 ns
after the last frame of the step cycle (below) has been handed to the frame
builder.

The step cycle is the cycle of the last build time passed before the step.
None of its frames that has not yet been handed to its MAC is launched, and
each of them retires with ``NOT_LAUNCHED`` and zero inputs and WKCs, as a
lost frame does, so no input image holds data of two cycles:

- a frame whose build time was passed before the step and which is still
  with the frame builder logs ``ERR_BUILD_LATE``;
- a frame already handed to a transmit port logs ``ERR_TX_LATE`` on each port
  of its ring;
- a frame whose build time had not yet come is requested at once after the
  step, takes a tag and is dropped by the builder, and logs
  ``ERR_BUILD_LATE``.

A frame is handed to its MAC 256 ns before its launch time. A frame whose
launch time lies within 256 ns after the step may therefore already be there,
and it then leaves at the instant set before the step, which in the new time
lies away from its offset by the step. Its copies retire as they return. The
step cycle completes as usual and is the only cycle flagged by the step,
except as given below for the cycles before it. A table commit waiting for its swap at a step swaps at the first slow cycle
that begins after the step, and a swap made before the step stands. The sync
pulses follow the new time as given in Sync outputs.

A frame of a cycle before the step cycle that has not reached its MAC at the
step is kept, when the step keeps such frames. It is launched at its
boundary plus its offset in the new time, and its tag and cycle stay as they
were. Such a frame launches before the step cycle's boundary, so a step keeps
these frames only when the first boundary after the step is not earlier than
the step cycle's boundary. This is the case exactly when the build time of
the cycle before the step cycle lies less than 1,024 ns after the first value
of the new time. Every forward step, and every step back by less than
``RING_FAST_CYCLE`` plus 1,024 ns, therefore keeps them. A step that keeps
none leaves each of these frames not launched, so a kept frame never
launches at or after a frame of a later cycle.

A kept frame is launched when its launch time lies 566 ns or more after the
first value of the new time. It is not launched when its launch time lies
before that value plus 256 ns, because it can no longer reach its MAC 256 ns
before its launch. Between 256 ns and 566 ns either can occur, because the
transmit time map takes up to 0.31 µs after the step to become valid again.
A kept frame that meets a second step before it reaches its MAC is not
launched either.

A frame of a cycle before the step cycle that is not launched retires with
``NOT_LAUNCHED`` and zero inputs and WKCs, and its cycle is flagged as well.
Its error code depends on where the frame is when it is dropped, at the step
that drops it or, for a kept frame, when its launch time comes too close.
It logs ``ERR_BUILD_LATE`` when the frame builder has not finished building
it, and ``ERR_TX_LATE`` on each port that holds a copy of it when the build
has finished. A frame whose build ends within 20 ns of that instant can log
either.

The launch deadline of a frame of the step cycle or of a cycle before it that
was built before the step, whether launched, at its MAC, kept or not yet
dropped, first falls due its timeout after its launch time in the old time. In
the new time that instant lies at its launch time plus the step plus its
timeout. If a copy has not returned by then, the step kept the frames of
earlier cycles and no later step has been made, a new deadline is taken, its
timeout after its launch time in the new time, and it is queued behind every
launch deadline of the same mode then waiting. The frame is then handled as
any frame whose launch deadline passes, at the later of the new deadline and
the instant at which each deadline ahead of it has passed or its frame has
retired. After a forward step the new deadline has already passed, so the
frame is handled as soon as the deadlines ahead of it are cleared, whatever
the size of the step. After a step that kept none, after a later step, or
when the deadline queue has no room for the new deadline, the frame is
handled at its first deadline.

A frame of the step cycle that is not launched can wait in its launch queue
behind a kept frame, and it is dropped there only once that frame has left.
Its new deadline lies after that instant, so it retires with ``NOT_LAUNCHED``
and its missing copies are no break event.

``RING_OUTPUT_COMMIT`` marks the output back bank for the next swap point of
the ring, which is the build time of the next cycle. Without a commit the
output banks do not swap and the builder reads the same front bank again. A
commit counts every AXI write whose response was given before the commit was
written. ``COMMIT_PENDING`` is set by the commit and cleared at the swap, and a
second commit while it is set has no further effect. ``COMMIT_PENDING`` stays
set for at most one fast cycle plus 8.53 µs.

While ``COMMIT_PENDING`` is set, every write burst to the ring's output image
is refused (see Process images). Software writes a cycle's outputs, waits for
their responses, writes the commit, and waits for ``COMMIT_PENDING`` to clear
before it writes the outputs of the next cycle.

Table commit
~~~~~~~~~~~~

The slot and descriptor windows show the shadow bank. A write to
``RING_TABLE_COMMIT`` sets ``BUSY`` and ``PENDING`` and starts a check of the
shadow. A failing check sets ``REJECTED`` and ``REASON``, clears ``BUSY`` and
``PENDING`` and raises the ``TABLE`` cause, and the banks stay as they were. A
commit that passes clears ``REJECTED``. The banks swap at the first build
request of the next slow cycle, or at once when the ring is not running, and
``PENDING`` clears. The old active bank, now the shadow, stays ``BUSY`` until
no frame built from it is in flight. The active bank is then copied into it,
so that the shadow starts equal to the active table, and ``BUSY`` clears and
raises the ``TABLE`` cause.

While ``BUSY`` is set every read and write of the slot and descriptor windows
is refused with SLVERR, and so is a commit.

The check also computes ``RING_GAP`` for the new table, which takes effect at
the swap. It is the longest interval in one slow cycle, including the wrap to
the next, from the end of a cyclic frame (its last FCS byte followed by 12
idle bytes) to the launch of the next cyclic frame. Every cyclic frame counts,
including the fast slots repeated in each fast cycle. P and S carry the same
cyclic launches in broken mode, so one value serves both ports. A table with
slot 0 alone gives the fast cycle length less that frame's time on the wire.
``RING_GAP`` reads 0xFFFFFFFF until a table has been committed. It is computed
from ``RING_FAST_CYCLE`` and ``RING_SLOW_MULTIPLE`` as they are at the commit.
When either setting later differs from the value the gap was computed with,
which can only happen while the ring is disabled and not draining, the gap of
the active table is computed again from the new settings. ``RING_GAP`` takes
the new value no later than a commit check of the active table would take
(below), and keeps the old value until then. This leaves ``BUSY``,
``PENDING``, ``REJECTED``, ``REASON`` and the banks as they are, and raises
no ``TABLE`` cause. A commit written meanwhile sets ``BUSY`` and ``PENDING``
at once and starts its check when the gap is done.

The check reads the shadow while the return processor does not, and takes
about 6 core cycles for each slot, 4 for each descriptor of a valid slot and
8 for each cyclic frame of one slow cycle. A commit whose check ends after the
first build request of the next slow cycle swaps at the slow cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Reason
     - Name
     - The shadow is rejected when
   * - 1
     - ``SLOT0``
     - slot 0 is not valid, not of the fast class, or has a nonzero offset
   * - 2
     - ``ORDER``
     - the offsets of the valid slots of one class do not strictly increase
       with the slot index
   * - 3
     - ``OFFSET``
     - a valid slot's offset is not below the cycle length of its class
   * - 4
     - ``RANGE``
     - a valid slot's ``FIRST_DESC`` + ``DESC_COUNT`` exceeds 512
   * - 5
     - ``LENGTH``
     - a valid slot's frame is longer than 1,514 bytes, or slot 0's
       longer than 1,258 bytes
   * - 6
     - ``IMAGE``
     - a descriptor of a valid slot has ``OUT_OFFSET`` + ``OUT_LEN`` above
       16,384 or ``IN_OFFSET`` + ``IN_LEN`` + 2 above 16,384
   * - 7
     - ``COMMAND``
     - a descriptor of a valid slot has a read command with a nonzero
       ``OUT_LEN``, or a write or NOP command with a nonzero ``IN_LEN``
   * - 8
     - ``OVERLAP``
     - a descriptor lies in the range (``FIRST_DESC`` to ``FIRST_DESC`` +
       ``DESC_COUNT`` − 1) of two valid slots

Two valid slots never share a descriptor, because the return processor
keeps the WKCs of a frame's first copy by descriptor index until its second
copy has been merged, and two frames in flight at once would otherwise mix
them. A slot with ``DESC_COUNT`` zero has an empty range.

Reasons are checked in the order of the table and the first is reported. The
length of a slot's frame before the FCS is 22 bytes plus, for each of its
descriptors, 12 bytes and the datagram's data length. Slot 0 keeps 256 bytes
for the datagrams that the block adds to the system frame.

Slot window
~~~~~~~~~~~

Slot s (0 to 63) is at 0x400 + 8s and carries the fields of ``bdc_slot_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ``OFFSET_NS``, launch time after the cycle boundary of the slot's
       class
   * - 1
     - [8:0]
     - ``FIRST_DESC``, index of the slot's first descriptor
   * - 1
     - [25:16]
     - ``DESC_COUNT``, number of descriptors, 0 to 512
   * - 1
     - [30]
     - ``CLASS``, 0 fast (``CLASS_FAST``), 1 slow (``CLASS_SLOW``)
   * - 1
     - [31]
     - ``VALID``

A fast slot launches in every cycle n at the boundary of n plus its offset. A
slow slot launches in every cycle n that begins a slow cycle, at the boundary
of n plus its offset, and belongs to the fast cycle in which its launch time
falls. Invalid slots launch nothing.

The commit check does not look for frames that overlap on the wire. A cyclic
copy whose launch count comes while its port is still sending an earlier frame
is not sent and logs ``ERR_TX_LATE``, because a cyclic frame never starts late.

Descriptor window
~~~~~~~~~~~~~~~~~

Descriptor d (0 to 511) is at 0x2000 + 16d and carries the fields of
``bdc_desc_t``. The descriptors of a slot make up its datagrams, in index
order.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ``ADDRESS``, datagram address (see "Fieldbus protocol")
   * - 1
     - [7:0]
     - ``COMMAND``, a value of ``bdc_cmd_e``
   * - 1
     - [31:16]
     - ``EXPECTED_WKC``
   * - 2
     - [13:0]
     - ``OUT_OFFSET``, byte offset of the datagram's outputs in the output
       image
   * - 2
     - [26:16]
     - ``OUT_LEN``, output bytes
   * - 3
     - [13:0]
     - ``IN_OFFSET``, byte offset of the datagram's inputs in the input image
   * - 3
     - [26:16]
     - ``IN_LEN``, input bytes

A write of word 1 with a command that is not a value of ``bdc_cmd_e``, or that
is ``CMD_REF_TIME`` or ``CMD_LATCH``, is refused, because those two are kept
for the block's own datagrams. Each word is written on its own and leaves the
other words of the entry unchanged.

The data of a datagram on the wire are its outputs (``OUT_LEN`` bytes from
``OUT_OFFSET`` of the output front bank) followed by ``IN_LEN`` bytes of
zero. A read command sends only the input part and a write or NOP command only
the output part. On return the input part is written to ``IN_OFFSET`` of the
input back bank, and the datagram's summed WKC to the two bytes that follow it,
low byte first.

System frame
~~~~~~~~~~~~

Slot 0 is the system frame. The block places its own datagrams in it ahead of
the datagrams of slot 0's descriptors, in this order:

1. while ``DC_CTRL.REF_TIME`` is set and the DC engine is running (state 5),
   or is measuring with ``PATH_CHANGE`` set, two time datagrams as defined in
   "Fieldbus protocol", each with O = 8 and I = 0 and the egress timestamp of
   the copy in its data, in ns. The source datagram at byte 22 has the address
   ``REF_ADDRESS`` (node 1 as the time source), and the main-time datagram at
   byte 42 has the address 0xFFFF. In each copy each of them is REF_TIME or,
   with its address and lengths kept, NOP, by the rules of "Architecture",
   section DC engine. On the ring selected by ``SERVO_CTRL.REF_RING`` the P
   copy in normal mode carries the source datagram as REF_TIME and the
   main-time datagram as NOP. On the other ring the source datagram is always
   NOP;
2. the datagrams that the DC engine and the redundancy manager have queued for
   this cycle, at most 216 bytes together.

The block's datagrams take at most the 256 bytes that slot 0 keeps for them.
Their returned data and WKCs are consumed by the block and never reach the
input image. They do not count toward ``WKC_SHORT`` of slot 0, but a returned
system frame whose block datagrams differ in structure from those sent fails
the structure check like any other.

Redundancy
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - ``RED_CTRL``
     - RW
     - 0x00000005
     - [0] ``DETECT``, enter broken mode on a break event; [1]
       ``FORCE_BROKEN``, run in broken mode regardless of events; [2]
       ``HEAL``, open healed ports and return to normal mode
   * - 0x084
     - ``RED_STATUS``
     - RO
     - 0x00000000
     - [0] ``BROKEN``; [1] ``HEALING``, both nodes at the break are being
       opened; [2] ``POSITION_VALID``; [3] ``REVERSED``, the ring launches on S
       and expects its frames back on P; [4] ``P_CLOSED``, port P regained
       link while the ring was broken and is kept closed; [5] ``S_CLOSED``, the
       same for port S; [6] ``CLOSED``, the ring is broken but a copy crossed
       it whole; [7] ``RETURNING``, the ring prepares the return to launching
       on P; [8] ``ABANDONED``, the last healing was given up; [10:9]
       ``ABANDON_REASON``, why it was given up (see below); [24:16]
       ``POSITION`` k, the break lies in segment k, between node k and node
       k+1
   * - 0x088
     - ``RED_EVENTS``
     - W1C
     - 0x00000000
     - [6:0] one bit per value of ``bdc_event_kind_e``, set when that event
       is seen
   * - 0x08C
     - ``RED_BREAKS``
     - RO
     - 0x00000000
     - [31:0] entries into broken mode and second breaks while broken
   * - 0x090
     - ``RED_HEALS``
     - RO
     - 0x00000000
     - [31:0] returns to normal or reversed mode and joins of a second
       break. A return of a reversed ring to P is not a healing, counts
       nowhere and raises no cause.
   * - 0x094
     - ``RED_CMD``
     - WO
     - 0x00000000
     - [0] ``RETURN``, return a reversed ring to launching on P at the first
       fast-cycle boundary after every node has been held

``POSITION`` is valid from the first returned copy that gives it, at most two
cycles after the break, until the ring returns to normal mode. Only a P copy
that returns on P, or an S copy that returns on S, gives a position. A break
in the first segment gives 0 and one in the last segment gives N. While no
copy has given a position, a port of the block without link gives it at
once, 0 for P and N for S, because the copies that would give it must
otherwise cross the whole ring. P without link gives 0 even after a copy has
given a position.

Every event kind sets its bit in ``RED_EVENTS`` when seen, and with ``DETECT``
set the first one enters broken mode. A copy of a frame that was sent on both
ports returns partial by design, so its return on its launch port and its hop
count below N are shown in ``RED_EVENTS`` but are no break event. The same
holds for a frame built while the ring was broken, which may have been sent
on one port alone because the other was closed. The block
addresses node j in its own datagrams with the configured address
``REF_ADDRESS`` + j - 1, so the nodes of a ring must have consecutive
configured addresses from that of node 1.

A port of the ring whose link falls is closed. When it regains link while the
ring is broken it stays closed, with ``P_CLOSED`` or ``S_CLOSED`` set: no copy
is sent on it and none is expected from it until the healing opens it, or
until the ring is enabled again. After a healing the block reads the port
status of the two nodes at the repaired segment until both report the port
open. A port that reports closed turns the frames back, so it is taken as a
copy back on its launch port and sets the ``EVENT_WRONG_PORT`` bit of
``RED_EVENTS``. These reads go out in eight system frames at most. When the
answers of both nodes have not come back 32 fast-cycle boundaries after the
last of them, the reads stop and the healing is given up with
``ABANDON_REASON`` 2. The ring stays in the mode of the healing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``ABANDON_REASON``
     - Meaning
   * - 0
     - no healing given up
   * - 1
     - the DC engine could not confirm the HOLD writes of a healing or of a
       return to P. After a healing the ring stays broken, launching on both
       ports, until a new break, until ``HEAL`` is cleared and set again or
       until the ring is enabled. After a return the ring stays reversed, and
       returns by itself again only after ``RETURN`` is written or its mode
       has changed
   * - 2
     - the nodes at the repaired segment did not answer the reads of their
       port status after the switch

``ABANDONED`` and ``ABANDON_REASON`` clear at the next healing decision, when
``HEALING`` is set, at the next start of a return, when ``RETURNING`` is set,
and when the ring is enabled.

A copy of a frame sent in broken mode that returns on the other port with F
clear and hop count N shows that the ring is closed. It gives no position and
sets ``CLOSED``, and the S copies keep both time datagrams as NOP. Unless
``FORCE_BROKEN`` is set, the ring returns to normal mode at the next fast-cycle
boundary, which raises the ``HEALED`` cause and counts in ``RED_HEALS``. While
the ring is broken and closed, the servo takes no sample from it. A break
event while ``CLOSED`` is set clears ``CLOSED`` and ``POSITION_VALID``, and
the ring stays broken. It is no entry into broken mode, so it does not count
in ``RED_BREAKS`` and raises no ``BREAK`` cause.

A second break while broken is seen when the hop counts of the P copies
and the S copies add up to less than N, so that no copy reaches the nodes
between the break nearest P and the break nearest S. It counts in
``RED_BREAKS`` and raises the ``BREAK`` cause, and ``POSITION`` stays at, or
moves to, the break nearest P. With ``HEAL`` set and the ring measured, a
repaired one of the two breaks is joined once 2\ :sup:`21` ns of elapsed
time, whatever steps of the system time fall in them, have passed since the
second break was seen, so that the nodes between are isolated,
provided a port status read launched after that still found no link there
and the other break still has no link ("Architecture", Second break). The join opens
the near port at once, which counts in ``RED_HEALS`` and raises the
``HEALED`` cause when the copies show a single break again. ``POSITION``
then names the remaining break, which is healed as a first one. A port that
no such read found without link is never joined, and the ring stays broken
until it is enabled again.

.. list-table::
   :header-rows: 1
   :widths: 46 22 16 16

   * - Breaks in segments k < m, either first
     - ``RED_STATUS``
     - ``RED_BREAKS``
     - ``RED_HEALS``
   * - both breaks seen
     - ``BROKEN``, ``POSITION`` k
     - 2
     - 0
   * - segment k repaired and joined
     - ``BROKEN``, ``POSITION`` m
     - 2
     - 1
   * - segment m repaired and joined
     - ``BROKEN``, ``POSITION`` k
     - 2
     - 1
   * - the other segment repaired and healed
     - clear, or ``REVERSED``
     - 2
     - 2

With ``HEAL`` set the manager opens the healed ports and ends broken mode
without losing a cycle, as defined in "Architecture", section Healing. It
heals to normal mode, or to reversed mode with ``REVERSED`` set when the
nodes before the break would otherwise be reached earlier than before. The
DC engine then measures the ring with ``PATH_CHANGE`` set and rewrites the
delays of the nodes whose path changed.
From the switch of a healing until t0 + \|(s_S + r_(k+1)) - (s_P + f_k)\| +
12,640 ns ("Architecture", Healing), no acyclic frame (DMA, DC engine or
forwarded) starts on the port that the new mode does not launch on. The
copies of broken mode that were turned back next to the repaired segment can
still be in the path that such a frame takes. The 12,640 ns are the longest
frame with preamble and gap and the 336 ns margin of the opening times.
This time is elapsed time: a step or load of the system time after the
switch neither shortens nor lengthens it.
A ring that the DC engine has not measured since reset is not healed. It
stays broken, with ``HEALING`` clear, and keeps launching on both ports.

A reversed ring goes back to launching on P by itself at the first fast-cycle
boundary whose preceding idle time allows it, that is, an idle time at least
as long as the largest difference Δ between a node's path time from S and
from P. The idle time runs from the launch time of the boundary's last
preceding frame, and Δ is that of node 1, which the DC node table gives as
the SFD time at its port 1 from S less that at its port 0 from P.
``RETURN`` orders the return at the first boundary t1 instead, and the
frames sent on S alone and launched after t1 - Δ and before t1 are flagged
``OVERTAKEN`` unless they are lost. Because the last launch lies the idle
time before t1, these launches span at most Δ less the idle time. Either way
``RETURNING`` is set while the DC engine holds every node, and the return
takes place at the first suitable boundary after every node has confirmed its
HOLD. The engine then writes every node its delay of the path from P and
clears its HOLD. ``RETURN`` is ignored while ``REVERSED`` is clear.
A step or load of the system time is never idle time, so a boundary whose
preceding last launch was made before a step allows no return.
A return that started by itself and finds no boundary with an idle time of
Δ among the ``RING_SLOW_MULTIPLE`` boundaries after the HOLD confirmation
takes place at the last of them as if ``RETURN`` had been written, with the
same ``OVERTAKEN`` flags.

DC engine
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0
     - ``DC_CTRL``
     - RW
     - 0x00000001
     - [0] ``REF_TIME``, send the reference time in every system frame once a
       measurement has finished; [31:16] ``REF_ADDRESS``, configured address
       of node 1
   * - 0x0C4
     - ``DC_CMD``
     - WO
     - 0x00000000
     - [0] ``START``, run a measurement; [1] ``ABORT``, stop it
   * - 0x0C8
     - ``DC_ROUNDS``
     - RW
     - 0x00001804
     - [2:0] ``LOG2_ROUNDS``, 2^n latch rounds, n from 0 to 4; [13:8]
       ``LOG2_BASELINE``, rate baseline of 2^m ns, m from 24 to 30
   * - 0x0CC
     - ``DC_STATUS``
     - RO
     - 0x00000000
     - [2:0] ``STATE``; [8:4] ``ROUND``, rounds done; [16] ``DONE``, results
       valid; [17] ``FAILED``; [18] ``PATH_CHANGE``, the measurement was
       started by a healing and the reference time is still sent; [19]
       ``BUSY``, the engine writes nodes outside a measurement or has frames
       of one in flight; [27:24] ``REASON``
   * - 0x0D0
     - ``DC_REF_DELAY``
     - RO
     - 0x00000000
     - [31:0] path delay from the main device to the reference node along the
       copy that reaches it, in units of 1/256 ns
   * - 0x0D4
     - ``DC_LAST_SEGMENT``
     - RO
     - 0x00000000
     - [31:0] delay of segment N, from node N to port S, in units of 1/256 ns

``START`` is refused while the ring is not running, while the engine is not
idle, done or failed, and while ``BUSY`` is set. ``BUSY`` is set while the
engine writes nodes outside a measurement (after a break, before a healing or
a return and after a return, and in the fallback of a healing), while such
writes wait to start, and while a frame of the engine is still at the gate or
in flight. A ``START`` that the registers accept is never dropped: one that
meets writes that began in the same cycle runs once they have ended, and
``BUSY`` stays set until it runs. Clearing the ring's ``ENABLE`` withdraws an
engine frame that the gate has not yet taken, so the measurement fails with
reason 1 and the next ``START`` is accepted once the ring runs again. A
``START`` clears ``DONE``, ``FAILED`` and ``PATH_CHANGE``. ``ABORT``
ends a measurement and sets ``FAILED`` with reason 4, and has no effect while
no measurement runs. A write of ``DC_CMD`` with both bits set is refused, and
so is a write of ``DC_ROUNDS`` with ``LOG2_ROUNDS`` above 4 or
``LOG2_BASELINE`` outside 24 to 30.

A step or load of the system time while a measurement runs, from its start
until ``DONE``, fails it with reason 5, because the latch rounds, the rate
baseline and the time reads of one measurement must all be taken in one time.
A step during the computation fails the measurement once the computation has
ended. A step while a healing waits for the frames of a failed attempt before
its next one does not count.

The engine addresses node j (1 to N) at the configured address
``REF_ADDRESS`` + j - 1, so software gives the nodes consecutive configured
addresses in ring order before it starts a measurement.

Every measurement writes each node's DELAY and DC_CONTROL together, with
HOLD clear except in node 1 of the reference ring while the ring is reversed,
so a HOLD left in a node is cleared by the next measurement. A healing starts
a measurement of its own: it clears ``DONE`` and ``FAILED``, sets
``PATH_CHANGE`` and uses a rate baseline of 2^24 ns whatever
``LOG2_BASELINE`` holds. It writes only the nodes whose path changed, which
are the nodes that were held. Each of them is read its SYSTEM_TIME and OFFSET
and then written OFFSET, DELAY and DC_CONTROL as in any measurement, with the
delay and the offset of its new path, in frames sent on the port of that
path. The other nodes keep their DELAY and OFFSET, and their ``PATH_DELAY``
in the DC node window stays the value written to them, while every
``SEGMENT_DELAY`` takes the new result. A healing of segment 0 into reversed
mode, or of segment N into normal mode, changes no node's path, so it holds,
reads and writes no node.

In reversed mode the reads after every latch round, the time reads and the
writes of a measurement go out on S, and the offsets and delays are those of
the path from S. A healing measurement to reversed mode does the same.

A healing is repeated after a failure with reason 1, 2 or 5, up to four
attempts in all. The frames of a failed attempt that are still in flight are
waited for before the next attempt starts, and their returns and losses are
not counted against it. A return is matched to its frame by tag and by the
tag's generation. When the last attempt fails, or on reason 4, the state returns to
running at once with ``DONE`` clear and ``FAILED`` and the reason set, so the
reference time is still sent. The engine then reads the held nodes and writes
each one the delay of its present path from the DC node window, with the
repaired segment at its last measured delay, and the offset of that path,
with HOLD clear (the fallback). A lost or short frame of the fallback logs
``ERR_DC_FAILED``, and the fallback is tried again from its start, up to four
tries in all. After the fourth failed try the held nodes are written the
delay of their present path with HOLD clear and keep their OFFSET, in one
more pass with no time reads. A lost or short frame of that pass logs
``ERR_DC_FAILED`` and the pass is sent again, up to four times in all. On
reason 3 the held nodes on the near side of the new break (nodes k+1 to m for
a healing of segment k to normal mode and a new break in segment m > k,
nodes m+1 to k for a healing to reversed mode and m < k) are given a
fallback of their own once the new break's writes have
returned: they are read and written the delay and the offset of their path
from the port of their side, with HOLD clear, in frames on that port (P after
a healing to normal mode, S after one to reversed mode). The frames of this
fallback return from the break, so their hop count is not checked. The held
nodes on the far side of the new break are written by the break's own writes
and keep their OFFSET. Where the break's position moves before that
fallback has ended, the near and far sides are those of the last position.
When the ring leaves broken mode before the new break's writes have
returned (the break is found closed), every held node is
given such a fallback instead, with its path from P and in frames on P. ``RING_DC`` is raised when a healing ends either way,
and ``PATH_CHANGE`` stays set until the next ``START``.

A return to P that comes while a healing measurement runs, with its
attempts, time reads and fallback, waits for it, because the engine starts
the HOLD writes of the return only after the healing has ended.

The table below gives what each node holds once the engine's writes after a
path change have returned. A path from P is d_0 + f_1 + d_1 + ... + f_(j-1) +
d_(j-1) for node j, and a path from S is d_N + r_N + d_(N-1) + ... + r_(j+1) +
d_j, where d_i is the segment delay of the DC node window and f_j and r_j are
the node's FORWARD_TIME and RETURN_TIME read in the last measurement. A new
OFFSET is the node's OFFSET + E + P - SYSTEM_TIME, where OFFSET and
SYSTEM_TIME are read from the node by a time read, E is that frame's egress
time (the system time of the count after its SFD count through the transmit
map, plus the ``PORT_TX_LATENCY`` of its port, rounded to ns), and P is the
DELAY written to the node in the same pass, rounded to ns. Node 1 of the reference ring keeps HOLD set wherever the S copy
reaches it first (reversed mode, or a break in segment 0), and every other
node written has HOLD clear.

.. list-table::
   :header-rows: 1
   :widths: 26 18 30 26

   * - Case
     - Nodes written
     - DELAY
     - OFFSET
   * - healing of segment k to normal mode, measured
     - k+1 to N
     - path from P, new segment delays
     - new, time read on P
   * - healing of segment k to reversed mode, measured
     - 1 to k
     - path from S, new segment delays
     - new, time read on S
   * - healing that failed (fourth attempt or ``ABORT``), fallback
     - the held nodes
     - path of the healed mode, segment k at its delay before the break, the
       others as in the last measurement
     - new, time read on the port of that path
   * - fallback whose four tries failed
     - the held nodes
     - as in the fallback
     - unchanged
   * - new break in segment m during a healing of k (reason 3)
     - held nodes on the near side
     - path from P (healing to normal mode) or from S (to reversed mode)
     - new, time read on that port
   * - break during a healing found closed before its writes (reason 3)
     - the held nodes
     - path from P, segment k at its delay before the break
     - new, time read on P
   * - new break in segment m during a healing of k (reason 3)
     - held nodes on the far side, and every node a break rewrites
     - path from S (from P after a break in reversed mode)
     - unchanged
   * - return to P
     - 1 to N
     - path from P
     - unchanged
   * - ``START`` in reversed mode
     - 1 to N
     - path from S
     - new, time read on S

The nodes not listed for a case keep DELAY, OFFSET and DC_CONTROL. Every
other node whose path did not change is not written.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - State
     - Name
     - Meaning
   * - 0
     - idle
     - no measurement since reset
   * - 1
     - latching
     - sending latch rounds
   * - 2
     - reading
     - reading the nodes' latch times and forwarding times
   * - 3
     - computing
     - computing delays and offsets
   * - 4
     - writing
     - writing offsets and delays to the nodes
   * - 5
     - running
     - measurement done, reference time sent each cycle
   * - 6
     - failed
     - the measurement failed

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Reason
     - Failure
   * - 1
     - a latch, read or write frame of the engine was lost
   * - 2
     - a frame of the engine returned with a hop count other than N, or a
       WKC below its expected value
   * - 3
     - the ring entered broken mode during the measurement
   * - 4
     - aborted by software
   * - 5
     - the system time was stepped or loaded during the measurement

DC node window
~~~~~~~~~~~~~~

Entry j (0 to 255) at 0x1000 + 16j holds the results for node j+1 and is
read-only. The entries are defined while ``DONE`` is set. Entries at or beyond
N read as zero. The delay of segment N, from node N to port S, is in
``DC_LAST_SEGMENT``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ``SEGMENT_DELAY``, delay of segment j, from node j (the main device
       for j = 0) to node j+1, in units of 1/256 ns
   * - 1
     - [31:0]
     - ``PATH_DELAY``, value written to the node's DELAY register, in units
       of 1/256 ns
   * - 2
     - [31:0]
     - ``OFFSET_LO``, bits [31:0] of the value written to the node's OFFSET
       register, in ns
   * - 3
     - [31:0]
     - ``OFFSET_HI``, bits [63:32] of the same value

While the ring is broken, ``PATH_DELAY`` of every node past the break (node
``POSITION`` + 1 to N) is the delay through port S, and while it is reversed
every node's is.

Port statistics
~~~~~~~~~~~~~~~

The statistics of port 2r are at 0x100 and those of port 2r+1 at 0x140 of the
ring window. Every counter is 32 bits, read-only, reset to zero, and wraps.
They follow the fields of ``bdc_mac_stats_t``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``FRAMES_OUT``
     - frames transmitted, aborted ones included
   * - 0x04
     - ``BYTES_OUT``
     - bytes transmitted from destination address through FCS
   * - 0x08
     - ``FRAMES_IN``
     - frames received with an SFD, failing ones included
   * - 0x0C
     - ``BYTES_IN``
     - bytes of the frames that pass every check, from destination address
       through FCS
   * - 0x10
     - ``FCS_ERRORS``
     - frames with a bad FCS
   * - 0x14
     - ``RUNTS``
     - frames shorter than 64 bytes
   * - 0x18
     - ``OVERSIZE``
     - frames longer than 1,518 bytes
   * - 0x1C
     - ``RX_ERRORS``
     - frames with ``gmii_rx_er``
   * - 0x20
     - ``ABORTED``
     - transmitted frames cut short with ``gmii_tx_er``
   * - 0x24
     - ``OVERFLOWS``
     - received frames dropped, in part or whole, because the MAC's receive
       FIFO was full, a frame that found it full from its start to its end
       included. Each also logs ``ERR_RX_OVERFLOW``
   * - 0x28
     - ``LATE``
     - timed copies that reached the transmitter after their launch count
       and were not sent

A frame is counted within 1 µs after its last byte on the wire. A frame that
fails several checks increments the counter of the first failing check only,
in the order given under Error log.

Process images
--------------

The image port decodes a 32-bit byte address. Ring r has a window of 64 KiB at
0x0001_0000 × r. Image bytes are little-endian on the bus, so byte a of an
image is carried on byte lane a mod 16, and the bytes of a datagram lie in the
image in the order they have on the wire.

.. list-table::
   :header-rows: 1
   :widths: 18 18 32 32

   * - Offset
     - Size
     - Read
     - Write
   * - 0x0000
     - 16 KiB
     - output image, back bank
     - output image, back bank
   * - 0x4000
     - 16 KiB
     - input image, front bank
     - SLVERR
   * - 0x8000
     - 256 bytes
     - frame status words, one per slot
     - SLVERR
   * - 0x8100
     - 4 bytes
     - ``STATUS_CYCLE``
     - SLVERR
   * - 0x8104
     - 4 bytes
     - ``INPUT_SWAPS``
     - SLVERR
   * - 0x8108
     - 8 bytes
     - zero
     - SLVERR
   * - 0x8110
     - to 0xFFFF
     - DECERR, data zero
     - DECERR

Addresses from 0x0002_0000 upward answer DECERR. A read of a DECERR range or a
FIXED burst returns zero data.

The cores write outputs into the back bank, and a read of the output image
returns the latest value written. At the ring's swap point, the build time of
each cycle, the output banks swap if software has committed since the last
swap (see ``RING_OUTPUT_COMMIT``). A write whose burst was accepted before the
commit is part of that swap. A write burst to the output image accepted from
the cycle after the commit was executed until the swap is refused: all its
beats are taken, nothing is written and the response is SLVERR. Reads of the
output image are served while a commit is pending and return the committed
data. After a swap the block brings the new back bank up to date with the
lines written in the cycle before, so the back bank always holds every write
that was not refused.

The swap waits for the bursts accepted on the output image before it became
due. With the managers taking and giving data at full rate, that wait is at
most 4,096 core cycles (8.53 µs): four write bursts of 256 narrow beats, each
beat a read-modify-write of three cycles, and four read bursts of 256 beats.

The input image and the status words show the last completed cycle. They swap
together when a cycle completes, that is, when the pacer has passed the
cycle's last slot and every frame launched in it has retired.
``STATUS_CYCLE`` is the number of that cycle and ``INPUT_SWAPS`` counts the
swaps since reset. They read the same as ``RING_INPUT_CYCLE`` and
``RING_INPUT_SWAPS`` and belong to the input image for the purpose of the
swap.

Reads are coherent within one burst. To read several bursts of one cycle,
software reads ``INPUT_SWAPS``, then the data, then ``INPUT_SWAPS`` again, all
through this port. The data belong to one cycle when the two counts are equal.
The registers on the AXI4-Lite port are not ordered with this port and cannot
serve this purpose.

For every datagram of a completed frame the input part is written at
``IN_OFFSET`` and the summed WKC at ``IN_OFFSET`` + ``IN_LEN``. For a frame
that is lost or not launched, these bytes are written with zero in the same
cycle. A slot that launched no frame in a cycle (an invalid slot, or a slow
slot outside its fast cycle) leaves its input areas and its status word as they
were.

Frame status word
~~~~~~~~~~~~~~~~~

Slot s has its status word at 0x8000 + 4s. It carries the fields of
``bdc_frame_status_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``RETURNED_P``
     - a copy was accepted on port 2r
   * - [1]
     - ``RETURNED_S``
     - a copy was accepted on port 2r+1
   * - [2]
     - ``LOST``
     - the deadline passed before every expected copy had returned
   * - [3]
     - ``NOT_LAUNCHED``
     - no copy of the frame was launched
   * - [4]
     - ``MERGED``
     - two partial copies were merged
   * - [5]
     - ``LENGTH_ERROR``
     - a copy failed the length or structure check and was dropped, or both
       copies processed a datagram with a position command
   * - [6]
     - ``WKC_SHORT``
     - a datagram's summed WKC is below its ``EXPECTED_WKC``
   * - [15:7]
     - ``HOP``
     - hop count of the accepted copy, or the sum of both for a merged frame,
       saturating at 511
   * - [16]
     - ``OVERTAKEN``
     - nodes may have skipped the frame's outputs because they had applied
       those of a later cycle first: the frame was forwarded after a break,
       or was launched on S shortly before a forced return (see Redundancy).
       A forwarded frame that reaches its deadline has ``LOST`` and
       ``OVERTAKEN`` both set. A caught frame that is lost before it is sent
       on the other port, and a frame launched before a forced return that
       is lost, have ``LOST`` alone
   * - [31:17]
     - reserved
     - zero

A frame is good when ``RETURNED_P`` or ``RETURNED_S`` is set and ``LOST``,
``NOT_LAUNCHED``, ``LENGTH_ERROR`` and ``WKC_SHORT`` are clear.
The data of a frame that is not good are never presented as good: a lost or
not launched frame has zero inputs and WKCs, and a frame with ``WKC_SHORT``
keeps the data that arrived, with the flag set beside them. A copy that fails
the length or structure check is dropped and writes nothing, because its
layout cannot be trusted. Its frame then holds the data of its other copy if
one was accepted, and otherwise retires lost at its deadline with zero inputs
and WKCs, ``LOST`` and ``LENGTH_ERROR``. ``OVERTAKEN`` does not make a frame bad. Its inputs and WKCs are exact,
because every node inserted its inputs and counted, and a node that skipped
its outputs had already applied those of a later cycle. Software that sends
an output for one cycle only (a command rather than a setpoint) repeats it
when the frame that carried it has ``OVERTAKEN`` set.

Merging copies
~~~~~~~~~~~~~~

A frame expects the copies that were sent. Which copies are sent is decided
256 ns before the launch time from the ring's mode and the state of its ports
at that instant: in normal mode P, in reversed mode S, and in broken mode each
of P and S that has link and is open ("Architecture", section Copies at
launch). A copy that is not sent, because of that rule, because it reached its
transmitter late or because it was cut off by a reset, is not expected, and a
frame none of whose copies is sent has ``NOT_LAUNCHED`` set. A frame launched
in normal mode therefore expects one copy, which returns on S. A copy whose hop count equals N completes the frame on
its own. It replaces whatever an earlier
partial copy of the frame wrote, and a copy that arrives after it is dropped.
Otherwise the frame completes when every expected copy has returned, and the
two partial copies merge by datagram:

- the first copy writes the input part and WKC of every datagram;
- for the second, a datagram whose WKC is zero is skipped, a datagram whose
  first-copy WKC is zero is written, and a datagram processed by both copies is
  ORed into the input part;
- the WKCs of the two copies are summed.

The result does not depend on which copy arrives first. Positions count along
each copy's own path, so when both copies return a nonzero WKC for a datagram
with a position command (POS_RD, POS_WR, POS_RW), the frame gets
``LENGTH_ERROR``, ``ERR_STRUCTURE`` is logged, and the ORed data are not
passed as good.

A DMA frame merges by the same rule in its slot. The completion of a frame
whose two partial copies were merged has ``MERGED`` set, the sum of both hop
counts in ``HOP`` and the merged WKCs in ``WKC_SUM`` and ``WKC_FIRST``. When a
complete copy replaced a partial one, ``MERGED`` is clear and ``HOP`` is N.
``RETURNED_P`` and ``RETURNED_S`` are set for every copy accepted. When both
copies processed a datagram with a position command, the completion has
``LENGTH_ERROR`` set and its result is ``RETURNED`` or ``WKC_SHORT`` as for
any returned frame. The ORed data are written back, the frame is not good, and
no record is logged for it. The completion is written, and the next mailbox
frame of the ring released, only when the frame has retired and every copy it
accepted has been written into its slot.

Limits of redundancy
~~~~~~~~~~~~~~~~~~~~

Each receive buffer holds 64 KiB, so in broken mode the two copies of a frame
may reach their ports up to 64 KiB of the early port's received traffic apart
(524 µs at full line rate). A copy that finds its buffer full is dropped and
logs ``ERR_BUFFER_FULL``, and its frame retires with ``LENGTH_ERROR`` set
when its tag had arrived. The frame is named by tag and generation, so a
report that reaches the return processor after that frame has retired flags
no other frame, the next frame on the same tag included.

A break cuts the frames on the broken cable at that instant, which are lost
and flagged. A frame that it catches was launched on one port alone before the break was detected and
returns partial on that port. It is forwarded out of the other port and
returns complete, with exact inputs and WKCs and with ``OVERTAKEN`` set,
because the nodes past the break have by then applied the outputs of later
cycles and skip its own. ``OVERTAKEN`` does not make the frame bad, so only
the cycles of the cut frames are flagged, which is the cycle of the break
unless the broken cable holds frames of more than one cycle ("Architecture",
section Break cost). The frames launched after detection
merge complete. They complete within the flight budget when the caught
frames can be forwarded within the bound given there, and a caught frame that
cannot be forwarded before its deadline is lost. Either way no flagged frame
is passed as good.

A caught cyclic frame whose time on the wire plus ``RING_GUARD`` exceeds
``RING_GAP`` is forwarded in pieces of whole datagrams ("Fieldbus protocol",
Pieces). It is good only when every piece has returned complete in order. A
piece that is lost, cut or dropped makes the frame ``LOST`` at its
forwarding deadline, with zero inputs and WKCs, even where earlier pieces had
returned. A caught frame holding a datagram that with a piece's framing and
``RING_GUARD`` exceeds ``RING_GAP`` cannot be forwarded and is lost. Caught
DC engine and DMA frames are never cut.

Caught frames are forwarded one at a time, in the order in which they are
caught. While one is being forwarded, the next caught copy stays at the head
of its receive buffer's main queue, and the returns behind it on that port
wait with it until the frame before it has been sent, given up or dropped. The
other port's returns, and the forwarded returns of both ports, are processed
meanwhile.

DMA descriptors
---------------

Software posts acyclic and mailbox frames in a ring of 2^n entries in system
memory, starting at ``DMA_BASE``. Entry i is 64 bytes at ``DMA_BASE`` + 64i.
Its first 32 bytes are the descriptor, which software writes and the block
only reads. Its last 32 bytes are the completion, which the block writes when
it has finished with the descriptor. Every field is little-endian.

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0
     - [63:0]
     - ``BUFFER``
     - address of the frame's datagram area, 16-byte aligned
   * - 8
     - [15:0]
     - ``LENGTH``
     - bytes in the datagram area, 1 to 1,492
   * - 10
     - [0]
     - ``RING``
     - ring of the frame
   * - 10
     - [1]
     - ``MAILBOX``
     - the frame is a mailbox frame
   * - 10
     - [2]
     - ``IRQ``
     - raise ``DMA_DONE`` when the completion is written
   * - 10
     - [7:3]
     - reserved
     - must be zero
   * - 11
     - [7:0]
     - reserved
     - must be zero
   * - 12
     - [15:0]
     - ``EXPECTED_WKC``
     - expected sum of the WKCs of all datagrams, zero for no check
   * - 14
     - [15:0]
     - reserved
     - must be zero
   * - 16
     - 16 bytes
     - ``USER``
     - ignored and never written by the block

The buffer holds the datagrams in the layout of "Fieldbus protocol". The block
adds the Ethernet header, the fieldbus header with a tag from the ring's
reserved tags, the padding and the FCS, and sends the frame through the
acyclic gate of its ring. When the frame returns, its datagram area is written
back over the buffer.

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 32
     - [0]
     - ``DONE``
     - set in every completion
   * - 32
     - [3:1]
     - ``RESULT``
     - outcome, in the table below
   * - 32
     - [7:4]
     - ``DETAIL``
     - reason for ``REJECTED`` or ``ERROR``
   * - 32
     - [8]
     - ``RETURNED_P``
     - a copy returned on port 2r
   * - 32
     - [9]
     - ``RETURNED_S``
     - a copy returned on port 2r+1
   * - 32
     - [10]
     - ``MERGED``
     - two partial copies were merged
   * - 32
     - [11]
     - ``BROKEN``
     - the frame was launched in broken mode, that is, the ring was in
       broken mode when the gate released it
   * - 32
     - [12]
     - ``LENGTH_ERROR``
     - both merged copies processed a datagram with a position command
   * - 32
     - [24:16]
     - ``HOP``
     - as in the frame status word
   * - 36
     - [15:0]
     - ``WKC_SUM``
     - sum of the WKCs of all datagrams, modulo 2^16
   * - 38
     - [15:0]
     - ``WKC_FIRST``
     - WKC of the first datagram
   * - 40
     - [63:0]
     - ``EGRESS_NS``
     - egress timestamp of the copy launched on P, or on S when none was
       launched on P, in ns
   * - 48
     - [63:0]
     - ``INGRESS_NS``
     - ingress timestamp of the first copy accepted, in ns
   * - 56
     - [9:0]
     - ``TAG``
     - tag of the frame
   * - 56
     - [13:10]
     - ``GEN``
     - generation of the tag
   * - 56
     - 8 bytes, other bits
     - reserved
     - zero

Fields that do not apply to a result are zero. A ``LOST`` completion holds
``TAG``, ``GEN``, ``EGRESS_NS``, ``BROKEN``, ``RETURNED_P`` and ``RETURNED_S``,
and a ``REJECTED`` or ``ERROR`` completion holds ``DONE``, ``RESULT`` and
``DETAIL`` alone. Software clears ``DONE`` before it posts an entry again.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Result
     - Name
     - Detail
     - Meaning
   * - 1
     - ``RETURNED``
     - 0
     - the frame returned and was written back
   * - 2
     - ``LOST``
     - 0
     - the frame reached its deadline, and the buffer is unchanged
   * - 3
     - ``WKC_SHORT``
     - 0
     - the frame returned and was written back, and ``WKC_SUM`` is below
       ``EXPECTED_WKC``
   * - 4
     - ``REJECTED``
     - 1
     - the frame cannot fit its ring's largest gap (``TOO_LONG``)
   * - 4
     - ``REJECTED``
     - 2
     - the frame waited at the gate longer than ``DMA_GATE_TIMEOUT``
       (``GATE_TIMEOUT``)
   * - 5
     - ``ERROR``
     - 1
     - the descriptor read got an error response (``DESCRIPTOR_READ``)
   * - 5
     - ``ERROR``
     - 2
     - the descriptor is malformed (``MALFORMED``)
   * - 5
     - ``ERROR``
     - 3
     - a buffer read got an error response (``BUFFER_READ``)
   * - 5
     - ``ERROR``
     - 4
     - a write-back got an error response (``BUFFER_WRITE``), and the buffer
       may be partly written

Transfers
~~~~~~~~~

For each descriptor the DMA issues these transfers in this order:

1. a read of two beats at ``DMA_BASE`` + 64i;
2. reads of the buffer, ⌈``LENGTH``/16⌉ beats in bursts of at most 16 beats;
3. after the frame has returned, writes of the same beats, whose strobes cover
   exactly ``LENGTH`` bytes;
4. once every write of step 3 has had its response, a write of two beats with
   all strobes set at ``DMA_BASE`` + 64i + 32.

Descriptors are fetched and given their slots in index order. A descriptor
waits while no acyclic slot is free or its ring already holds six, and those
after it wait too. At most eight descriptors lie between ``DMA_HEAD`` and
``DMA_FETCH``. Completions are written in index order, so a completion waits
for those of every earlier descriptor, and ``DMA_HEAD`` advances when the
response to a completion write has arrived. When software sees ``DONE``, the
completion and the written-back buffer are both in memory.

The frames of one ring pass the gate in index order. Acyclic frames of a ring
may be in flight together, within the slot limit. A mailbox frame is released
to the gate only when no earlier mailbox frame of its ring is in flight, so
the mailbox frames of one ring are exchanged one at a time and in order.

Errors
~~~~~~

A descriptor is malformed when ``LENGTH`` is zero or above 1,492, when
``BUFFER`` has any of bits [3:0] set, or when a reserved field is not zero.
A malformed descriptor, an error response to its descriptor read or to a
buffer read, and a rejected frame are completed without launching anything.
The slot of a frame is freed when its completion result is known.

While the ring is running, a frame is rejected as ``TOO_LONG`` as soon as it
is fetched when its time on the wire plus ``RING_GUARD`` exceeds
``RING_GAP``. Its time on the wire is 8 ns for each byte of preamble, frame,
FCS and gap, that is 8 × (8 + max(60, 22 + ``LENGTH``) + 4 + 12) ns. A frame
is rejected as ``GATE_TIMEOUT`` when it has been ready at the gate for longer
than ``DMA_GATE_TIMEOUT`` without being released. The wait at the gate is
counted in time that a step or load of the system time does not move, so a
step during the wait neither lengthens nor shortens it. A released frame that
reaches its deadline is ``LOST``.

Every result other than ``RETURNED`` logs one record: ``ERR_DMA_AXI`` for
details 1, 3 and 4, ``ERR_DMA_DESCRIPTOR`` for ``MALFORMED``,
``ERR_DMA_TOO_LONG``, ``ERR_DMA_GATE_TIMEOUT``, ``ERR_LOST`` for ``LOST`` and
``ERR_WKC_SHORT`` for ``WKC_SHORT``. The ``ERR_LOST`` record is the ring's,
logged when the frame's tag retires, so it holds the tag and not the
descriptor index. An error response to a completion write
logs ``ERR_DMA_AXI`` and the descriptor still counts as completed. ``LOST``,
``REJECTED``, ``ERROR`` and an error response to a completion write raise
``DMA_ERROR``, increment ``DMA_FAILED`` and set ``DMA_ERROR_INDEX``.
``WKC_SHORT`` counts as a normal completion. A descriptor whose read got an
error response raises no ``DMA_DONE``, because its ``IRQ`` flag is not known.

With ``HALT_ON_ERROR`` clear the DMA skips a failed descriptor and carries on.
With it set, a failure sets ``HALTED`` and raises ``DMA_HALTED`` when the
failed descriptor's completion has been written. The DMA then
fetches no further descriptor, and every descriptor already fetched goes on to
its completion. ``RESTART`` clears ``HALTED`` and fetching resumes at
``DMA_FETCH``, so the failed descriptor is not fetched again. ``RESTART``
while the DMA is not halted has no effect. Clearing ``ENABLE`` stops fetching
in the same way without a failure, and descriptors already fetched complete.

A ring that is disabled while DMA frames wait at its gate or are in flight
does not stop the DMA. A waiting frame is released or reaches
``DMA_GATE_TIMEOUT``, and a frame in flight retires at its deadline as
``LOST``.

Meeting points
--------------

Where two requests can meet on one address or resource, the outcome is given
below. Where it says the order is free, a test accepts either order, and the
reference model must allow both.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - AXI write to the output image and output swap in the same cycle
     - A swap is due only while a commit is pending, so the write burst is
       refused with SLVERR and writes nothing. A burst accepted before the
       commit finishes in the old back bank before the swap.
   * - AXI write to the output image and output commit in the same cycle
     - The order is free. The burst is either written into the bank that the
       commit swaps, or refused with SLVERR and not written.
   * - AXI read of the input image or status words and input swap
     - A burst accepted before the swap became due is read from the old front
       bank and the swap waits for it. One accepted later waits and reads the
       new front bank.
   * - two AXI writes to the same image byte
     - The burst accepted first writes first, whatever the IDs, and the later
       value remains.
   * - AXI read and AXI write of the same image byte, both in progress
     - The order is free, unless the read was accepted after the write's
       response, in which case it returns the written value.
   * - output commit and the output swap point in the same cycle
     - The commit takes effect at the first swap point after the cycle in
       which it is executed. A commit whose write response came before the
       swap point is always used by it.
   * - AXI-Lite read and write of one register, both in progress
     - The order is free. A read issued after the write's response returns
       the written value.
   * - table write to the shadow and table commit
     - The register port executes writes one at a time in the order issued.
       A table write that precedes the commit is part of the commit. One that
       follows it is refused with SLVERR while ``BUSY`` is set.
   * - table commit while frames built from the old bank are in flight
     - The swap happens at the next slow cycle. The old bank stays ``BUSY``
       until its last frame has retired and the copy has finished. Returns of
       those frames are checked against the bank recorded at their build.
   * - two copies of one tag accepted on P and S in the same cycle
     - The order is free and the merged result is the same either way. When
       both have hop count N, the copy from P is used and the copy from S is
       dropped.
   * - a copy stored in its receive buffer in the cycle its tag's deadline
       falls due
     - The deadline wins. The tag retires as lost, and the copy is dropped,
       logged as ``ERR_UNKNOWN_TAG`` and counted in ``RING_DROPPED``. A copy
       stored in an earlier cycle counts as arrived, and the tag does not
       retire lost while every copy it expects has arrived. A tag never
       retires before its deadline, and a copy accepted before retirement
       counts even if it was stored after the deadline.
   * - acyclic frame and the next cyclic launch on a port
     - The acyclic frame is released only if max(now, end of the port's
       current frame) plus its time on the wire plus ``RING_GUARD`` is at or
       before the port's next cyclic launch, on every port it launches on.
       Otherwise it waits. A cyclic launch is never delayed. The release
       does not count the time from the gate's decision to the frame's
       first preamble byte, at most 100 ns, so a frame can end, with its
       gap, up to 100 ns inside ``RING_GUARD``.
   * - acyclic frame released on a disabled ring and a later enable
     - The frame ends a guard band before the first cyclic launch of the new
       run, under the conditions given in Ring settings and status.
   * - disable and enable of a ring in quick succession
     - The enable is refused while ``DRAINING`` is set. Once it is accepted,
       the new run starts at ``RING_START`` and its first slow cycle is
       complete, whatever the frames of the earlier run still do.
   * - time step and frames already requested
     - Every frame of the step cycle that has not reached its MAC is not
       launched, retires ``NOT_LAUNCHED`` with zero inputs and WKCs, and logs
       ``ERR_BUILD_LATE`` or ``ERR_TX_LATE``, whether its build time came
       before the step or not. A frame of an earlier cycle launches at its
       offset in the new time, or is not launched when that time has passed
       or is too close, and frames of later cycles launch on the grid of the
       new time (Ring settings and status).
   * - time step during a table swap
     - A swap that has not happened by the step happens at the first slow
       cycle that begins after it.
   * - several acyclic frames of one ring ready at the gate
     - Forwarded frames go first, then DC engine frames, then DMA frames, each
       kind in its own order.
   * - statistics read and statistics clear
     - The register port executes them one at a time in a free order. The
       read returns either the count before the clear or the count of events
       since it.
   * - counter event and statistics clear in the same cycle
     - The clear goes first and the event is counted after it.
   * - error log pop and new record in the same cycle
     - Both take effect. A pop of an empty log returns empty and the new
       record stays. A new record that arrives when the log is full is kept
       if a pop takes place in the same cycle.
   * - several error records in the same cycle
     - All are kept unless the log fills. Their order is free.
   * - ``IRQ_STATUS`` write-one-to-clear and a new cause in the same cycle
     - The new cause wins and the bit stays set.
   * - ``LATCH_STATUS`` clear and a new edge in the same cycle
     - The new edge is recorded and ``VALID`` stays set.
   * - time load or step and time snapshot in the same cycle
     - The snapshot holds the time and epoch before the command, and the next
       snapshot shows the new time with the incremented epoch.
   * - software time command and servo step on the same tick
     - The software command is applied and the servo step is dropped.
   * - DMA restart while a descriptor is being fetched
     - Fetches in progress complete normally and are never repeated.
       ``RESTART`` resumes at ``DMA_FETCH``. A restart while not halted has no
       effect.
   * - DMA halt while frames of earlier descriptors are in flight
     - They run to completion and their completions are written in order.
   * - two datagrams of one cycle with overlapping input areas
     - The order of the writes is free, and the overlapping bytes hold the
       value of one of them.

Port MAC
========

``bdc_mac`` joins one GMII port to the core. Its transmitter sends frames from
the core with preamble, SFD and FCS, and starts a timed frame on an exact
transmit count. Its receiver finds the SFD, stamps it with the receive count,
strips and checks the FCS, and passes the frame to the core with a status.
Each direction crosses into the core through its own asynchronous FIFO of
``Cfg.mac_fifo_depth`` words (32 by default), and the transmit reports cross
through a FIFO of four entries. Statistics are counted in the core domain.
The block has four instances.

The unit is split into ``bdc_mac_tx`` (transmit domain), ``bdc_mac_rx``
(receive domain), ``bdc_mac_rx_out`` (receive output stage in the core
domain), ``bdc_mac_stats`` and ``bdc_mac_crc32``. The shipped build is
``rtl/bdc_mac.f``.

Ports
-----

The word, report, receive and statistics types are type parameters
(``tx_t``, ``report_t``, ``rx_t``, ``stats_t``) with the package structs as
defaults.

===================  =====  ==========================  ==========================================
Signal               Dir    Type                        Description
===================  =====  ==========================  ==========================================
clk                  in     1                           core clock
rst_n                in     1                           core reset
tx_valid             in     1                           transmit word offered
tx_ready             out    1                           transmit word taken
tx_word              in     ``bdc_mac_tx_t``            transmit word, timing fields read at sof
report_valid         out    1                           one report per frame, no back-pressure
report               out    ``bdc_mac_tx_report_t``     frame outcome and SFD count
rx_valid             out    1                           receive word offered
rx_ready             in     1                           receive word taken
rx_word              out    ``bdc_mac_rx_t``            receive word, status and count at eof
link_up_core         out    1                           link status as the PHY gives it
rx_domain_ready      out    1                           receiver running, as the core sees it
rx_enable            in     1                           frames may start while high
tx_domain_ready      out    1                           transmitter out of reset, as the core sees it
stats                out    ``bdc_mac_stats_t``         counters
stats_clear          in     1                           clear every counter
gmii_tx_clk          in     1                           transmit clock, 125 MHz
gmii_tx_rst_n        in     1                           transmit reset
tx_count             in     32                          shared transmit count
gmii_txd             out    8                           transmit data
gmii_tx_en           out    1                           transmit enable
gmii_tx_er           out    1                           transmit error
gmii_rx_clk          in     1                           receive clock from the PHY
gmii_rx_rst_n        in     1                           receive reset
rx_count             in     32                          receive count of this PHY clock
gmii_rxd             in     8                           receive data
gmii_rx_dv           in     1                           receive data valid
gmii_rx_er           in     1                           receive error
link_up              in     1                           link status from the PHY, asynchronous
===================  =====  ==========================  ==========================================

Transmit
--------

A frame is a run of words from one with ``sof`` to one with ``eof``. Every
word but the last carries four bytes. The core gives 60 to 1514 bytes and
must push at least one word every eight core cycles once the first word of a
frame is in, so the FIFO never runs dry under a frame.

The transmitter looks at a new frame only when the port is idle. An untimed
frame starts as soon as twelve idle bytes have passed since the previous
frame. On the wire a frame is seven bytes of ``0x55``, the SFD ``0xD5``, the
frame bytes, and the FCS (CRC-32, least significant byte first), followed by
at least twelve idle bytes.

A timed frame has its first preamble byte on ``gmii_txd`` in the transmit
cycle whose ``tx_count`` equals ``launch_count``, so its SFD is on the pins at
``launch_count + 7``. The start is decided one cycle earlier, which gives a
minimum start latency of one count. The frame is late, discarded whole and
reported late when the signed difference ``launch_count - tx_count`` at the
idle port is below one, or when it reaches one before twelve idle bytes have
passed. A late frame is taken from the FIFO at one word per transmit cycle.

If the next word of a started frame is not in the FIFO when it is needed, the
frame ends with one byte sent with ``gmii_tx_en`` and ``gmii_tx_er`` both
set, the rest of its words are discarded, and it is reported aborted.

Every frame taken from the FIFO gives exactly one report, after its last byte
left the pins or after its last word was discarded. Exactly one of
``launched``, ``late`` and ``aborted`` is set. ``sfd_count`` is the transmit
count of the SFD cycle for launched and aborted frames, and
``launch_count + 7`` for late frames. Reports come in FIFO order.

Receive
-------

The receiver takes a preamble of zero to seven bytes of ``0x55`` followed by
``0xD5``. Any other start (eight or more preamble bytes, another byte, or
``gmii_rx_er`` in the preamble) is ignored until ``gmii_rx_dv`` falls. A frame
is ignored in the same way when ``rx_enable`` is low as its first byte is
taken, and the top level drives ``rx_enable`` with the port's readiness. The
receive side sees ``rx_enable`` through a two-stage synchronizer, which
matches the two register stages of the data, so a frame whose ``gmii_rx_dv``
rises from the first receive edge after ``rx_enable`` rises is received.
Every byte after the SFD belongs to the frame until ``gmii_rx_dv``
falls or the link is lost. The last four bytes are the FCS, which is checked
and not delivered. ``sfd_count`` is the ``rx_count`` of the cycle in which the
SFD was on ``gmii_rxd``, and every word of the frame carries it.

The status is valid in the word with ``eof`` and zero in the others. Its
flags are set as follows, where length counts the bytes after the SFD
including the FCS.

================  ===================================================================
Flag              Set when
================  ===================================================================
fcs_error         the CRC over the frame fails, or length is below four
runt              length is below 64
oversize          length is above 1518; only the first 1514 bytes are delivered
rx_error          ``gmii_rx_er`` was set in any byte of the frame
truncated         the link was lost, or the receive side was reset, during the frame
overflow          the receive FIFO had no room; the rest of the frame was dropped
================  ===================================================================

A frame whose length is four or less is delivered as one byte of zero with
its flags. ``link_up`` passes through a two-stage synchronizer and the data
through two register stages, so a link lost in the same cycle as
``gmii_rx_dv`` falls still marks the frame truncated. While the link is down
the pins are ignored.

A data word is written to the FIFO only if one entry stays free after it, so
the end word of a frame always has room once any of its words is in. When the
FIFO is full, the remaining data words of the frame are dropped and its end
word carries ``overflow``.

A frame that finds the FIFO full from its first word to its end is counted by
the receiver, which holds up to 255 such frames. For each of them, in frame
order, one end word of one zero byte with ``sof``, ``eof`` and ``overflow`` set
and ``sfd_count`` zero is written as soon as the FIFO has room. The words of a
later frame wait behind these, so that frame overflows too. Every received
frame therefore reaches the core with its status, and is counted under
``overflows`` and logged by the receive buffer. An assertion checks that the
count never saturates, which would take 255 minimum frames (171 µs) with the
FIFO full throughout.

Statistics
----------

The counters are 32 bits wide, wrap, and count in the core domain from the
receive words the core takes and from the reports.

==============  ==========================================================
Counter         Counts
==============  ==========================================================
frames_out      reports with ``launched`` or ``aborted``
bytes_out       frame bytes and FCS of the frames reported ``launched``
frames_in       received frames, failing ones included
bytes_in        delivered bytes and FCS of the frames with no status flag
fcs_errors      received frames with ``fcs_error``
runts           received frames with ``runt``
oversize        received frames with ``oversize``
rx_errors       received frames with ``rx_error``
aborted         reports with ``aborted``
overflows       received frames with ``overflow``
late            reports with ``late``
==============  ==========================================================

A frame with several status flags counts only under the first of
``overflow``, ``rx_error``, ``truncated``, ``oversize``, ``runt`` and
``fcs_error``, the order of the error log. ``truncated`` has no counter of its
own, so a truncated frame counts under ``frames_in`` alone. An event reaches its counter one
core cycle after the handshake or report. ``stats_clear`` zeroes every
counter, and an increment that reaches a counter in the same cycle as the
clear is kept.

Latencies
---------

The transmit and receive counts need no correction inside the MAC: the
reported transmit ``sfd_count`` and the SFD on ``gmii_txd`` are in the same
transmit cycle, and the receive ``sfd_count`` is the count of the cycle in
which the SFD was on ``gmii_rxd``. The time base calibrates only what lies
outside the block. The figures below were measured by ``make test
TEST=mac_unit``.

========================================================  ========================
Path                                                      Figure
========================================================  ========================
timed start to ``tx_count``                               exactly ``launch_count``
SFD on ``gmii_txd`` to reported count                     0 counts
SFD on ``gmii_rxd`` to stamped count                      0 counts
push of a 60-byte untimed frame to an idle port, report   293 to 296 core cycles
========================================================  ========================

The report of a launched frame follows its last FCS byte, so the push to
report figure grows by one transmit cycle (3.84 core cycles) per frame byte.

The next table gives the rising edge of ``clk``, counted from the release of a
reset, at which the core side is ready again. The figures follow from the edge
counts of the handshakes under Resets and hold at every phase of the clocks,
for a core reset of at least 16 core cycles and a GMII reset of at least one
cycle of its own clock. A shorter reset adds the rest of its handshake. Every
request falls only after its answer has been seen on seven consecutive edges
of the clock of the reset side, as "Common wrappers", Synchronizers and clock
gate gives. After a transmit reset the request falls at the ninth transmit
edge after the release. After a receive reset the receiver runs from the
eleventh receive edge, once its FIFO takes words, and its request falls nine
receive edges later. After a core reset the request to the receive side falls
at the ninth core edge, the receiver runs from the fourth receive edge after
that, and its request falls nine receive edges later. The core side is ready
at the third core edge after the fall of the request (two edges of
synchronizer and one of the answer register), and it takes the first word
offered at the next edge. The transmit FIFO takes its first word at the
eleventh core edge after a core reset, as "Common wrappers", Asynchronous FIFO
gives for a side's own reset. A synchronizer flop that resolves late adds one
edge of its own clock, which the last column allows for on every crossing of
the path. ``make test
TEST=mac_unit`` checks the first column at every reset of these lengths that
it applies in mid-run.

=================================================  ==============  ======================
Path                                               Core edge       With late synchronizers
=================================================  ==============  ======================
``gmii_tx_rst_n`` rises to ``tx_domain_ready``     37th or 38th    37th to 39th
``gmii_tx_rst_n`` rises to first word taken        38th or 39th    38th to 40th
``gmii_rx_rst_n`` rises to ``rx_domain_ready``     79th or 80th    79th to 81st
``rst_n`` rises to first word taken                11th            11th
``rst_n`` rises to ``rx_domain_ready``             58th to 61st    58th to 66th
=================================================  ==============  ======================

Resets
------

Each domain can be reset alone. No register is cleared by the reset of
another domain. Each domain learns of a reset elsewhere through a handshake
on its own clock (``bdc_reset_bridge``, see "Common wrappers", Synchronizers
and clock gate), which sees a reset of any length, so every core-side output
changes only at a rising edge of ``clk`` outside the core reset.

No port takes a transfer while the logic behind it is in reset, with one
exception. The write side of the transmit FIFO is core logic, so
``tx_ready`` stays high after ``gmii_tx_rst_n`` falls until the second core
edge (the third if a synchronizer flop resolves late). Words taken up to that
edge are flushed with the FIFO: they never reach the pins and give no report.

=================  ===================================================================
Reset              Effect
=================  ===================================================================
``gmii_tx_rst_n``  The transmitter sends idle at once, cutting a frame in progress
                   without an error byte. Both transmit FIFOs are flushed, and no
                   report is given for the frames they held. ``tx_ready`` and
                   ``tx_domain_ready`` fall at the second core edge after the reset
                   falls (the third if a synchronizer flop resolves late) and stay low
                   for at least two core cycles, however short the reset. Words of a
                   frame that the core goes on pushing after the release without
                   ``sof`` are discarded.
``gmii_rx_rst_n``  The receiver drops its input and the receive FIFO is flushed.
                   ``rx_domain_ready`` falls at the second or third core edge after
                   the reset falls, and ``link_up_core`` is unchanged, because a
                   receive reset is not a link event. After the release the receiver
                   is held until the receive FIFO takes words again (from the
                   eleventh receive edge), and ``rx_domain_ready`` rises once the
                   core has seen the receiver run. The output stage closes a frame
                   that the core had begun to take with one zero byte and
                   ``truncated``, and keeps the cut due while the core stalls. It takes no word while
                   ``rx_domain_ready`` is low. A frame whose preamble starts once
                   ``rx_domain_ready`` is high is received while ``rx_enable`` is
                   high.

                   The top level holds ``rx_enable`` low until the port is ready, so
                   a frame that starts between the release and the rise of
                   ``rx_domain_ready`` is dropped whole there. It reaches neither the
                   core nor the counters. The held receiver ignores its pins, and
                   once it runs it skips a frame already past its SFD up to the fall
                   of ``gmii_rx_dv``. With ``rx_enable`` high, a frame whose preamble
                   byte or SFD the running receiver takes is received, and its words
                   wait in the FIFO until ``rx_domain_ready`` rises.
``rst_n``          Every FIFO is flushed on both sides and the counters clear. The
                   core reset clears no register of a GMII domain. The transmitter
                   sees the core reset two transmit edges after it falls and ends a
                   frame in progress with one byte with ``gmii_tx_er`` high in place
                   of the next byte, then drops ``gmii_tx_en``. That frame is not
                   reported, and nothing is sent until the core has released the
                   handshake. A register of the receive domain holds the receiver in
                   reset from the third receive edge after the fall until the
                   handshake has ended and the receive FIFO takes words again, so
                   frames received meanwhile are dropped. ``rx_domain_ready`` is low
                   from the reset until the core has seen the receiver held and
                   running again. A frame that starts between the release and the
                   rise of ``rx_domain_ready`` is treated as after a receive reset.
=================  ===================================================================

A reset does not keep the inter-frame gap: a frame can follow a frame cut by a
transmit reset with fewer than twelve idle bytes.

Verification
------------

The unit testbench ``bdc_mac_tb`` holds its own CRC-32 (a most significant bit
first form on reversed bytes), a receive model that predicts payload and
status, and counts the statistics as "Interface", section Port statistics,
gives them. It sends every frame length from 60 to 1514 bytes in random order
with random preambles and gaps, mixed with runts, oversize frames, FCS errors,
``gmii_rx_er``, link loss, frames without a preamble and ignored preambles,
while the core side applies random back-pressure. The transmit side is checked
byte for byte on the pins, including preamble, SFD, FCS and gap, for random
untimed frames and timed frames, and every report is checked. Directed cases
cover exact launches on the twelve-byte gap, late frames (one byte short of
the gap, count passed, count half the counter away, overlap with a long
frame), an underrun, a receive overflow in which at least three frames find
the FIFO full from start to end and every frame must reach the core, both
sides of the statistics clear, frames whose first byte is the SFD, frames that
start while ``rx_enable`` is low (one of them still in progress when it
rises), a reset of each domain alone mid-frame followed by a frame once the
port is ready, a receive reset of 1 ns placed between two core clock edges in
mid-frame, which the core must see, and a transmit reset of 1 ns between two
core edges, which must hold ``tx_domain_ready`` low for at least two core
cycles. After a receive reset and after a core reset, a frame whose
``gmii_rx_dv`` rises in the first receive cycle after the release must reach
neither the core nor the counters. The receive reset is then repeated between
frames, with a frame as soon as the port is ready. A ``sof`` word is offered
as a transmit reset falls, and the words taken before ``tx_ready`` falls (two
or three) must give no bytes on the pins and no report. The testbench drives
``rx_enable`` with ``rx_domain_ready``, as the top level does. Every wait for
``tx_domain_ready`` or ``rx_domain_ready`` after a release fails past the
2.048 µs that "Interface", Receive reset and Transmit reset allow. After the 1
ns transmit reset ``tx_domain_ready`` must fall at the second or third core
edge. Every release in mid-run of a reset that lasts the lengths given under
Latencies is checked against the first column of its reset table, and the
start-up and the 1 ns transmit reset only against the limit. A monitor checks
that every core-side output, and the outputs of the receive and report FIFOs
that core registers take, change only at a rising core edge outside the core
reset. A frame cut by a core reset must end with exactly one error byte within
five transmit cycles of the reset, its bytes before it a prefix of the frame.
A transmit reset must drop ``gmii_tx_en`` and ``gmii_tx_er`` at once, with no
error byte. Each seed must cut one frame each way. The core clock is 2.0833
ns, the transmit clock 8 ns and the receive clock 8 ns off by a per-seed
amount within 100 ppm. ``tx_count`` starts near its wrap.

The testbench does not reach counter wrap, and does not check the exact
boundary of the minimum start latency, because the FIFO crossing time is not
fixed to a cycle.

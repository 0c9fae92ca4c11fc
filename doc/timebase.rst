Time base
=========

``bdc_timebase`` keeps the system time of the block, applies the rate
correction, steps and loads of the servo and the registers, and keeps one time
map per GMII clock domain. The maps let other units turn a GMII count into
system time (``bdc_count_to_time``) and a system time into the nearest GMII
count (``bdc_time_to_count``). The time base and its maps run on the core
clock ``clk`` with the asynchronous reset ``rst_n``. Each GMII domain has its
own free-running counter, ``bdc_gmii_counter``, on its own clock and reset.

System time
-----------

System time (``bdc_time_t``) is a 64-bit nanosecond count with a 32-bit
fraction in units of 2^-32 ns. Every core tick adds 2 ns and 357,913,941
fraction units. A remainder modulo 12 gathers 4 on every tick, and each time it
reaches 12 one more fraction unit is added, because 2^32 mod 12 is 4. Three
nominal ticks therefore add exactly 6.25 ns, and the time is never rounded.
The applied rate (``rate``, signed, in units of 2^-32 ns per tick) is added to
the fraction on every tick. A requested rate outside ±4,473,924 units (500 ppm
of 25/12 ns) is clamped to that limit.

The published value is ``system_time``, and every reader sees the same
coherent value in the same cycle. It is zero in reset and advances by one tick
on every rising edge of ``clk`` from the first edge after ``rst_n`` rises.
The nanosecond count wraps modulo 2^64.

The counter is a recurrence, so it is split into the fraction and two 32-bit
halves of the nanosecond count. Each part adds the registered carry of the
part below it one tick later, and the lower parts are delayed to match before
they are published. No stage holds more than one 32-bit add.

Control
~~~~~~~

``ctrl`` (``bdc_time_ctrl_t``) carries three one-cycle commands. A command
asserted in cycle c is first seen in ``system_time`` in cycle c+6. Commands in
consecutive cycles are all applied, each in its own cycle.

==============  =====  ===================================================
Field           Width  Meaning
==============  =====  ===================================================
``step``        1      add ``step_ns`` to the time
``step_ns``     64     signed step in ns
``rate_valid``  1      take ``rate`` as the new rate correction
``rate``        32     signed rate in 2^-32 ns per tick, clamped
``load``        1      set the time to ``load_ns`` ns with a zero fraction
``load_ns``     64     time to load, in ns
==============  =====  ===================================================

A step adds to the nanosecond count and keeps the fraction and the remainder.
A load sets the nanosecond count and clears the fraction and the remainder.
Neither changes the rate. When ``load`` and
``step`` are asserted together the load is taken and the step is dropped.
Every step and load increments ``epoch`` (modulo 256) in the cycle in which
``system_time`` first shows it. A new rate shows on the ``rate`` output in
cycle c+2.

Assertions check that three nominal ticks add exactly 6.25 ns, that a nominal
tick adds 25/12 ns rounded down or up by one unit, that without a step or load
the time moves forward by one tick within the rate limit, and that the epoch
moves only with a step or load.

Ports
~~~~~

=================  =====  ==================  ===================================================
Port               Dir    Type                Description
=================  =====  ==================  ===================================================
clk                in     1                   core clock
rst_n              in     1                   core reset, active low
ctrl               in     ``ctrl_t``          step, load and rate commands
system_time        out    ``bdc_time_t``      system time
epoch              out    8                   step epoch
rate               out    32, signed          applied rate after the clamp
gmii_tx_clk        in     1                   shared transmit clock
gmii_tx_rst_n      in     1                   transmit reset, released in its domain
gmii_tx_count      out    32                  transmit count, in the transmit domain
tx_map             out    ``map_t``           time map of the transmit domain
gmii_rx_clk        in     4                   receive clocks
gmii_rx_rst_n      in     4                   receive resets, each released in its domain
gmii_rx_count      out    4 x 32              receive counts, each in its own domain
rx_map             out    4 x ``map_t``       time maps of the receive domains
=================  =====  ==================  ===================================================

The type parameters default to ``bdc_time_ctrl_t`` and ``bdc_time_map_t``.

GMII counters
-------------

``bdc_gmii_counter`` holds a 32-bit count that increments on every rising
edge of its clock and is zero in reset. It gives the count in binary
(``count``) and in Gray code (``gray``), both registered. The count takes the
value 1 on the first rising edge after its reset rises. The MACs stamp the SFD
of each frame with the binary count of their domain.

Time maps
---------

Each map gives the system time at which one recent count began, so any nearby
count can be placed in system time by adding whole periods. The Gray code of
each count crosses into the core through ``bdc_sync_gray``. One observation of
a count change carries up to one core period of synchronizer uncertainty, but
the 480 MHz and 125 MHz clocks beat through 25 phases every 200 ns, 83 ps
apart. The map therefore collects a window of ``Cfg.map_window`` (32)
consecutive count changes, refers each one back to the first count of the
window with the measured period, and keeps the earliest. The earliest arrival
is late by a part of one beat step, so the map error stays within about
±42 ps.

Each arrival is referred back with a fixed latency that is calibrated out. It
is one GMII period for the Gray register inside the synchronizer, two core
ticks for the second synchronizer flop and the capture register, and 1/50 of a
core tick, the mean lateness of the earliest of 25 beat phases. The map time
(``at``) is then the system time of the rising GMII edge at which the counter
took the value ``count``.

The period of each domain is measured against system time, because the PHY
clocks may be up to ±100 ppm off and system time follows the reference node.
The map compares its own estimates of the same edge a baseline of counts
apart. The baseline starts at 128 counts after a reset and doubles on one
anchor up to 16,384 counts, and from then on each period estimate uses a
fresh baseline of 16,384 counts.

The rate correction is taken out of every measurement, so the period is kept
at the nominal rate and a rate change within a baseline does not bias it. The
time base sums the applied rate on every tick (``rate_sum``, 48 bits, in step
with the published fraction), and the map subtracts the sum over the
baseline from the span of system time, and the sum since the first arrival of
a window from every arrival in it. The time base also gives the skew that the
applied rate adds to a GMII period, rate × 96/25 (``rate_skew``), formed as
rate × (4 − 41/256) and rounded to nearest. The published ``skew`` is the
nominal period less 8 ns plus that term, in units of 2^-32 ns per count. It
follows a new rate five core cycles after it shows on the ``rate`` output,
with no new window needed.

========  ======  =========================================================
Field     Width   Meaning
========  ======  =========================================================
valid     1       the map may be used
count     32      first count of the last complete window
at        96      system time at which ``count`` began
skew      28      period at the applied rate less 8 ns, signed, 2^-32 ns per count
========  ======  =========================================================

A new map is published at the end of every window, that is once every 32
counts (256 ns), and all four fields change in the same cycle. At publication
``count`` is about 32 counts old. Between publications only ``skew`` changes,
when the rate does.

A conversion extends the map with the rate that runs when it is made. After
a rate change of Δ units the period changes by Δ × 96/25 units per count, so
a conversion is off by that much for every count between the change and the
count that the map starts from, or the count converted, whichever lies on the
other side of the change. Until a window that starts after the change has
been published, up to 72 counts after the change, a conversion forward is
off by at most 72 such steps, 0.58 ns for a change from −500 ppm to
+500 ppm. A count from before the change converted after it is off by one
step for every count between it and the change.

Validity
~~~~~~~~

A map is invalid while its domain is in reset, from at most three core cycles
after the reset is asserted, and after a core reset. The first count change
after a reset is not used, because its arrival time is not an edge time. The
map becomes valid after the first period estimate, no later than 194 counts
plus 24 core cycles (1.6 µs) after the domain reset rises or the core reset
rises, whichever is later. Until the baseline reaches 16,384 counts the period
can be off by up to about 0.66 ps per count, so a conversion far from the map
count carries a larger error. Full accuracy is reached 16,450 counts plus 24
core cycles (131.7 µs) after the reset.

A step or load invalidates every map in the cycle in which ``system_time``
first shows it. The window in progress is dropped, and the map is valid again
no later than 34 counts plus 16 core cycles (0.31 µs) later with the period it
had. The period baseline starts again on a fresh anchor. A step or load before
full accuracy therefore moves the time of full accuracy to 16,450 counts after
it.

Conversion helpers
------------------

Both helpers take one request in any cycle and answer it after a fixed
latency, with no ready. The map is sampled together with the request, so the
answer uses one coherent map even if a new one is published meanwhile. While
``rst_n`` is low no request is taken and ``rsp_valid`` is low. No stage holds
more than one 32-bit add or one 16x16 multiply. The first stage subtracts the
map from the request, so ``req`` and ``map`` should come straight from
registers.

==============  =====  ==============  ===========================================
Port            Dir    Type            Description
==============  =====  ==============  ===========================================
clk             in     1               core clock
rst_n           in     1               core reset, active low
map             in     ``map_t``       time map of the domain
req_valid       in     1               request
req             in     ``req_t``       request payload
rsp_valid       out    1               response, a fixed number of cycles later
rsp             out    ``rsp_t``       response payload
==============  =====  ==============  ===========================================

======================  =======  ==============================  ================================
Helper                  Latency  Request                         Response
======================  =======  ==============================  ================================
``bdc_count_to_time``   6        ``count``, 32 bits              ``ok``, ``at`` (``bdc_time_t``)
``bdc_time_to_count``   7        ``ns``, 64 bits                 ``ok``, ``count``, 32 bits
======================  =======  ==============================  ================================

A request in cycle c is answered with ``rsp_valid`` high in cycle c+6 or c+7.
The default payload types are ``bdc_count_to_time_req_t``,
``bdc_count_to_time_rsp_t``, ``bdc_time_to_count_req_t`` and
``bdc_time_to_count_rsp_t``.

``bdc_count_to_time`` returns ``at + d × (8 ns + skew × 2^-32 ns)`` with d the
count less the map count, modulo 2^32 and taken as signed. The result is
exact, with no rounding. ``ok`` is set when the map is valid and d lies from
-16,384 to 16,383.

``bdc_time_to_count`` returns the count whose start is nearest to the given
time, with the map's period. ``ok`` is set when the map is valid, the time
less the nanosecond part of ``at`` lies from -131,072 to 131,071 ns, and the
skew lies from -2^25 to 2^25 - 1 (about ±977 ppm). The quotient by the period
is formed as D(1 - x + x^2), with D the distance in nominal 8 ns periods and x
the skew over 8 ns. A time closer than 10 ps to the midpoint of two counts may
give either of them.

Measured accuracy
-----------------

The figures below come from ``make test`` with the tests named, on seeds 1 to
3 under Verilator and the four-state simulator, which gave the same figures.
In ``timebase_map`` the transmit clock runs 100 ppm slow, the first receive
clock 100 ppm fast and the others at random offsets within ±100 ppm. Every
GMII clock also wanders by ±1 ppm over a 1 ms period, far faster than the
0.1 ppm/s of the specification, and the rate correction walks by up to
±0.5 ppm every 31.25 µs. The true time of each GMII edge is interpolated from
the system time of the core edges around it. Timestamps are conversions of
counts up to 2,000 counts old. The test fails if a map or a timestamp after
full accuracy is off by more than 0.1 ns. Once every domain has converged
again after a receive reset, the rate is set to +500 ppm and 300 µs later to
−500 ppm. Every 100 to 400 core cycles the maps of the transmit domain and
the first receive domain then convert a count 2,000 to 2,500 counts ahead,
and each answer is held against the true edge when that count comes. The test
fails if an answer made from 1 µs after a change on is off by more than
0.1 ns, or an earlier one by more than 0.1 ns plus 72 steps of the change.
Conversions requested in the 20 µs after each of these changes are checked
bit for bit but not held to the bound, because their counts may lie before
the change.

===============================================  ================  =========================
Figure                                           Measured          Test
===============================================  ================  =========================
map error, worst                                 53.6 ps           ``timebase_map``
map error, RMS                                   24.3 to 24.5 ps   ``timebase_map``
timestamp error, worst                           57.3 ps           ``timebase_map``
timestamp error, RMS                             24.8 ps           ``timebase_map``
forward conversion across ±500 ppm, worst        59.7 ps           ``timebase_map``
forward conversion, first µs after a change      398 ps            ``timebase_map``
map valid after a reset                          1.58 µs           ``timebase_map``
map valid again after a step                     285 ns            ``timebase_map``
time against the rational model, 10^6 ticks      exact             ``timebase_exact``
===============================================  ================  =========================

Before full accuracy the timestamp error stayed within 45 ps plus 0.66 ps per
count of distance from the map count.
``timebase_map`` also checks every
``bdc_count_to_time`` answer bit for bit and every ``bdc_time_to_count``
answer against exact rational arithmetic on the same map, including made-up
maps with skews up to the range limit, and the nearest count against the true
edge times.

``timebase_exact`` compares the published time on every tick with exact
integer arithmetic on ticks × 25/12 ns, through random rates inside, at and
beyond the limit, steps, loads, three wraps of the 64-bit count, and two core
resets in mid-run with a command in the first cycle after each.

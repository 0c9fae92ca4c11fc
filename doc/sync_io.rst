Sync and latch
==============

``bdc_sync_io`` drives the four sync outputs and timestamps the four latch
inputs. Output and input k = 2r+i belong to ring r. Every sync output runs a
pulse train on the cycle boundaries of its ring in system time, and every
latch input records the system time of its edges. The unit runs on the core
clock ``clk`` with the asynchronous reset ``rst_n`` and reads ``system_time``
and ``epoch`` of ``bdc_timebase`` straight from its outputs. In ``bdc_top`` it
drives ``sync_out`` and takes ``latch_in`` directly, its settings and records
are the sync and latch register group (``bdc_regs_sync``, "Register block"),
and ``latch_event`` is the ``LATCH`` interrupt cause.

Sync outputs
------------

Cycle n of ring r has its boundary at B = ``RING_START`` + n ×
``RING_FAST_CYCLE``, and a slow cycle begins at every n that is a multiple of
``RING_SLOW_MULTIPLE``. The unit walks these boundaries itself from the ring
settings, which cannot change while the ring runs, and takes only the first
boundary after a step from the scheduler (see Steps and loads). When the
ring's running input rises, the unit sums the slow
cycle length one fast cycle per core cycle and then walks the boundaries from
``RING_START``. The first cycle that gets a pulse is the first one whose
boundary is more than 32 ns ahead of the time when the walk reaches it. The
running input is ``RING_STATUS.RUNNING``, which rises at the first build
request, one lead time before the ring's first boundary, so that first
boundary is the first pulsed.

Each output takes its settings 32 ns before every fast boundary, at the first
edge at which the system time is at least B − 32 ns, from the values present
in that cycle. The pulse of the cycle is then fixed. ``SYNC_CTRL.SLOW`` is
taken only at boundaries that begin a slow cycle, so a change of the output's
cycle class waits for the next slow boundary, where no pulse of the old class
can still be pending. The other settings apply from the next boundary of the
output's own cycle.

A cycle gets a pulse when ``ENABLE`` is set, ``SYNC_WIDTH`` is not zero,
``SYNC_PHASE`` is below the cycle length of the output's class, and, in the
slow class, the boundary begins a slow cycle. With T = B + ``SYNC_PHASE`` and
F = T + ``SYNC_WIDTH``, the output rises two core cycles after the first edge
at which ``system_time`` is at least T, and falls two core cycles after the
first edge at which it is at least F. The two cycles are the fixed delay of
the output path (a split compare and the output flop). Only the nanosecond
count is compared, because T and F are whole nanoseconds.

The output stays high for at least one core cycle, so a width below one core
period gives a pulse of one core period. A pulse that rises while the output
is still high from the previous one takes over, which holds the output high
when the width reaches the next pulse. The output goes low one edge after the
ring's running input falls, even in mid-pulse, and is low during reset.

The walk keeps two prepared pulses per output, so the pulse of the next cycle
is ready while the current one waits for its rise. Each boundary takes five
to seven core cycles of walk. Setting ``RING_START`` far in the past
therefore delays the first pulse by about 15 ns of walk for every fast cycle
between ``RING_START`` and the enable, and the first pulses are missed when
this exceeds the lead time.

Steps and loads
~~~~~~~~~~~~~~~

A step or load of the time base changes ``epoch`` in the cycle in which
``system_time`` first shows it. The unit compares against the stepped time
from then on. The walk stops at the step and takes no further boundary until
the ring's scheduler has found the first boundary of the new time
(``bdc_sched_anchor``, see Time steps in the ring document). The scheduler
passes that boundary and its position in the slow cycle on ``grid_valid``,
``grid_ns`` and ``grid_position``. The unit registers them, drops every
prepared pulse that has not yet risen and walks on from the new boundary, so
the outputs pulse in exactly the cycles that the ring launches after the step.
A boundary that the ring runs again after a backward step is pulsed again, and
after a forward step no cycle that the ring runs is missed. A walk that is
writing a prepared pulse finishes it first, and a rise that is due in the same
cycle is sent before the boundary is taken.

Until the new boundary is taken, the pulses already prepared follow these
rules, so a step never gives a runt pulse and never holds the output high.

* A pulse in progress keeps the width it had left before the step, in whole
  nanoseconds less 2 ns for the tick of the step, counted from the stepped
  time. Its fall is placed again within two core cycles, and it is never
  further ahead than ``SYNC_WIDTH``.
* A rise that a forward step passes, with the stepped time still before F,
  is sent at once with its full width.
* A rise that a forward step passes together with its fall is dropped.
* A rise that lies ahead after the step waits for its time in the new scale.

A rise first seen in the cycle of a step, or on the first compare of a pulse
prepared after its time, counts as passed by the step. Steps on consecutive
cycles keep the width left at the first of them, so the pulse can be up to
two core periods longer. A pulse in progress when the new boundary is taken
is kept.

Latch inputs
------------

Each input passes through ``bdc_sync_bit`` with two stages. An edge is seen
when the synchronized level differs from the level one cycle before. The time
recorded is the nanosecond part of the system time of the edge that first
sampled the new level, which the unit takes from a copy of ``system_time``
one cycle old. No subtraction is needed, and the fixed delay of the
synchronizer is removed exactly. The record is written two core edges after
the edge that first sampled the pin.

Every input has its own rising and falling record. An enabled edge that finds
its ``VALID`` bit clear, or cleared in the same cycle, records its time and
sets ``VALID``. An enabled edge that finds ``VALID`` set sets ``MISSED`` and
leaves the time alone. A clear of ``MISSED`` in the cycle of a missed edge
leaves ``MISSED`` set. Each recorded edge raises ``latch_event`` for one
cycle, which is the ``LATCH`` interrupt cause.

The synchronizer leaves reset low, so a pin held high through reset would look
like a rising edge. Edges are therefore counted only from the fourth core edge
after reset, and an edge first sampled by the first edge after reset is not
recorded.

Ports
-----

================  =====  ========================  ==============================================
Port              Dir    Type                      Description
================  =====  ========================  ==============================================
clk               in     1                         core clock
rst_n             in     1                         core reset, active low
ctrl              in     ``ctrl_t``                sync and latch settings, latch clears
status            out    ``status_t``              latch records and ``latch_event``
ring_ctrl         in     2 x ``ring_ctrl_t``       ring settings, of which ``start_ns``,
                                                   ``fast_cycle_ns`` and ``slow_multiple``
ring_running      in     2                         ``RING_STATUS.RUNNING`` of each ring
grid_valid        in     2                         first boundary after a step found, per ring
grid_ns           in     2 x 64                    that boundary, in ns
grid_position     in     2 x 16                    its position in the slow cycle
system_time       in     ``bdc_time_t``            system time of ``bdc_timebase``
epoch             in     8                         step epoch of ``bdc_timebase``
sync_out          out    4                         sync outputs, bit k = 2r+i
latch_in          in     4                         latch inputs, asynchronous, bit k = 2r+i
================  =====  ========================  ==============================================

The type parameters default to ``bdc_sync_io_ctrl_t``,
``bdc_sync_io_status_t`` and ``bdc_ring_ctrl_t``. The settings hold, per
output, ``enable``, ``slow``, ``phase_ns`` and ``width_ns``
(``bdc_sync_out_ctrl_t``), and per input the ``latch_rise`` and
``latch_fall`` enables and ``latch_clear``, a one-cycle mask in the bit order
of ``LATCH_STATUS``. The status holds per input the four status bits and the
two 64-bit times (``bdc_latch_record_t``).

Latency and resolution
----------------------

=========================================  =====================================================
Quantity                                   Figure
=========================================  =====================================================
sync edge after its programmed time        two core cycles after the first edge at or past it
settings taken for a cycle                 in the cycle that first reaches B − 32 ns
sync output after the ring stops           one core cycle
latch resolution                           one core period (2.083 ns)
latch record after the first sample        two core edges
first edge recorded after reset            first sampled by the second core edge after reset
=========================================  =====================================================

Verification
------------

The testbench in ``dv/unit/sync_io`` drives the unit from a real
``bdc_timebase`` and checks the sync outputs on every core cycle against a
cycle model written from the rules above. The model takes the boundaries,
settings and samples of the time as the unit sees them and predicts the value
of every output two cycles ahead. Random settings are written at random
instants, half of them in mid-pulse, with random rate corrections up to the
clamp. Ring 0 runs fast cycles of 8 to 12 µs, below the range of the
specification, so that a run sees more cycles, and ring 1 runs 31.25 µs with a
slow multiple of 2 or 3.

Around a step the exact check is relaxed for a window that covers the pulse
in progress or passed, and each pulse length is checked instead against
``SYNC_WIDTH`` within two core periods less and three more. A rise that a step
passed inside its pulse must give a pulse. Steps are taken in mid-pulse both
ways, into the window of the next pulse, over a whole pulse, backward by up to
20 µs just after a rise, on two consecutive cycles, backward by 15 to 40 µs,
forward and backward by 1 s, backward by 2 to 6 µs, as a load 2 ms ahead and
as a forward step over five cycles. The testbench stands in for the
scheduler. From 100 to 400 cycles after each step it gives the first boundary
whose build time lies at least 1,024 ns after the first value of the new time,
with a lead time of 1 to 4 µs, as "Interface" (Ring settings and status)
gives it, and the model walks on from there.

Latch edges come at random instants never on a clock edge, on one pin or on
several at once, with random enables and clears, and with a clear of all four
bits in the cycle that records an edge. Each record is checked on every cycle
against a model of the two-stage synchronizer and the record rules. The time
of each pin edge is also found in system time, by interpolation between the
two core edges around it, and the record must lie from its whole nanosecond
to one core period after it. Reset is asserted in mid-pulse, and in the first
cycle after its release the latch settings, a clear and both rings are
started. A cycle watchdog ends a run that hangs.

Copies of the unit with deliberate test bugs, each applied by hand to a copy
outside the repository, were run on seeds 1 to 3 of the final testbench under
Verilator to see that it fails. They are not part of the test suite.

=============================================  ============================================
Deliberate test bug                            Result on seeds 1 to 3
=============================================  ============================================
rise compare ``>=`` made ``>``                 sync edge mismatch on each seed
no new fall after a step in mid-pulse          fails on each seed, on seed 3 by the unit's
                                               own assertion on the fall distance
latch time one cycle late                      record mismatch on each seed
a clear wins over an edge in the same cycle    record and event mismatch on each seed
no pulse for a rise passed by a step           missing pulse on each seed
=============================================  ============================================

Measured figures
----------------

The figures below come from ``make test TEST=sync_io``, seeds 1 to 3 under
Verilator and the four-state simulator, which gave the same figures. A sync
edge time is the value of ``system_time`` at the edge that changed the
output, in whole nanoseconds.

================================================  =================  ==============
Figure                                            Measured           Test
================================================  =================  ==============
sync edge time less its programmed time           4 to 6 ns          ``sync_io``
sync edges checked to the core cycle, per seed    396 to 453         ``sync_io``
first sample of a latch edge after the pin edge   0.001 to 2.082 ns  ``sync_io``
latch edges recorded, per seed                    663 to 703         ``sync_io``
================================================  =================  ==============

Points the specification leaves open
------------------------------------

"Interface", section Latch inputs, gives t_edge ≤ t for the recorded time t,
but t is the nanosecond part of the time of the sampling edge, so t can lie up
to 1 ns below t_edge. The testbench checks the whole nanosecond of t_edge
instead. The same section's upper bound of 4.17 ns allows for a
metastable first stage, which simulation does not show.

"Interface", section Sync outputs, does not say when a rise and a fall fall on
the same edge, which a width below one core period gives. The unit sends one
core period. It also does not say which boundary a change of ``SLOW`` waits
for, what a step or load does to a pulse, or at what instant in the cycle the
settings are taken. This page gives the unit's rules. The section's "low while
the ring is not running" is followed as written, so a ring disabled in
mid-pulse cuts the pulse short.

Servo
=====

``bdc_servo`` steers the system time of the main device onto the time of the
reference node. It takes at most one sample per cycle of the reference ring,
filters it with a median of three, and either steps the time base or runs a
PI loop that sets the rate correction of ``bdc_timebase``. It runs on the core
clock ``clk`` with the asynchronous reset ``rst_n``. One update takes a few
tens of core cycles, far less than the shortest fast cycle, so one 16x16
multiplier serves both gains in turn.

This page gives the arithmetic behind "Interface", section Servo.

Samples
-------

A sample (``bdc_servo_sample_t``) carries the offset of the reference node's
time against the main device's time at the same instant, and the step epoch
of the frame that carried it. The offset is the difference of the two times
taken modulo 2^32 ns, as a signed 40-bit value in units of 1/256 ns (32 bits
of nanoseconds and 8 bits of fraction). The producer rounds the fraction to
nearest. The servo saturates the offset to 32 bits, that is to
±8,388,608 ns, before any other use.

``REF_RING`` picks which ring's sample, cycle end and hold inputs the servo
uses. The other ring's inputs are ignored.

A sample is taken when ``ENABLE`` is set, the hold input of the reference ring
is low and no update is in progress. A sample that arrives during an update
is ignored, so the producer must space samples at least 20 core cycles apart.
One sample per fast cycle of at least 31.25 µs meets this by far.

A taken sample is discarded, and counted in ``discards``, when its epoch
differs from the time base's ``epoch`` or when a step commanded by the servo
has not yet reached the time base. A step is commanded six cycles before the
time base shows its new epoch, so the second condition covers samples that
arrive in that window. Frames launched before a step therefore never reach
the loop, which prevents the second step of the design review's case R6. The
epoch is 8 bits wide, so a frame would have to stay in flight across 256 steps
to pass the check wrongly.

Update
------

Each sample that passes the epoch check is counted in ``samples`` and enters a
history of the last three. The update uses e, the median of the three, or the
newest sample while fewer than three have been taken since the history last
restarted (``settling``). The history restarts, and the next sample is the
first of a new history, on any of these events:

- the time base epoch changes (a step or load from the servo or from software);
- the servo commands a step;
- the hold input of the reference ring is asserted;
- ``ENABLE`` is clear;
- ``REF_RING`` changes.

With ``STEP_ENABLE`` set and \|e\| greater than ``STEP_THRESHOLD`` × 256 (the
threshold is in whole ns), the update is a step. The time base receives a
step of e / 256 rounded to whole ns, the integrator is cleared and the
history restarts. The rate is left as it was, so a step never changes the
rate in the same update.

Otherwise the update runs the loop. With I the integrator and L the smaller
of ``CLAMP`` and 4,473,924:

- I becomes round(``KI.MANTISSA`` × e / 2^``KI.SHIFT``) + I, clamped to ±L;
- the rate becomes round(``KP.MANTISSA`` × e / 2^``KP.SHIFT``) + I, with
  the new I, clamped to ±4,473,924.

The integrator limit is taken no larger than the rate limit, so the integrator
never winds past what the rate clamp lets through. A ``CLAMP`` of zero
disables the integral term.

Every rounding above, including the step, is to nearest with ties to even.
The mantissas are unsigned and the shifts run from 0 to 63. A product is
formed as the magnitude of e times the mantissa (48 bits), shifted with a
guard and a sticky bit, rounded, and then given the sign of e, which gives the
same result as rounding the signed quotient because ties to even is
symmetric. A rounded term over 2^28 in magnitude is held at 2^28 before the
add. It lies beyond both clamps either way, so the clamped results are exact.

Gains take effect at the next sample, because the servo samples the gains,
shifts, threshold, clamp and ``STEP_ENABLE`` together with the sample.

Hold
----

The rate is held whenever no update runs: when samples stop, while the hold
input is asserted, after ``ENABLE`` is cleared, and through the discards after
a step. The DC engine asserts the hold input of its ring while the ring's
system frames carry no time datagrams, that is before a measurement has
finished, after one has failed, and while ``DC_CTRL.REF_TIME`` is clear.
Samples that arrive under the hold input are ignored and counted nowhere, and
the history restarts when the hold ends.

``holding`` is set while the hold input of the reference ring is asserted,
and when ``hold_cycles`` consecutive cycle ends of the reference ring have
passed with no sample (a value of 0 counts as 1). Any sample of the reference
ring counts, including one that is then discarded by its epoch. A cycle end
in the same core cycle as a sample counts as a cycle with a sample. With
``hold_cycles`` at 1 this is the ``HOLD`` bit of "Interface". ``holding`` is
low while ``ENABLE`` is clear.

Arithmetic units
----------------

============  =====================================================
Quantity      Unit
============  =====================================================
offset, e     1/256 ns, signed, 32 bits after saturation
step          ns, signed, sign-extended to 64 bits
rate          2^-32 ns per core tick, signed, 32 bits
integrator    2^-32 ns per core tick, signed, 32 bits
threshold     ns, unsigned, 32 bits
clamp         2^-32 ns per core tick, unsigned, 32 bits
============  =====================================================

A positive e means that the reference node is ahead, and both the step and a
positive rate move the main device's time forward.

Ports
-----

=============  =====  ==========================  ==========================================
Port           Dir    Type                        Description
=============  =====  ==========================  ==========================================
clk            in     1                           core clock
rst_n          in     1                           core reset, active low
settings       in     ``settings_t``              register settings
sample_valid   in     2                           a sample, per ring
sample         in     2 x ``sample_t``            offset and epoch, per ring
cycle_end      in     2                           a cycle of the ring has completed
hold           in     2                           hold from the redundancy manager, per ring
epoch          in     8                           step epoch of the time base
time_ctrl      out    ``ctrl_t``                  step and rate commands to the time base
status         out    ``status_t``                state and counters for the registers
=============  =====  ==========================  ==========================================

The type parameters default to ``bdc_servo_sample_t``, ``bdc_servo_ctrl_t``,
``bdc_servo_status_t`` and ``bdc_time_ctrl_t``. The servo never asserts
``load``. ``time_ctrl`` comes straight from registers, and the status from
registers through at most one gate, so no input reaches an output in the
same cycle. ``settling`` follows ``enable`` one cycle later.

Settings
~~~~~~~~

================  =====  ===============================================
Field             Width  Meaning
================  =====  ===============================================
enable            1      ``SERVO_CTRL.ENABLE``
ref_ring          1      ``SERVO_CTRL.REF_RING``
step_enable       1      ``SERVO_CTRL.STEP_ENABLE``
kp_mantissa       16     ``SERVO_KP.MANTISSA``
kp_shift          6      ``SERVO_KP.SHIFT``
ki_mantissa       16     ``SERVO_KI.MANTISSA``
ki_shift          6      ``SERVO_KI.SHIFT``
clamp             32     ``SERVO_CLAMP``
step_threshold    32     ``SERVO_STEP_THRESHOLD``
hold_cycles       8      empty cycle ends that set ``holding``
================  =====  ===============================================

Status
~~~~~~

================  =====  =======================================================
Field             Width  Meaning
================  =====  =======================================================
running           1      enabled, and a sample taken since ``ENABLE`` was set
holding           1      hold input asserted, or samples stopped (see Hold)
settling          1      enabled, with fewer than three samples in the history
locked            1      the last update ran the loop on a full history, inside
                         the rate clamp, with no hold since
stepped           1      the last update was a step
step_event        1      one-cycle pulse with each step command
hold_event        1      one-cycle pulse when ``holding`` rises
offset            32     e of the last update, 1/256 ns
integrator        32     integrator
rate              32     last rate sent to the time base
samples           32     samples that passed the epoch check
discards          32     samples discarded by the epoch check
steps             32     steps commanded
================  =====  =======================================================

The counters wrap modulo 2^32.

Latency
-------

A sample whose ``sample_valid`` is high in cycle c gives a step on
``time_ctrl`` in cycle c+7 or a rate in cycle c+20, both for one cycle. The
time base shows a rate two cycles and a step six cycles after that. The next
sample can be taken from cycle c+7 after a step and from cycle c+20 after a
rate. A discarded sample frees the servo in cycle c+2.

The median takes two stages, the magnitude and the step rounding one, the
threshold compare one, and each product two 16x16 multiplies on the shared
multiplier. No stage holds more than one 32-bit add, one 32-bit compare pair
or one 16x16 multiply, apart from the 48-bit shift with its sticky bit.

Assertions check that every taken sample gives exactly one update within 20
cycles, that a step and a rate never come together, that the rate stays within
±4,473,924 and the integrator within its clamp, and that no sample is taken
between a step command and the new epoch or with an epoch other than the time
base's.

At the top level
----------------

``bdc_top`` has one servo. Its settings come from ``bdc_regs_servo``, which
holds ``SERVO_CTRL``, ``SERVO_KP``, ``SERVO_KI``, ``SERVO_CLAMP`` and
``SERVO_STEP_THRESHOLD`` and reads the status registers from the status, with
``hold_cycles`` at zero. Each ring gives its DC engine's samples and hold, and
its input swap as the cycle end. The DC engine of a ring takes a sample from
every returned system copy whose source datagram came back as REF_TIME with a
nonzero WKC: the source datagram's data (the reference node's time less its
delay) less the main-time datagram's data (the egress time that the builder
wrote), with the epoch of the frame's tag.

The time base takes the register block's commands, with two changes while the
servo runs. While ``ENABLE`` is set the servo's rate replaces the register's,
and a servo step goes through only on a tick with no software load or step,
so the software command wins. ``SERVO_STEP`` and ``SERVO_HOLD`` are raised by
``step_event`` and ``hold_event``.

Verification
------------

The testbench (``dv/unit/servo``) instantiates the servo with
``bdc_timebase``, whose applied rate, clamp and epoch drive a plant model.
Each servo update stands for one fast cycle of 31.25 µs (15,000 core ticks)
computed analytically, so 2,000 updates run in a few seconds. In the plant:

- the main device's time advances exactly 15,000 × 25/12 ns plus 15,000
  times the applied rate in 2^-32 ns per cycle, and a step adds its value;
- the reference oscillator is off by up to ±100 ppm and wanders at
  0.1 ppm/s, with the direction of the wander changing at random;
- the frame reaches the reference node 1 µs after launch with uniform cable
  jitter of ±2 ns, the node stamps the arrival on its own 8 ns grid and
  subtracts the path delay, and the main device's own timestamp carries
  ±0.1 ns of map error;
- a sample reaches the servo five cycles after its frame was launched, and
  its rate takes effect from the next cycle.

Every sample is also given to a model in the testbench that follows this
page. It predicts the action (ignored, discarded, step or rate) and checks the
step and rate bit for bit with 64-bit integers, and checks the integrator,
offset and counters in the status, and after every update the ``stepped``
and ``locked`` fields: ``stepped`` after a step and clear after a loop update,
``locked`` after a loop update on a full history whose unclamped rate lies
within ±4,473,924. In every cycle the testbench also checks that
``step_event`` comes exactly with each step command and ``hold_event``
exactly when ``holding`` rises. Beside the model, the same loop in double
precision is fed the same samples. Each update rounds the proportional term
and the integral term once, by at most half a unit each, and neither clamp
widens a difference, so the rate must stay within 0.5 + 0.5 n units of the
real loop, with n the number of loop updates since the integrator was last
cleared. The sync figure is the true offset of the main device against the
reference at each launch, over the 2,000 updates after a warm-up, and the
run fails if the offset has not stayed within 20 ns from before the window
on, or if the RMS exceeds 10 ns.

=================  ============================================================
Test               Case
=================  ============================================================
``servo_real``     convergence from +100 ppm, -100 ppm and a random offset, and
                   the sync figure
``servo_step``     a 4 ms offset steps exactly once, and the five samples in
                   flight across the step are discarded
``servo_outlier``  isolated spikes of 5 µs and -30 µs, the second beyond the
                   step threshold, never reach the loop and cause no step
``servo_windup``   600 ppm with steps off and a clamp of 2^32 - 1 holds rate
                   and integrator at 4,473,924; recovery at 100 ppm; a clamp
                   of 200,000 holds the integrator there
``servo_hold``     samples stop for ten cycles with ``hold_cycles`` at 3, then
                   the hold input for ten cycles; the rate is held and the
                   history restarts
``servo_gains``    4,000 samples with random settings: mantissas of 0, 1 and
                   65,535, shifts of 0, 1, 47 to 49 and 63, clamps from 0 to
                   2^32 - 1, full-scale and saturating offsets, wrong epochs,
                   and a sample during an update
``servo_reset``    two core resets in the middle of an update, each with a
                   sample in the first cycle after reset, then the sync figure
=================  ============================================================

The gains used in the closed-loop tests are ``KP`` 20,479 / 2^8 and ``KI``
32,771 / 2^13. They are not powers of two, so every update rounds.

Measured figures
----------------

From ``make test`` with the tests named, under Verilator and the four-state
simulator, which gave the same figures. The sync target is 10 ns RMS over
2,000 updates after convergence.

==========================================  ==========  ====================
Figure                                      Measured    Test
==========================================  ==========  ====================
sync RMS, seeds 1 to 3, largest             1.029 ns    ``servo_real``
sync worst offset, seeds 1 to 3             3.326 ns    ``servo_real``
updates to stay within 20 ns, largest       133         ``servo_real``
sync RMS after a 4 ms step, largest         1.175 ns    ``servo_step``
sync RMS with spikes, largest               1.248 ns    ``servo_outlier``
sync RMS after two resets, largest          0.994 ns    ``servo_reset``
rate against the real loop, largest         83.4 units  ``servo_step``
recovery after 600 ppm, updates             239         ``servo_windup``
==========================================  ==========  ====================

The bound on the rate against the real loop reached about 2,000 units in these
runs, and the largest gap seen was 83.4 units (about 0.02 ppb of 25/12 ns).

Not covered
-----------

The plant takes the path delay as exact. The delay error that the delay
measurement allows (±3 ns) adds a constant offset that this testbench does not
include. Software steps and loads of the time base, which restart the history
through the epoch, are not driven in this testbench. ``locked`` is checked
only after updates, not while the hold input clears it between them.

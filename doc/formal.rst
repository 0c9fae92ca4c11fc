Formal proofs
=============

Two properties of the block are proved with SymbiYosys at small sizes: every
tag of a ring retires exactly once, and the acyclic gate of a port never
releases a frame into the guard band before a cyclic launch. Each proof is a
``.sby`` file in ``dv/formal`` with a harness that instantiates the unit with
its inputs free. ``make formal`` runs every ``.sby`` file in that folder, each
in its own folder under ``build/formal``, and fails when a proof fails, is
undecided or runs past its time limit (30 minutes).

The design is read by Yosys through ``read_slang`` with ``FORMAL`` and
``SYNTHESIS`` defined. The units' own concurrent assertions are therefore left
out, and each property is written twice in its checker module: as immediate
assertions in the ``FORMAL`` branch, and as a concurrent assertion of the same
expression for simulation. Both checkers are also bound into every instance
of their unit in the top-level testbench (``dv/tb/bdc_tb_checks.sv``), at full
size, so every top-level test checks the proved properties under both
simulators, and a failed assertion fails the test.

Guard band
----------

``bdc_tx_gate_check`` keeps its own busy-until time of the port in system
time, moved by every launch and commit the mux accepts in the cycle of
acceptance, and delays each gate request by the gate latency of five cycles.
The port is idle until its first frame, and a busy time 2^40 ns behind the
time is forgotten. A step or load of the time (a new epoch) moves the busy
time, and a launch accepted in the cycle of the step, by the step less a
tick of 2 ns, because the end of a frame is an instant. Times are taken
as signed differences from the system time sampled with the request, so the
check holds across the wrap of the 64-bit time. It asserts two properties.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - answer latency
     - ``gate_rsp_valid`` is high exactly five cycles after ``gate_req_valid``
       and at no other time.
   * - guard band
     - When ``gate_rsp_open`` is high, the request five cycles earlier saw
       ``next_launch_valid`` set and the next launch at or after the system
       time, no launch or commit had been accepted in the request cycle or the
       four cycles before it, and max(busy-until, now) plus the wire time of
       the requested length plus ``guard_ns`` was not after the next launch.

The harness ``bdc_tx_gate_formal`` instantiates ``bdc_tx_mux`` with the
default configuration and leaves every input free, the ring's mode and open
ports included, except that the proof starts with one reset, the epoch does
not change and the time advances by less than 8 ns a cycle, the checker's
busy time lies less than 2^28 ns ahead of the time whenever a launch or
commit is offered, a launch offered lies within 2^28 ns of the time, every
length (launch, request and commit) is at most 1,514 bytes, no launch offered is
stale, and a launch offered and not taken is offered again in the next cycle
with the same fields, as the builder holds it ("Ring transmit path",
Transmit mux). Only the launch count, its valid bit, the stale mark and the
S egress time may change while it waits, because the launch queue fills them
in. A stale launch, which the mux drops without counting it in its busy time,
is therefore outside the proof. The mux counts every other cyclic launch that
it takes in its busy time, whether this port sends the copy in the present
mode or not, so the proof holds in normal, broken and reversed mode. The one
exception is a launch that the mux drops as late, because its launch time came
before its count. The harness tells such a drop by the mux's own
``drop_late`` and leaves it out of the checker's busy time, and the
checker ``bdc_tx_late_check`` asserts that the drop was due.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - late drop
     - A launch taken while ``drop_late`` is high has its launch time at or
       before the system time of one of the four cycles before the take.

``bdc_tx_gate_words`` runs the same harness with its parameter ``Words``
set, as a bounded check of depth 20. A launch offered without a count then
carries the count 0xFFFFFFFF, a launch with a count never does, and a count
once valid stays while its launch waits. The harness asserts that no word
with that count reaches the MAC, so no word of a launch that the mux takes
without a count, one dropped as late included, reaches the MAC within the
bound. A late drop followed by the start of a frame at the MAC is first
reached in step 12. The check is bounded because its induction step fails
from states in which the mux's word queue already holds such a word, and no
invariant ties that queue to the launches taken. Every other assertion of
the harness, its checkers and the mux is taken as an assumption in this
check, because ``bdc_tx_gate`` proves each of them by induction on the same
harness, and setting ``Words`` only adds assumptions, so they hold on every
state that this check reaches. The helper assertions then keep the solver
away from the states that the induction rules out, and the check ends well
within its limit (Results). Its result therefore stands only together with
a pass of ``bdc_tx_gate`` on the same tree. Assumptions apply to the values
of the step in which they are read, so ``bdc_tx_gate`` checks its
assertions in that step as well, not one step later. The script of the
check stops with an error unless exactly one assertion is left, so a lost
label cannot turn every assertion into an assumption. The harness runs only in
the formal tool, so the concurrent form of this assertion is not run in
simulation.

The simulation checkers do not use ``drop_late``. The guard band checker
bound into the top-level testbench and the one in ``bdc_tx_gate_tb`` count
every launch that the mux takes in their busy time, a late drop included, so
after a late drop their busy time can lie after that of the mux.
``bdc_tx_late_check`` runs on the mux of ``bdc_tx_gate_tb``, which offers
every launch with its count, so no late drop occurs there, and on both muxes
of ``bdc_ring_tx_tb``, whose first forward step leaves a kept frame without a
count 1 ms before the new time. It is not bound into the top-level testbench.

The gate does not tell the sources of
acyclic frames apart, so the property holds alike for DMA, DC engine and
forwarded frames, which all pass through it. The busy-until pipeline of the
mux (in its submodule ``bdc_tx_mux_gate``, in steady time) is tied to the
checker's busy time, and the steady time of the mux to the system time, by
helper assertions on their internal registers, so that the induction does
not start from states that cannot be reached. Steps and loads of the time
are therefore outside the proof. They are checked in simulation, where the
checker moves its busy time with each step, in ``bdc_tx_gate_tb`` and in
every top-level test. The gate property covers the
decision from the values sampled at the request. A launch accepted between a
request and the commit of its frame is outside it, and is the scheduler's
``next_launch_ns`` rule.

The same checker runs in simulation as concurrent assertions in
``bdc_tx_gate_tb`` (``make test TEST=tx_gate``), on random launches, gate
requests, commits and next-launch times near the 2^32 ns boundary, and on
both transmit muxes of each ring in every top-level test.

Tag exactly-once
----------------

The harness ``bdc_tag_tracker_formal`` instantiates ``bdc_tag_tracker`` with
8 tags, 2 of them reserved, and otherwise the default configuration. At this
size every record array and queue is built from flops. All inputs are free:
the time, the timeouts, the mode and ``detect``, allocation requests, launch
reports from the three sources, the arrival reports of both buffers, the
gate's releases and starts, lookups, the contents of updates (``unarrive``
and the piece fields included), the retirement ready and the closed events.
The only constraints are one reset at the start, that an update comes only
while a lookup is outstanding and carries the tag and generation of the
oldest one, as the return processor keeps them, and that a lookup, launch
report, release or start that is not taken is offered again in the next cycle
with the same payload, as every sender holds it. The tracker grants its
readies a cycle ahead on that rule ("Tag tracker", Record pipeline). The checker
``bdc_tag_tracker_check``, instantiated by the harness, keeps a
shadow bit and generation per tag, set by a granted allocation and cleared
when the retirement is taken, and a count of the granted tags not yet
retired.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - free at grant
     - A granted tag has no shadow bit set, so no tag is allocated again
       before its retirement has been taken.
   * - generation
     - A granted tag's generation is 0 at its first grant and one more than
       at its last grant after that.
   * - range
     - A granted tag is below the configured count.
   * - retired once
     - A retirement names a tag whose shadow bit is set, with the generation
       of its grant, so a tag retires at most once per allocation.
   * - conservation
     - Once the clear has ended, the free tags and the tags with a shadow bit
       add up to the configured count, and ``tags_live`` equals the latter,
       so no tag is lost or duplicated.
   * - refused once
     - A retirement with ``no_tag`` names tag zero, no copy and a cyclic
       frame, and follows a cyclic request answered with ``ok`` clear that has
       not had its retirement yet, so each refused frame retires once and frees
       no tag.

The proof ``bdc_tag_pieces`` (``make formal-long``) runs the same harness
with its parameter ``Pieces`` set. It constrains the piece fields as the
forwarder and the return processor drive them:

- a start names a tag below the configured count. For the generation of the
  tag's last grant, the first start has first index 0, each later start has
  a first index above the one before, and no start follows the one with
  ``more`` clear;
- an update with ``piece`` set returns no copy, sets neither ``complete`` nor
  ``forwarded`` and holds at least one datagram.

The first index and the datagram count of other updates, and the piece
fields of arrival reports, stay free, so the tracker is checked against
pieces that come back out of order, twice or with a wrong index. Besides the
properties above, the checker ``bdc_tag_pieces_check`` states the piece rules
of "Tag tracker", Pieces, on the records that the tracker's stages read and
write. It is connected to the stages inside the tracker, so its properties
are stated on the design's own record fields, not on a model of its own.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - taken bounded
     - Every write of a live record has no more pieces taken than started.
   * - piece taken
     - A piece update of a forwarded frame whose first index is the expected
       one, while fewer pieces are taken than started, takes one piece and
       moves the expected index past its datagrams.
   * - piece kept
     - Any other piece update leaves the pieces taken and the expected index
       as they were.
   * - piece alone
     - A piece update changes neither the returned copies nor the pieces
       started, and never retires the frame.
   * - last completes
     - An update retires a forwarded frame complete only with the last piece
       after every earlier one taken, or with the frame whole at index 0
       before any start.
   * - start counted
     - A start of a forwarded frame comes before its last piece, counts one
       more piece started, marks the last one from ``more`` and leaves the
       pieces taken and the expected index as they were.
   * - last holds
     - A due deadline holds a forwarded frame that still awaits a copy only
       on the arrival mark of its last piece after every earlier one taken,
       or of the frame whole before any start.

Both proofs are bounded: a depth of 24 cycles, of which the reset and the
clear take the first 10, so they cover 14 cycles of traffic. A piece update
that takes a piece comes no earlier than step 21 (see the planted fault
below), so ``bdc_tag_pieces`` reaches only the first pieces of a frame, in
its last steps. ``bdc_tag_pieces`` is kept out of ``make formal`` and
``make ci`` because it runs far longer than ``bdc_tag_tracker`` (Results).
The tracker's own concurrent assertions (a shadow bit per tag, cycles in
order, pieces) check the same rules in simulation in every run of
``bdc_tag_tracker_tb``, which also instantiates ``bdc_tag_pieces_check`` on
its tracker. The checker ``bdc_tag_tracker_check``,
bound into both trackers of the top-level testbench at 1,024 tags, checks
its rules in every top-level test.

The tracker's records, deadline queues, arrival queues and pending
retirements hold far more state than the shadow, and a proof by induction
needs an invariant that ties every record and queue entry to the shadow. No
such invariant has been written, so no unbounded proof is claimed.

That every allocated tag retires at all is not proved here. It rests on every
live tag keeping a current entry in a deadline queue, which the testbench
checks through its bound on overdue retirements.

Report turn
-----------

``bdc_tag_turn`` proves by induction, with the same harness and its inputs
free, that the tracker's report turn stays below its five changers (the three
launch report sources, the release and the start). Each index that the report pick tries is the turn plus an offset
below five, reduced once modulo five, so the padding entries 5 to 7 of the
source arrays are never read. The checker ``bdc_tag_turn_check`` states the
property, and it is bound into both trackers of the top-level testbench.

The same proof shows the service bound of the changers ("Tag tracker",
Record pipeline). The checker ``bdc_tag_service_check`` counts, for each
changer that is offered, the takes of other changers since it was last taken
or withdrawn, and asserts that this count plus the distance from the turn to
the changer never exceeds four. The property is inductive, so a changer that
stays offered is taken within five takes in every reachable state. It also
runs in ``bdc_tag_tracker_tb``.

Results
-------

Measured with ``make formal`` (one proof at a time) on a machine shared with
other jobs and loaded about eight times over its cores, so the times are
upper bounds.

.. list-table::
   :header-rows: 1
   :widths: 30 24 26 20

   * - Proof
     - Engine
     - Result
     - Time
   * - ``bdc_tx_gate``, every ring mode
     - smtbmc with Bitwuzla
     - proved by k-induction, depth 8
     - 202 s
   * - ``bdc_tag_tracker``
     - smtbmc with Bitwuzla
     - no failure to depth 24
     - 2,134 s
   * - ``bdc_tag_turn``
     - smtbmc with Bitwuzla
     - proved by k-induction, depth 4
     - 43 to 62 s
   * - ``bdc_tx_gate_words``
     - smtbmc with Bitwuzla
     - no failure to depth 20
     - 109 s

After the forwarding in pieces was merged, ``bdc_tx_gate`` (93 s) and
``bdc_tag_turn`` (32 s) were run again and pass. ``bdc_tag_tracker`` was not
run on that tree. On an earlier tree, unloaded, ``bdc_tag_tracker`` took 659 s and
``bdc_tx_gate`` (broken mode only) 30 s. An attempt to prove exactly-once by
k-induction at depth 12 passed its base case and failed its induction step
on the retirement property (``retired_live``) after 37 minutes. Its
counterexample starts from a state that the base case does not reach, and no
invariant ties the tracker's records and queues to the shadow. That attempt ran with a
running count of live tags in the checker, which the proof now replaces by the
sum of the shadow bits.

A planted fault was applied to a copy of each unit to check that the proofs
can fail: the guard band left out of the gate's room, and the deadline check
allowed to read a tag that the return processor holds. Both proofs failed on
the copy. These are deliberate test faults and are not part of the design.
The planted fault was not applied again to the extended tracker. The turn
proof failed, as it must, on a copy whose bound was lowered to four changers.

After the tracker was split along its stages and the piece rules were added,
the tracker proofs were run with ``sby`` directly, with the options of their
files, on the shared machine at a load average of about 50 on its 8 cores.
``bdc_tag_turn`` with the service bound passed by k-induction in 39 s.
``bdc_tag_pieces`` and ``bdc_tag_tracker`` ran side by side and both found
no failure to depth 24. ``bdc_tag_pieces`` took 2,988 s (731 s of process
time) and ``bdc_tag_tracker`` 1,870 s (422 s of process time), both past the
1,800 s limit of ``make formal``, so on such a machine ``make formal-long``
needs a larger ``FORMAL_LIMIT``. ``bdc_tag_pieces`` takes about 1.7 times as
long, which puts it near 900 to 1,000 s on the machine on which
``bdc_tag_tracker`` took 521 to 556 s. This is an estimate, not a run. The
run of ``bdc_tag_pieces`` was made with its constraints and checker always
on, just before they were put behind the parameter ``Pieces``, which
elaborates to the same design. At depth 14 it passed, and
``bdc_tag_tracker`` passed at depth 12, as checks that the harness elaborates.
Two deliberate test faults were applied to copies:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Outcome
   * - the expected index of a taken piece moved by one instead of by its
       datagrams
     - ``bdc_tag_pieces`` at depth 22 failed ``piece taken`` in step 21, and
       ``bdc_tag_tracker_tb`` (seed 1, four-state) failed the same check
   * - the report turn moved when no report is taken (mutant row 35)
     - ``bdc_tag_turn`` failed its induction step on the service bound

After the allocation was made to clear the arrival marks of its tag
("Tag tracker", Arrivals), ``bdc_tag_tracker`` and ``bdc_tag_turn`` were
run one at a time through the rule of ``make formal``, at a load average of
about 30. ``bdc_tag_tracker`` found no failure to depth 24 in 706 s (429 s
of process time), and ``bdc_tag_turn`` passed in 22 s. ``bdc_tx_gate`` and
``bdc_tag_pieces`` were not run again.

After the late drop property and the rule that the builder holds a launch
were added, ``bdc_tx_gate`` was run alone through ``make formal`` and was
proved by k-induction at depth 8 in 10 s. Run through ``make formal`` with
``bdc_tx_gate_words`` beside it, ``bdc_tx_gate`` passed in 16 s and
``bdc_tx_gate_words`` found no failure to depth 20 in 132 s. The tag tracker
proofs were not run on that tree. Two deliberate test faults were applied to
copies of the harness, not of the design: without the hold rule, the late
drop property failed in the base case in step 7, and with a launch that has
a count allowed to carry 0xFFFFFFFF, ``bdc_tx_gate_words`` failed in step 8.

After the busy-until time and the transmit reset cutoff were moved into
steady time, ``bdc_tx_gate`` and ``bdc_tx_gate_words`` were run one after the
other through ``make formal``. ``bdc_tx_gate`` was proved by k-induction at
depth 8 in 174 s, and ``bdc_tx_gate_words`` found no failure to depth 20 in
1,066 s. A deliberate test fault applied to a copy of the gate, which took
the busy time 16 ns early into the decision, made the induction step fail
on the guard band property, while the base case passed to depth 8. The step
at which a late drop followed by a frame start is first reached was not
measured again.

After the tracker's readies were made to come from registers and the inputs
of its deadline check were registered ("Tag tracker", Record pipeline and
Deadlines), ``bdc_tag_tracker`` and ``bdc_tag_turn`` were run through ``make
formal`` on the tree of commit 9bbb271, with a layout and other jobs on the
machine. ``bdc_tag_tracker`` found no failure to depth 24 in 363 s, and
``bdc_tag_turn`` was proved by k-induction in 9 s. They passed as well on the
trees of commits 330a21f and 688d0f0. The fault of mutant row 35, applied to
a copy of the tracker with registered readies but before its step record was
registered, made the induction step of ``bdc_tag_turn`` fail on the service
bound.
``bdc_tag_pieces``, ``bdc_tx_gate`` and ``bdc_tx_gate_words`` were not run
again.

On the tree of the release, ``bdc_tx_gate_words`` ran into the 1,800 s
limit of ``make formal`` in ``make ci`` while checking step 19, and a
failure at the limit is a failure. The check was then given the other
assertions as assumptions, as described above. Run through ``make formal``
with only the two gate proofs selected, beside two layouts,
``bdc_tx_gate_words`` found no failure to depth 20 in 109 s and
``bdc_tx_gate``, with its assertions checked in their own step, was proved
by k-induction at depth 8 in 258 s. Other forms of the check were run with
``sby`` directly on a lightly loaded machine. With the helper assertions
left out of it, the check was stopped at step 16, and with only the helper
assertions taken as assumptions it passed in 444 s. A deliberate test fault
applied to a copy of the harness, which lets a launch that has a count carry
0xFFFFFFFF, made ``bdc_tx_gate_words`` fail on the words assertion in step
8, within 4 s. Two deliberate test faults applied to copies of the mux also
made it fail on that assertion: a frame started on a late drop (step 9),
and the count wait taken with the count bypass inverted (step 8). A cover
run of the check with its assumptions reached a late drop in step 8, a late
drop followed by the first word of a frame at the MAC in step 12, and step
19, so the assumptions leave traces over the whole depth. These runs were
made with ``sby`` directly.

In ``.ci/run`` on the tree of commit 0ef1ee0, with every other run of
``make ci`` beside them, ``bdc_tx_gate_words`` passed in 190 s,
``bdc_tx_gate`` in 354 s, ``bdc_tag_tracker`` (no failure to depth 24) in
362 s and ``bdc_tag_turn`` in 7 s.

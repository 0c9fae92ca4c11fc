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

``bdc_tx_gate_check`` keeps its own busy-until time of the port, moved by
every launch and commit the mux accepts in the cycle of acceptance, and
delays each gate request by the gate latency of five cycles. Times are taken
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
ports included, except that the proof starts with one reset, every length
(launch, request and commit) is at most 1,514 bytes, and the mux's epoch and
that of every launch offered are zero. A launch of an old epoch, which the mux drops
without counting it in its busy time, is therefore outside the proof. The proof therefore
holds in normal, broken and reversed mode. The mux counts every cyclic launch
of its ring in its busy time whether it sends the frame or not, so the mode
changes only which copies go out. The gate does not tell the sources of
acyclic frames apart, so the property holds alike for DMA, DC engine and
forwarded frames, which all pass through it. The busy-until pipeline of the
mux (in its submodule ``bdc_tx_mux_gate``) is tied to the checker's busy time
by helper assertions on its internal registers, so that the induction does
not start from states that cannot be reached. The gate property covers the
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
included), the retirement ready and the closed events. The only constraints
are one reset at the start and that an update comes only while a lookup is
outstanding and carries the tag and generation of the oldest one, as the
return processor keeps them. The checker ``bdc_tag_tracker_check``, instantiated by the harness, keeps a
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

The proof is bounded: a depth of 24 cycles, of which the reset and the clear
take the first 10, so it covers 14 cycles of traffic. The tracker's own
concurrent assertions (a shadow bit per tag, cycles in order) check the same
rules in simulation in every run of ``bdc_tag_tracker_tb``, and the checker,
bound into both trackers of the top-level testbench at 1,024 tags, checks
them in every top-level test.

The tracker's records, deadline queues, arrival queues and pending
retirements hold far more state than the shadow, and a proof by induction
needs an invariant that ties every record and queue entry to the shadow. No
such invariant has been written, so no unbounded proof is claimed.
The exactly-once proof was last run before the forwarding of caught frames
in pieces was added to the tracker. The harness leaves the piece fields of
``start``, ``update`` and ``arrival`` free without the constraints that the
return processor keeps, and the proof was not run on the tracker with pieces,
so it does not cover them.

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

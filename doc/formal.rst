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
out, and each property is written twice: as immediate assertions in the
``FORMAL`` branch of the harness or checker, and as a concurrent assertion of
the same expression for simulation.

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
default configuration and leaves every input free, except that the proof
starts with one reset and every length (launch, request and commit) is at most
1,514 bytes. The mux's busy-until pipeline is tied to the checker's busy time
by helper assertions on its internal registers, so that the induction does
not start from states that cannot be reached. The gate property covers the
decision from the values sampled at the request. A launch accepted between a
request and the commit of its frame is outside it, and is the scheduler's
``next_launch_ns`` rule.

The same checker runs in simulation as concurrent assertions in
``bdc_tx_gate_tb`` (``make test TEST=tx_gate``), on random launches, gate
requests, commits and next-launch times near the 2^32 ns boundary.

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
return processor keeps them. The harness keeps a shadow bit and generation per tag, set by a granted
allocation and cleared when the retirement is taken.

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
take the first 10, so it covers 14 cycles of traffic. The tracker's own concurrent assertions (a shadow bit per
tag, cycles in order) check the same rules in simulation in every run of
``bdc_tag_tracker_tb``.

That every allocated tag retires at all is not proved here. It rests on every
live tag keeping a current entry in a deadline queue, which the testbench
checks through its bound on overdue retirements.

Results
-------

Measured with ``make formal`` on two cores, both proofs running at once. The
tracker's proof was run again by itself, on a machine shared with other jobs,
after its arrival, release and start ports were added.

.. list-table::
   :header-rows: 1
   :widths: 30 24 26 20

   * - Proof
     - Engine
     - Result
     - Time
   * - ``bdc_tx_gate``
     - smtbmc with Bitwuzla
     - proved by k-induction, depth 8
     - 30 s
   * - ``bdc_tag_tracker``
     - smtbmc with Bitwuzla
     - no failure to depth 24
     - 659 s

A planted fault was applied to a copy of each unit to check that the proofs
can fail: the guard band left out of the gate's room, and the deadline check
allowed to read a tag that the return processor holds. Both proofs failed on
the copy. These are deliberate test faults and are not part of the design.
The planted fault was not applied again to the extended tracker.

Synthesis
=========

The block is synthesized for ASAP7 at the slow corner (RVT standard cells,
SS, 0.63 V, 100 °C) with the timing models of the fakeram and fakeregfile
macros that the RAM wrapper instantiates. Under the macro ``SYNTHESIS`` the
RAM wrapper maps every array over 4,096 bits to these macros, and smaller
arrays are built from flops. Registers keep the polarity of the RTL, so the
netlist can be checked for equivalence register by register. The commands
of the synthesis tool and their versions are in ``tools/``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes ``bdc_top`` at full size from ``rtl/bdc_top.f`` under
       ``syn/bdc_top.sdc``, with reports in ``build/synth/bdc_top/``
   * - ``make synth-units``
     - synthesizes each unit of ``syn/bdc_units.mk`` alone under its own
       constraints, with reports in ``build/synth/units/<unit>/``
   * - ``make pnr``
     - synthesizes and lays out each unit of ``PNR_UNITS`` under
       ``syn/config.mk`` and ``syn/bdc_layout.sdc``, and judges each from
       its reports (see Layout), in ``build/pnr/<unit>/``
   * - ``make equivalence``
     - proves each routed netlist of ``make pnr`` equal to its RTL, in
       ``build/equivalence/<unit>/``
   * - ``make gate-level``
     - runs the netlist of ``make synth`` in ``top_smoke`` (or the test named
       by ``GATE_TEST``) under the four-state simulator, in ``build/gate/``

Every run writes the netlist and these reports: area, cell usage, overall
and per-clock worst setup slack, the twenty worst endpoints, the ten worst
failing paths in full, and the synthesis estimate of the layout, which lists
the latest paths and the largest operators. ``summary.txt`` in each folder
holds the figures that are quoted below.

A run passes when the synthesis estimate of the layout meets every clock
and every clock has at least one timed path. The whole block is built for
97 % of the core period and judged against the whole period. The estimate counts the wires,
the clock tree and the buffers that layout adds. The per-clock slack of the
netlist as written, with ideal clocks and wire loads by fan-out alone and
before any buffering, is reported beside it. It is much lower on nets with a
large fan-out, such as the address of a bank of macros, which the netlist
leaves unbuffered.

Constraints
-----------

Times are in picoseconds, as in the ASAP7 libraries. The units synthesized
alone use the same clock names as the block.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Clock
     - Period
     - Source
   * - ``clk``
     - 2,083 ps (480 MHz)
     - port ``clk``
   * - ``gmii_tx_clk``
     - 8,000 ps (125 MHz)
     - port ``gmii_tx_clk``
   * - ``gmii_rx_clk0`` to ``gmii_rx_clk3``
     - 8,000 ps (125 MHz)
     - bits of port ``gmii_rx_clk``

Every clock has an uncertainty of 50 ps. The clocks have no fixed phase to
each other, and every crossing goes through the synchronizer and FIFO
wrappers. A path from one clock into another is held to one period of the
destination clock, 2,083 ps into the core and 8,000 ps into a GMII domain,
counted without the clock trees. This bounds the Gray pointers and the memory
read of the asynchronous FIFOs and the Gray counts of the GMII domains, whose
arrival in the core the calibration of the time maps assumes (see "Time
base", Time maps). Hold is not checked between clocks. Synthesis and the
router do not read ``-datapath_only``, so the bound is a ``set_max_delay``
between the two clocks with ``-ignore_clock_latency``.

A reset input only asserts the reset synchronizer of its own domain, and a
reset that crosses into another domain only sets the first flop of the
synchronizer of a domain's up flag in the time base. Each domain releases these
on its own clock. These inputs are found by the register names of the wrappers
and are not timed. The MAC and the asynchronous FIFOs carry a reset into
another domain only through the handshake of ``bdc_reset_bridge``, whose flops
are timed as any other crossing.

.. list-table:: Port delays of the block
   :header-rows: 1
   :widths: 40 20 20 20

   * - Ports
     - Clock
     - Maximum
     - Minimum
   * - AXI4-Lite and both AXI4 ports, inputs
     - ``clk``
     - 1,250 ps
     - 104 ps
   * - AXI4-Lite and both AXI4 ports, ``sync_out``, ``irq``, outputs
     - ``clk``
     - 1,250 ps
     - −104 ps
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er``
     - ``gmii_tx_clk``
     - 2,500 ps
     - −500 ps
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er`` of port i
     - ``gmii_rx_clk<i>``
     - 6,000 ps
     - 0 ps
   * - ``rst_n``, ``link_up``, ``latch_in``
     - ``clk``
     - 1,042 ps
     - 0 ps
   * - ``gmii_tx_rst_n``, ``gmii_rx_rst_n`` of port i
     - own GMII clock
     - 4,000 ps
     - 0 ps

The GMII delays give the pin timing of "Interface" (GMII), which is that of
IEEE 802.3 clause 35: 2.5 ns setup and 0.5 ns hold at the transmit outputs,
and the 2.0 ns setup and 0 ns hold that the clause guarantees at the receive
inputs.

No path from a reset input, ``link_up`` or ``latch_in`` is timed. The resets
are asserted asynchronously and released by a reset synchronizer in their own
domain, and the other two enter through synchronizer wrappers.

A unit alone (``syn/bdc_unit_core.sdc``, ``syn/bdc_mac.sdc``,
``syn/bdc_timebase.sdc`` and ``syn/bdc_common.sdc``) gives each core-clock
port half of the core period, 1,042 ps maximum and 104 ps minimum, because
its ports meet a neighbouring unit in the same clock. The reset ports of a
unit keep half the period of their domain and a minimum of 0 ps, and their
recovery is timed, because in the block they carry the outputs of the reset
synchronizers, which are released on the unit's clock. Only the block's own
pins stay untimed: ``link_up`` of the MAC, which synchronizes it, and
``rst_n`` of the wrapper build, which feeds its own reset synchronizer. A combinational path
from an input port straight to an output port therefore has no time left in
a unit run, and such paths are judged in the block run, where both ends are
registers. The MAC and time base keep the GMII delays of the block on their
GMII pins and give the counts that pass between them half of the GMII period.
The wrapper build ``bdc_common_lint_top`` has a second clock, ``other_clk``,
which takes the name ``gmii_tx_clk``.

Results
-------

The block figures below were measured by ``make synth`` on the tree of
commit af07d0e, which has every unit in the block, and again, with the same
figures, on a clean clone of the tree of commit 668ccea, whose RTL and
synthesis settings are the same (8.4 minutes of wall time on 8 cores, with
``make ci`` running beside it). The unit figures of
``bdc_mac`` and the wrapper build were measured by ``make synth-units`` on
the tree of commit f230a46, that of ``bdc_timebase`` on the tree of commit
8d26810, that of ``bdc_sched`` on the tree of commit 3f176be, those of the
servo, the DC register group and the tag allocator of the DC engine on the
tree of commit f667909, those of the ring's status unit and the reset
synchronizers on the tree of commit ccd5679 (their two targets of ``make
synth-units`` alone), that of the sync unit on the tree of commit 1d6601a,
those of the other register groups outside the register unit and the return
pieces on the tree of commit 64ba0b8, whose RTL and unit constraints are the
same, and those of the transmit mux and the redundancy gate on the tree of
commit 30763a5.
The other unit figures were measured on earlier trees and were not measured
again. The units ``bdc_frame_builder``, ``bdc_image_mem``,
``bdc_image_port``, ``bdc_tx_mux``, ``bdc_redundancy`` and
``bdc_redundancy_gate`` were measured after the timing fixes described below.
Area is in square micrometres and includes the macros. Slack is the worst
setup slack, first by the estimate of the layout over all clocks, then per
clock on the netlist as written before buffering.

.. list-table:: The block, measured by ``make synth``
   :header-rows: 1
   :widths: 16 12 12 12 14 34

   * - Design
     - Area
     - Cells
     - Registers
     - Estimate
     - Netlist before buffering, per clock
   * - ``bdc_top``
     - 382,816
     - 826,086
     - 199,163
     - +66 ps, met
     - ``clk`` −1,781, ``gmii_tx_clk`` +3,901, each ``gmii_rx_clk<i>`` +1,920

The run passes. The block is built for 97 % of the core period (the aim of
the estimate, see ``tools/``), and the estimate is judged against the whole
period of 2,083 ps, which its latest path meets with 66 ps to spare. That
path runs through the sum of the upper half of the time in the count
conversion of a DMA stamp (``s2_periods_hi`` to ``s3_ns_hi[31]``), and the
next ones through the gate of a transmit mux and the last stage of the DC
engine's count conversion, each within 5 ps of one another.

Synthesis of the whole block builds its 32-bit sums between registers as
ripple chains of full adders, about 1.8 ns long, as long as its own timing
finds them in time. Once the estimate adds the clock tree and the wires,
one of them misses, and which one changes with every change of the text. On
the tree of commit e956bf3 the estimate missed by 97.8 ps on the
subtractions of the steady-time shift in the transmit mux, where synthesis
had merged the identical steady-time registers of a ring's units into one
of wide fan-out. Keeping those registers apart made it worse (208 ps, on the
subtraction that forms the shift). The differences against the steady time
and the count distance of the time conversion are now built from 16-bit
halves, with the upper half formed for both borrows of the lower
(``split_difference`` in the package), which halves their carry chains. With
these the tree of commit f791119 met the clock with 16 ps to spare, the tree
of commit 2dc8359 then missed by 7 ps on the last sum of a time conversion,
and the aim of 97 % gives every path the room that the estimate needs. The
units, alone and in ``make pnr``, are built for the whole period.

The per-clock slack of the netlist before buffering is set by unbuffered nets
of high fan-out, such as the write address of a frame builder's column of 16
``fakeregfile_128x64`` macros. The twenty worst endpoints of the netlist are
all on such nets. Layout buffers them.

The run took 15 minutes of processor time and peaked at 4.7 GB (3.7 GB with
``JOBS=2``). The netlist of the tree of commit 2dc8359, the same RTL built for
the whole period, ran ``top_smoke`` under ``make gate-level`` and passed
(every control output known after reset from unknown state).

.. list-table:: Units, measured by ``make synth-units``
   :header-rows: 1
   :widths: 22 11 10 10 15 32

   * - Unit
     - Area
     - Cells
     - Registers
     - Estimate
     - Netlist before buffering, per clock
   * - ``bdc_mac``
     - 3,410
     - 22,631
     - 6,210
     - +46 ps, met
     - ``clk`` −109, ``gmii_tx_clk`` +854, ``gmii_rx_clk0`` +1,920
   * - ``bdc_timebase``
     - 5,890
     - 32,922
     - 9,954
     - +15 ps, met
     - ``clk`` −41, ``gmii_tx_clk`` +3,780, ``gmii_rx_clk<i>`` +3,772 or more
   * - ``bdc_servo``
     - 723
     - 4,554
     - 953
     - +11 ps, met
     - ``clk`` −129
   * - ``bdc_sync_io``
     - 3,180
     - 18,693
     - 4,457
     - +8 ps, met
     - ``clk`` −110
   * - ``bdc_count_to_time``
     - 573
     - 3,403
     - 773
     - +3 ps, met
     - ``clk`` −84
   * - ``bdc_time_to_count``
     - 586
     - 3,569
     - 702
     - +3 ps, met
     - ``clk`` −106
   * - ``bdc_sched``
     - 17,977
     - 47,978
     - 12,783
     - +15 ps, met
     - ``clk`` −318
   * - ``bdc_frame_builder``
     - 8,531
     - 27,591
     - 7,474
     - −56 ps, missed
     - ``clk`` −107
   * - ``bdc_tx_mux``
     - 1,582
     - 9,475
     - 2,734
     - +3 ps, met
     - ``clk`` −77
   * - ``bdc_redundancy``
     - 778
     - 4,852
     - 1,045
     - +4 ps, met
     - ``clk`` −112
   * - ``bdc_redundancy_gate``
     - 336
     - 2,128
     - 532
     - +8 ps, met
     - ``clk`` −75
   * - ``bdc_return_pieces``
     - 3,104
     - 11,964
     - 2,836
     - +8 ps, met
     - ``clk`` −169
   * - ``bdc_dc_engine_alloc``
     - 91
     - 549
     - 139
     - +379 ps, met
     - ``clk`` +399
   * - ``bdc_ring_status``
     - 695
     - 4,808
     - 1,240
     - +53 ps, met
     - ``clk`` +113
   * - ``bdc_resets``
     - 5
     - 25
     - 12
     - +850 ps, met
     - ``clk`` +1,900, ``clk_ports`` +899, the GMII clocks +3,858 or more
   * - ``bdc_regs``
     - 3,883
     - 23,983
     - 5,458
     - +7 ps, met
     - ``clk`` −204
   * - ``bdc_regs_sync``
     - 232
     - 1,433
     - 322
     - +133 ps, met
     - ``clk`` +105
   * - ``bdc_regs_red``
     - 28
     - 167
     - 45
     - +529 ps, met
     - ``clk`` +517
   * - ``bdc_regs_servo``
     - 97
     - 577
     - 145
     - +262 ps, met
     - ``clk`` +222
   * - ``bdc_regs_dc``
     - 68
     - 415
     - 104
     - +420 ps, met
     - ``clk`` +389
   * - ``bdc_regs_dma``
     - 101
     - 635
     - 149
     - +176 ps, met
     - ``clk`` +132
   * - ``bdc_image_mem``
     - 27,916
     - 37,336
     - 8,228
     - +4 ps, met
     - ``clk`` −1,023
   * - ``bdc_image_port``
     - 3,008
     - 20,506
     - 5,539
     - +23 ps, met
     - ``clk`` −114
   * - ``bdc_rx_buffer``
     - 24,817
     - 4,098
     - 670
     - −132 ps, missed
     - ``clk`` −2,063
   * - wrappers (``bdc_common_lint_top``)
     - 9,653
     - 13,176
     - 3,667
     - −106 ps, missed
     - ``clk`` −720, ``gmii_tx_clk`` +3,966

The worst miss of every unit that misses is a combinational path from an
input port to an output port, which a unit run leaves no time for. Once such
a path misses, synthesis aims the rest of the unit at what it can reach, so
smaller misses follow on other paths of the same unit. The worst paths are:

* ``bdc_frame_builder``: ``frame_read_valid`` of one copy to
  ``frame_read_ready`` of the other.
* ``bdc_rx_buffer``: ``mac_word`` to ``read_ready``, and a register to
  ``forward_head`` that misses by 15 ps.
* the wrapper build: the bypass of the FIFO from ``data_in`` to
  ``fifo_data`` and the status outputs.

These close in the block run, where both ends are registers. The
``bdc_sched`` run meets. Its latest path is in the time-to-count conversion
of its build requests (+15 ps), and the step of the boundary search that
missed in the block run on the same tree is not among its four latest paths
between registers, the last of which has 22 ps to spare. Every register path
of ``bdc_frame_builder`` meets in its unit run, and its only other misses are
the launch queue outputs to ``launch`` (8 ps at most), which reach the
transmit muxes and meet in the block run.

The timing fixes behind the present figures are these.

* ``bdc_image_port`` took ``s_axi_arready`` and ``s_axi_awready`` from the
  address of the burst and the swap state, about 1.2 ns of logic against
  the 1,250 ps input delay of the block. Both readies now come from flops. A
  burst accepted while its image's swap is due is held in the port and joins
  the next swap (see "Image memory and image port").
* The image memory's swap points reached its swap-due and ready outputs
  within the cycle, which chained from the scheduler and the tag tracker
  through the image port to the AXI4 readies. Both swaps now become due in
  the cycle after their swap point or completion.
* The read data of the image port left a two-entry queue through its read
  multiplexer, 4 ps short of the output delay in the block run. The pins
  are now driven straight from a register.
* The scheduler took ``ctrl.enable`` straight into its queues and
  ``next_launch_ns``, which missed by 146 ps in the unit run and made
  synthesis relax the register paths behind it (86 ps at most). The enable
  now passes a register, and the next launch leaves through registers. The
  slot cursor's lead point used a 33-bit subtraction from ``lead_ns_q``
  (1 ps to spare in the block run) and a three-operand high half. The
  negated lead and the base minus one are now prepared a cycle ahead, so
  the lead point is built like the launch time, and the cursor's paths no
  longer appear among the latest paths of the estimate.
* The redundancy manager's healing sequence walked the returned block
  datagrams straight from its input and chose the nodes to read from the
  position and N within the cycle of the queued datagram (120 ps missed).
  Both now pass a register. The acyclic arbiter asked the gates with a
  candidate chosen in the same cycle from its sources, and the candidate is
  now registered first, as is the check that its source still offers it.
* The servo's ``settling`` status bit, the index of the DC node window of the
  DC register group and every output of the tag allocator followed an input
  within the cycle, which the half cycle on each side of a unit port leaves
  no time for. Each now comes from a register. The allocator offers its
  ready a cycle after it sees the valids and registers the request to the
  tracker and the response, so an allocation takes three cycles longer.
* The scheduler's boundary search compared the remainder of its restoring
  division with the slow cycle in a 34-bit subtraction, whose sign chose
  both the next remainder and the fast dividend (7 ps missed in the block
  run on commit 3f176be). The divider now takes the slow cycle as 24 bits
  and the fast cycle as 20 bits, which is enough for every cycle that
  ``ENABLE`` accepts, and loads the fast dividend a cycle after the last
  slow step. The search takes 97 cycles instead of 120.
* The pulse unit of each sync output took the time left to its fall from
  the system time in one 32-bit subtraction, built as a chain of full adders
  (47 ps missed in the block run on commit 39f3036). The low half and both
  values of the high half, with and without the borrow, are now registered,
  and the borrow chooses between them in the next cycle. The figure, and the
  width that a pulse keeps across a step, are the same as before in every
  cycle.

Layout
------

The block has 820,450 cells (``make synth``), far above what the layout
flow takes whole in the time a release allows, so ``make pnr`` lays it out
unit by unit. Each unit of ``PNR_UNITS`` is synthesized anew under
``syn/bdc_layout.sdc`` and taken through the stock OpenROAD flow scripts
for ASAP7 to GDS under ``syn/config.mk``, with the router named in
``tools/``. The one config and the one set of constraints serve every unit.
``PNR_UNITS`` holds every unit that the block and a ring instantiate:

* the MAC, with its GMII transmit and receive clocks and their crossings,
* the time base, with its four receive clocks and the counts that it passes
  to the MACs, the servo and the sync unit,
* the receive buffer and the image memory, which carry the RAM macros of the
  ring, and the other units of the ring (scheduler, frame builder, transmit
  mux, return processor and its piece unit ``bdc_return_pieces``, tag
  tracker, redundancy manager and its gate ``bdc_redundancy_gate``, DC engine
  and its tag allocator ``bdc_dc_engine_alloc``, and ``bdc_ring_status``,
  which holds the ring's own error records, its queue of completed cycles,
  the fill cycle and the registers of the ring status),
* the host units: the register unit, the register groups outside it
  (``bdc_regs_sync``, ``bdc_regs_red``, ``bdc_regs_servo``, ``bdc_regs_dc``
  and ``bdc_regs_dma``), the image port and the DMA,
* ``bdc_resets``, the reset synchronizers of the core, transmit and four
  receive domains, with all six clocks.

Every register of the block is in one of these units. What ``bdc_ring``
keeps beside its instances are gates from inputs of ``bdc_ring_status`` to
its outputs, which a unit run cannot time: the offer of the input swap
(``completed_valid`` and ``drained``), the quiet ring, ``draining``, the
compare of the swap count with its registered copy behind ``input_swap`` and
``frame_error``, and ``frame_lost`` and ``not_launched`` of the retirements.
These, and the few gates and the wiring between units in ``bdc_ring`` and
``bdc_top``, are timed only by ``make synth``.

A unit is laid out with the defaults of its module, so every default is the
value that ``bdc_top`` or ``bdc_ring`` passes to each instance of it, the
type parameters and the configuration struct among them. The register unit
takes its count of error inputs (``REG_ERROR_INPUTS``, 25) and its connected
register groups (``REG_EXT_PRESENT``, all nine) from ``bdc_pkg``, as
``bdc_top`` does.

The paths between units are not laid out. Each unit port gives half of the
cycle to each side, so a path between two units that meets in both unit
layouts meets in the block, but for the wire between the units and the skew
between their clock trees, which are not measured.

The config follows the platform notes for ASAP7: the fakeram and fakeregfile
macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, the slow (``WC``) and
fast (``BC``) corners, each with the macros' libraries, ``MACRO_PLACE_HALO``
of 2 µm and ``GDS_ALLOW_EMPTY`` for the macros. The core utilization is
40 % (22 % for the receive buffer, 35 % for the frame builder and the
scheduler, 20 % for the register unit, the register groups outside it, the
servo and the redundancy gate, 12 % for the tag allocator and 5 % for the
reset synchronizers) and the placement density 0.60.

Every signal pin of the fakeram and fakeregfile macros lies on M4 along one
edge, and their M4 supply rails end 24 nm from those pins, so a via dropped
onto a pin from M5 collides with the rails and the router reaches a pin
cleanly only along M4. In the receive buffer, the frame builder, the
scheduler, the return processor, the return pieces, the DC engine and the tag
tracker, ``syn/bdc_macro_place.tcl`` places the macros in place of the macro
placer. The macros stand back to back in pairs, 1 µm apart
(``BDC_MACRO_GAP``), so that every pin edge faces a channel of standard
cells. The pairs are stacked in columns spread evenly across the core, with
10 µm above and below them for the unit's pins (``BDC_MACRO_MARGIN``). Each
pin is centred on an M4 track and halfway between two M5 tracks. The router
can still set a via from M5 on the next M5 track, which lies over the pin
edge, so in the frame builder an obstruction keeps M5 clear for 0.1 µm on
each side of every pin edge (``BDC_MACRO_PIN_KEEPOUT``). Some pins lie
level with one of the macro's M4 supply rails, which leaves no room for a via
from M5 between the pin and the rail. For the return processor,
``BDC_MACRO_VIA_KEEPOUT`` (0.1 µm) therefore places a V4 obstruction
along every pin edge, from 0.1 µm outside it to the start of the rails. The
other units leave both unset. In two
runs with the macro placer, which set the frame builder's macros 0.3 to 5 µm
apart, the router left 1,231 and 2,036 violations, nearly all at the pin
edges of the macros.

Layout constraints
~~~~~~~~~~~~~~~~~~

``syn/bdc_layout.sdc`` finds the clocks and the port groups of a unit by
port name, so it constrains the block and every unit. The clocks, their
periods and their 50 ps uncertainty, which counts for setup and hold, are
those of the block. Every input and output port other than a clock has a
separate minimum and maximum delay.

.. list-table:: Port delays of a unit laid out alone
   :header-rows: 1
   :widths: 40 20 20 20

   * - Ports
     - Clock
     - Maximum
     - Minimum
   * - ports that meet another unit in the core clock
     - ``clk_ports``
     - 1,042 ps
     - 104 ps in, −104 ps out
   * - ``tx_count`` of the MAC, ``gmii_tx_count`` of the time base
     - ``gmii_tx_clk_ports``
     - 4,000 ps
     - 400 ps in, −400 ps out
   * - ``rx_count`` of the MAC, ``gmii_rx_count`` of port i of the time base
     - ``gmii_rx_clk<i>_ports``
     - 4,000 ps
     - 400 ps in, −400 ps out
   * - ``tx_rst_n`` and ``rx_rst_n`` of port i out of the reset
       synchronizers
     - ``gmii_tx_clk_ports``, ``gmii_rx_clk<i>_ports``
     - 4,000 ps
     - −400 ps
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er``
     - ``gmii_tx_clk``
     - 2,500 ps
     - −500 ps
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er`` of port i
     - ``gmii_rx_clk<i>``
     - 6,000 ps
     - 0 ps
   * - resets of a unit
     - virtual copy of the clock of their domain
     - half the period
     - 0 ps
   * - ``link_up`` of the MAC, ``latch_in``, and the resets of the block
     - clock of their domain, not timed
     - half the period
     - 0 ps

A port that meets another unit is timed against a virtual copy of its clock
(``clk_ports``, ``gmii_tx_clk_ports`` and ``gmii_rx_clk<i>_ports``), in the
same domain as the clock. The neighbour's registers hang on the same
clock tree, so the layout gives each virtual clock the latency of the tree
after clock tree synthesis. Without it the tree's 150 ps of latency is
charged to the port's hold and setup, and in the first runs of the MAC
thousands of hold buffers went to ports. The GMII pins are timed against the
real clock ports, since the PHY sees those clocks. A unit's resets are timed
against the virtual copy of their clock, because the reset synchronizer that
releases them hangs on the same tree, so recovery and removal are checked
from the port. The outputs of the reset synchronizers are timed against the
same virtual clocks, ``core_rst_n`` as a core port and the transmit and
receive resets as the counts of their domain are, so the synchronizer and
the unit it releases each take half of the period. ``link_up`` of the register unit comes from the MACs in the
core clock and is timed as any other core port. The block's own asynchronous
pins are found by name and have no timed path: ``latch_in``, ``link_up`` of a
unit with GMII receive pins (the MAC), and the resets of the design that has
both the GMII receive pins and the register port (the block).

Each corner is timed in a mode of its own. ``syn/bdc_corner_modes.tcl``,
which the flow sources at every step right after it reads the step's
constraints, reads the same constraints into a mode for ``WC`` and a mode
for ``BC``, each with the libraries of its corner. The latency that a virtual
clock takes from the tree is the earliest arrival at the unit's registers for
the capture edge of a setup check and the latest of the early arrivals for
that of a hold check. A single mode for both corners took both over the two
corners, so an output was timed for setup at ``WC`` against the tree at
``BC`` and for hold at ``BC`` against a latency near that of ``WC``. In the
image memory that charged about 107 ps of setup at ``WC`` and 126 ps of hold
at ``BC`` to an output beyond what a neighbour on the same tree sees. With a
mode for each corner, every check at a port takes the tree of its own corner,
at inputs as well as at outputs. Nothing else changes: the clocks, the port
delays, the uncertainty, the hold margin and the paths between registers are
timed as before. The scenes that the flow makes for the corners are left in a
third mode without constraints, where they time nothing, and the sign-off
report reads each corner, and its check of the constraints, in that corner's
own mode.

Hold repair
~~~~~~~~~~~

With the 50 ps uncertainty, most short paths between registers miss hold at
the fast corner by a few picoseconds, and the GMII transmit outputs need
about 430 ps of delay for their −500 ps minimum output delay. The flow's own
repair after the clock tree stops at its default buffer limit with thousands of ends still missing. ``syn/bdc_hold.tcl``, run after the
clock tree, repairs hold again with a share of buffers of
``BDC_HOLD_BUFFER_PERCENT`` (60 %, and 100 % for the register groups, the
tag allocator, the servo, the redundancy gate and the reset synchronizers) and ``HOLD_SLACK_MARGIN`` of 20 ps. In the MAC this adds 12,774 buffers to the flow's 5,242, about a
third of the unit's cell area. The margin, the uncertainty and the port
delays are not lowered to save them.

Pass criteria
~~~~~~~~~~~~~

After the final report, ``syn/bdc_signoff.tcl`` writes ``6_signoff.rpt``
beside the flow's reports, and ``syn/bdc_layout_check.py`` judges it together
with the router's DRC report ``5_route_drc.rpt``. A unit passes when the flow
ends without error and all of these hold, and fails on a report or section
that is missing or repeated, on a section that the checker does not know and
on any line that it does not read:

* every real clock is one of the block's clocks at its stated frequency or
  faster (480 MHz for ``clk``, 125 MHz for the GMII clocks), and every
  virtual clock is the copy of a real clock with its period,

* the worst setup and the worst hold slack of every clock are zero or more
  at both the ``WC`` and the ``BC`` corner, read from ``report_checks`` to
  that clock at that corner as the worst of all of its path groups, the
  recovery and removal checks of the resets among them (a virtual clock may
  capture nothing, if the unit has no output in its domain),
* ``check_setup`` finds, in the mode of either corner, no port without a
  minimum or maximum delay, no register without a clock, no combinational
  loop, and no untimed endpoint other than the first flop of a synchronizer
  wrapper,
* every net other than the supplies with two or more pins has a wire, and
  the router's wiring check, which follows the metal of each net alone,
  finds no open, dead end, ring or joint,
* the router's DRC report lists no violation (the router writes the report
  empty when it has none).

The wiring check is a command of the router alone, so the sign-off script
takes it from the file that ``tools/`` names to the flow. Where that file
or the command is missing, or the check returns no count, the section holds
a line that the checker does not read, and the unit fails. On copies of the
routed sync register group of commit 039914f, the sign-off was run again
with two deliberate test faults: with the wires of two signal nets swapped,
the wiring check found 12 faults and the checker failed the unit, and with
the file not named, the section held its ``unchecked`` line and the checker
failed the unit. The same run on an unchanged copy found no wiring fault.

Synthesis and layout of one unit together have a wall-time limit of three
hours (``PNR_TIME_LIMIT``, 10,800 s), set well above the time of the largest
unit on two threads so that only a step that hangs reaches it. A unit that
reaches it is stopped and fails, and its ``summary.txt`` says which step was
stopped.

Layout results
~~~~~~~~~~~~~~

Every unit of ``PNR_UNITS`` was laid out by ``make pnr`` with ``PNR_UNITS``
set to part of the list, in three runs on clean clones of commits 7b39ede
and cebbb40. Neither commit differs from commit 2dc8359, which holds the RTL
of this release, in any file under ``rtl/`` or ``syn/``. Under ``tools/``
they add only the share of the core period for which ``make synth`` builds
the whole block, a setting that the unit synthesis of ``make pnr`` does not
take, so these layouts are those of the release tree. All 26 units pass.

.. list-table:: Runs of ``make pnr`` on the release tree
   :header-rows: 1
   :widths: 16 16 68

   * - Clone of commit
     - ``PNR_THREADS``
     - ``PNR_UNITS``
   * - 7b39ede
     - 4
     - ``bdc_sched``, ``bdc_image_port``, ``bdc_regs``, ``bdc_regs_sync``,
       ``bdc_regs_red``, ``bdc_regs_servo``, ``bdc_regs_dc``,
       ``bdc_regs_dma``, ``bdc_dma``, ``bdc_redundancy_gate``,
       ``bdc_dc_engine_alloc``, ``bdc_ring_status``, ``bdc_resets``
   * - 7b39ede
     - 3
     - ``bdc_mac``, ``bdc_timebase``, ``bdc_servo``, ``bdc_sync_io``,
       ``bdc_image_mem``, ``bdc_return_pieces``, ``bdc_redundancy``
   * - cebbb40
     - 4
     - ``bdc_rx_buffer``, ``bdc_tx_mux``, ``bdc_return_proc``,
       ``bdc_tag_tracker``, ``bdc_frame_builder``, ``bdc_dc_engine``

Every unit of these runs times each corner in a mode of its own (see Layout
constraints). The table below holds the 26 units of the release tree. Slack
is in picoseconds, the worst over the clocks of the unit (the core clock,
the GMII clocks and their virtual copies), with the clock that has it. Area
is the flow's design area after routing, without fill cells, with the
utilization that the flow gives beside it. Before these runs, a plain
``make pnr`` (``PNR_THREADS=4``) on a clean clone of commit 94a75cc passed
25 of its 26 units and failed the tag tracker, whose RTL and placement
changed after it.

.. list-table:: Units of the release tree, measured by ``make pnr``
   :header-rows: 1
   :widths: 18 12 10 10 10 10 10 20

   * - Unit
     - Area (utilization)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC, unrouted
     - Result
   * - ``bdc_mac``
     - 5,074 µm² (59 %)
     - +188.8 (``clk``)
     - +93.8 (``gmii_rx_clk0``)
     - +596.1 (``clk``)
     - +17.4 (``clk_ports``)
     - 0, 0
     - pass
   * - ``bdc_timebase``
     - 9,972 µm² (57 %)
     - +74.7 (``clk``)
     - +52.3 (``clk``)
     - +718.3 (``clk``)
     - +14.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_servo``
     - 1,051 µm² (29 %)
     - +166.4 (``clk``)
     - +37.4 (``clk``)
     - +590.8 (``clk``)
     - +15.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_sync_io``
     - 4,150 µm² (52 %)
     - +70.5 (``clk``)
     - +35.5 (``clk``)
     - +530.0 (``clk``)
     - +16.3 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_rx_buffer``
     - 26,939 µm² (23 %)
     - +72.5 (``clk``)
     - +30.7 (``clk``)
     - +453.2 (``clk_ports``)
     - +11.8 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_image_mem``
     - 31,644 µm² (44 %)
     - +125.3 (``clk_ports``)
     - +38.3 (``clk``)
     - +565.4 (``clk_ports``)
     - +9.8 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_tx_mux``
     - 2,233 µm² (58 %)
     - +53.6 (``clk_ports``)
     - +33.9 (``clk``)
     - +541.2 (``clk``)
     - +17.1 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_return_proc``
     - 21,987 µm² (47 %)
     - +52.5 (``clk_ports``)
     - +28.6 (``clk``)
     - +533.0 (``clk_ports``)
     - +9.2 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_return_pieces``
     - 3,801 µm² (39 %)
     - +86.6 (``clk``)
     - +30.9 (``clk``)
     - +528.3 (``clk``)
     - +16.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_tag_tracker``
     - 31,378 µm² (20 %)
     - +33.5 (``clk``)
     - +53.3 (``clk``)
     - +494.4 (``clk_ports``)
     - +9.4 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_frame_builder``
     - 14,273 µm² (44 %)
     - +95.7 (``clk_ports``)
     - +27.9 (``clk``)
     - +556.7 (``clk_ports``)
     - +13.4 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_sched``
     - 21,944 µm² (36 %)
     - +60.8 (``clk``)
     - +8.0 (``clk``)
     - +520.9 (``clk_ports``)
     - +15.3 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_image_port``
     - 4,383 µm² (59 %)
     - +74.7 (``clk_ports``)
     - +48.7 (``clk``)
     - +549.6 (``clk_ports``)
     - +18.8 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_regs``
     - 7,929 µm² (29 %)
     - +69.2 (``clk``)
     - +31.1 (``clk``)
     - +540.7 (``clk``)
     - +14.7 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_regs_sync``
     - 558 µm² (49 %)
     - +298.0 (``clk``)
     - +48.3 (``clk``)
     - +658.5 (``clk``)
     - +18.8 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_regs_red``
     - 73 µm² (54 %)
     - +539.8 (``clk_ports``)
     - +52.4 (``clk``)
     - +786.4 (``clk_ports``)
     - +21.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_regs_servo``
     - 240 µm² (50 %)
     - +468.0 (``clk``)
     - +47.7 (``clk``)
     - +733.6 (``clk``)
     - +18.9 (``clk_ports``)
     - 0, 0
     - pass
   * - ``bdc_regs_dc``
     - 181 µm² (54 %)
     - +483.3 (``clk_ports``)
     - +52.2 (``clk``)
     - +747.2 (``clk``)
     - +19.6 (``clk_ports``)
     - 0, 0
     - pass
   * - ``bdc_regs_dma``
     - 243 µm² (49 %)
     - +376.9 (``clk``)
     - +51.3 (``clk``)
     - +698.3 (``clk``)
     - +21.0 (``clk_ports``)
     - 0, 0
     - pass
   * - ``bdc_dma``
     - 17,150 µm² (48 %)
     - +31.0 (``clk``)
     - +15.1 (``clk``)
     - +537.9 (``clk``)
     - +13.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_redundancy``
     - 2,087 µm² (54 %)
     - +47.8 (``clk``)
     - +38.5 (``clk``)
     - +530.9 (``clk_ports``)
     - +18.0 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_redundancy_gate``
     - 584 µm² (33 %)
     - +152.3 (``clk``)
     - +39.5 (``clk``)
     - +609.7 (``clk_ports``)
     - +19.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_dc_engine``
     - 7,499 µm² (48 %)
     - +91.0 (``clk_ports``)
     - +22.5 (``clk``)
     - +555.9 (``clk_ports``)
     - +15.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_dc_engine_alloc``
     - 249 µm² (33 %)
     - +519.6 (``clk_ports``)
     - +64.3 (``clk``)
     - +765.7 (``clk_ports``)
     - +20.7 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_ring_status``
     - 1,079 µm² (62 %)
     - +149.6 (``clk_ports``)
     - +37.5 (``clk``)
     - +581.2 (``clk_ports``)
     - +19.5 (``clk``)
     - 0, 0
     - pass
   * - ``bdc_resets``
     - 25 µm² (25 %)
     - +566.9 (``clk_ports``)
     - +106.9 (``gmii_rx_clk1``)
     - +797.5 (``clk_ports``)
     - +21.8 (``gmii_rx_clk1``)
     - 0, 0
     - pass

The time base passed on the tree of commit a6a4b40 as well, before the last
change of its time maps, with +54.0 ps of setup at ``WC``, +11.6 ps of hold
at ``BC`` and no router DRC violation. On the release tree its smallest
margin is hold at ``BC`` between registers of the core clock (+14.5 ps), and
every GMII clock and virtual port clock keeps at least +18.7 ps of hold at
``BC``. The closest reset check is the removal of ``gmii_rx_rst_n[3]`` at
``BC`` (+28.9 ps), and the worst recovery, that of ``rst_n`` at ``WC``, has
421.0 ps to spare.

The unit reset is timed in every run of the table, and the checker judges
the recovery and removal checks at its ports with the other checks of their
clock. Before commit 859b229 the sign-off report took only the slack of the
clock's own path group, so in the runs on earlier trees these checks were
read from the flow's final report and not judged by the checker. They met in
each (the removal of the DC register group, for example, with 29.2 ps to
spare at ``BC`` on the tree of commit 3927872). Of those runs, the final
reports still kept of the time base, the servo, the sync unit, the DC
register group, the tag allocator, the register unit, the image port and the
DMA give at least +12.6 ps for these checks.

The servo, the DC register group and the tag allocator pass since each of
their outputs comes from a register (see Results). With an input delay and
an output delay of 1,041.5 ps each and 50 ps of uncertainty, a path from an
input port straight to an output port misses by 50 ps before any cell, and
no layout setting can close it. The redundancy gate and the transmit mux had
such paths and failed on earlier trees: the gate from the muxes' answers,
``gate_commit_ready`` and the sources' valids to its commit and ready
outputs (−240.5 ps setup at ``WC`` and −95.3 ps hold at ``BC`` on the tree
of commit d200d24), the mux from ``launch_valid`` to ``launch_ready``
(−196.2 ps at the clock tree step under the earlier constraints) and from
``tx_domain_ready`` to ``mac_valid``. Both now drive every output from a
register. The gate commits two cycles after the muxes answer open, and a mux
that answers open holds the answer for that commit ("Redundancy", Acyclic
frames, and "Ring", Acyclic gate). The gate and the mux first passed on the
trees of commits 0cc9093 and 30763a5, and a search of the flattened RTL of
each unit for a path from an input to an output that meets no register found
none before those layouts.

The register unit is laid out as the block holds it, with 25 error inputs
and all nine register groups connected, and has 6,386 pins. The edge of its
die at a core utilization of 30 % holds 5,672 with a pin on every second
track, and pin placement stopped there in its first run (tree of commit
cd71d33). At 20 % it passed in one run on the tree of commit 039914f, and on
the release tree it passes with its smallest margin in hold at ``BC``
between registers of the core clock (+14.7 ps). The flow's own hold repair
after the clock tree stopped at its share with 9,750 buffers, and the second
repair added 7,211. The earlier run on the tree of commit f667909 laid out
the module's former defaults of 4 error inputs and no connected group, with
4,418 pins, at 30 %, and is not comparable. The image port and the DMA pass
with their smallest margins in hold at ``BC`` between their registers (+18.8
and +13.5 ps).

The image memory passed in its first run with a mode for each corner (tree
of commit 859b229), and its run on the release tree gives the same area and
slack. Its smallest margin is hold at ``BC`` into the write data of a
``fakeram7_128x64`` macro of its output bank (+9.8 ps). The two outputs that
missed in the earlier runs under one mode now meet: ``core_in_rsp[67]`` has
the worst setup at ``WC`` (+125.3 ps), and hold at ``BC`` into the outputs
keeps at least +29.9 ps. The ``pending_q`` flags of the input bank, which
missed hold by 20.8 ps in those runs, met with +16.2 ps at ``BC`` in the
same floorplan on the tree of commit 859b229. The removal of the unit reset
has +46.2 ps at ``BC``.

The return processor passes with its smallest margins in hold at ``BC``
between its registers (+9.2 ps, ``header_word_q[3][16]`` to
``error_record[64]``) and in setup at ``WC`` from the register
``frame_q[99]`` to the output ``table_read[1]`` (+52.5 ps), the same figures
as on the tree of commit db4b14a. The worst setup path between registers or
from an input, at ``WC``, runs from ``table_data[55]`` to
``u_stream.next_start_q[13]`` (+77.6 ps). The synthesis estimate of the run
meets with 37.8 ps to spare, on the path from ``table_data[55]`` to
``u_stream.current_q[161]``.

Two changes brought it there. In the earlier runs a full-buffer report from
the input ``full_tag`` selected one of 1,024 generation flags of the
retirement, compared its generation and wrote it in the cycle in which it
arrived. The worst path had 28 cells and took 1,037 ps after the input delay
of 1,041.5 ps, and the layout missed setup at ``WC`` by 71.8 ps (tree of
commit e956bf3). The retirement now holds the report a cycle in a register
before the lookup ("Receive path", Return processor). No path from that
register is among the twelve that the estimate lists. The lookup for a copy
dropped for its length or structure, which starts from a register as well,
meets the estimate with 42.3 ps to spare. On the tree of commit 92a702c,
with that change alone, the report after the clock tree gave a worst setup
slack of +1.2 ps, but the router left 3 violations (a short, a metal spacing and an
end-of-line spacing fault) on M4 at ``wdata_in[11]`` of the macro in row 4 of
``u_stream.u_store``, and the extraction of the final report refused the
short, so that run has no timing after routing. The pin lies level with the
macro's VDD rail on M4, which starts 24 nm beyond the pin. The router had
dropped a via from the M5 track 36 nm inside the macro edge and patched M4
across the rail. The run on the tree of commit db4b14a differs only in the V4
obstruction along the pin edges (see Layout), which leaves the floorplan and
the supply grid otherwise exactly as before, and routes with no violation.

The first run of the return processor, on commit 859b229 with the macro
placer, left 4,182 router violations (1,859 metal spacing, 764 end-of-line
keep-outs, 651 end-of-line spacing, 407 shorts, 286 corner spacing, 209 cut
spacing and 6 cut shorts), 3,589 of them on M4 at the pin edges of its 32
``fakeregfile_128x64`` macros. With the macros placed as the receive buffer's
(tree of commit e956bf3) it left 3 violations, all on M4 at one pin of the
macro in row 14 of ``u_retire.u_pending``, against its VSS rail.

The DC engine passes with its smallest margin in hold at ``BC`` between its
registers (+15.5 ps). The ring and port fields of its error record
(``error_record[75]`` and ``[76]``) now come from a register that follows
the input ``ring``. On the trees before it they followed ``ring`` through
two buffers, and such a path from an input port to an output port has no
time in a unit run: the fourth run, on the tree of commit e956bf3, missed on
these outputs by 154.7 ps of setup and 75.6 ps of hold at ``WC`` and routed
with no violation, with every path between registers met. ``bdc_top`` ties
``ring`` to a constant and the error valid comes from registers that are
clear in reset, so the record is the same whenever it is valid, which an
assertion of the engine checks. A search of the unit's netlist before layout
(``report_checks`` from every input to every output) found these two outputs
as its only paths from an input to an output, and none after the change. The
first run, on commit a53990a with the macro placer, left 1,201 router
violations, 1,136 of them on M4 at the pin edges of its ten
``fakeregfile_128x64`` macros. Every later run places the macros as the
receive buffer does.

The ring's status unit ``bdc_ring_status`` passed in its first run (tree of
commit ccd5679), and its run on the release tree gives the same area and
slack. It holds every register that ``bdc_ring`` had of its own, with the
same behaviour at the ring's ports. Its record of an unmapped launch is now
registered with its valid, as the DC engine's is. The gates from its inputs
to its outputs stay in ``bdc_ring`` (see Layout), and a search of its
netlist found no path from an input to an output.

The reset synchronizers ``bdc_resets`` pass at a core utilization of 5 %
with a buffer share of 100 %. In the first run, at 40 % with a share of 60
%, the rows were full after 32 hold buffers and hold missed on every output,
by up to 394.8 ps at ``BC`` on ``rx_rst_n[2]``, whose minimum output delay
of −400 ps asks for about 450 ps of delay, and by 18 ps between the two
flops of each synchronizer. The routed netlist of the release tree has 165
hold buffers, 157 from the two repairs after the clock tree and 8 from the
repair after global routing.

The tag tracker passes at a core utilization of 18 %, with its smallest
margin in hold at ``BC`` into the write data of a deadline queue's macro
(+9.4 ps) and +33.5 ps of setup at ``WC``, from the input ``update`` into a
deadline queue. Its 88 ``fakeregfile_128x64`` macros (the records, both
arrival mark arrays, the free list and the four deadline queues) are placed
as the receive buffer's, in five columns of back to back pairs with channels
of 51.4 µm.

Its earlier runs, on the trees of commits ae065c1 to 5ec0de1, left 2,068 to
4,405 router violations at 18 % to 40 % and had no timing after routing. In
the run on the tree of commit 5ec0de1 (2,068 violations, its report read
again), 1,789 of the 2,034 entries that give one box on one layer lay within
2 µm of the pin edges of the second and fourth macro columns, and 51 within
2 µm of those of the other three columns. The track grid of M4 also has a
pattern of x positions 36 nm apart across its tracks. In the second and fourth
columns a line of that pattern fell inside each 24 nm pin, 3 nm from one of
its ends, and the faults at those edges are V4 cuts and M4 and M5 wire ends
just outside the pins (366 cut spacing faults on V4, and 622 end-of-line
faults on M4 and 303 on M5 at those edges). No such line fell inside a pin
of the other columns. The macro placement now moves each macro of the
tracker on by M5 tracks until no line of the pattern falls inside its pins
(``BDC_MACRO_CLEAR_PINS``, set in ``syn/config.mk`` for the tracker alone),
which moved the second and fourth columns by 96 nm. The placements of the
other units are unchanged.

Four runs were made with that placement before the release tree. The first,
on a tree with the readies of the tracker from registers that was not
committed, routed with no violation and missed setup at ``WC`` by 60.0 ps,
on paths from the input ``step_cycle`` through the deadline check into the
adders of the deadline queues, and hold at ``BC`` by 1.8 ps, into the write
address of a deadline queue's macro. The second, on the tree of commit
14db177, which registers the step record at the input and lets the hold
repairs keep 30 ps in hand for this unit, routed with no violation, met hold
at both corners and missed setup at ``WC`` by 21.3 ps on 66 endpoints: from
``epoch`` through the deadline check into the deadline queues (−21.3 ps),
from ``ctrl`` into the deadline check (−6.7 ps), from ``cycle_closed`` into
the cycle counters (−6.4 ps) and from ``now_ns`` into the deadline check
(−1.7 ps). The third, on the tree of commit 688d0f0, takes the epoch and the
timeouts of the deadline check and the closed events through registers as
well (see "Tag tracker", Deadlines and Cycles and banks) and passed, with
+29.4 ps of setup at ``WC`` and +8.4 ps of hold at ``BC``. The fourth, on
the tree of commit 9bbb271, whose tracker writes out the owner checks that
functions had read outside their arguments (which synthesis follows and
simulation does not), passed as well, with +33.4 ps of setup at ``WC`` and
+14.2 ps of hold at ``BC``. The run on the release tree, in the table, keeps
that placement.

The return pieces pass at a core utilization of 32 %, their four
``fakeregfile_128x64`` macros placed in back-to-back pairs, with +16.5 ps of
hold at ``BC`` as the smallest margin. Two earlier runs, on the trees of
commits ec522e9 and e50e414, which differ only in a comment, gave the same
figures as each other, with +16.2 ps of hold at ``BC``. The unit had passed
at 40 % with the macro placer on the tree of commit e27b220. With the steady
time of the forwarder's wait (trees of commits e956bf3 and 5ec0de1) the
router left 507 violations at 40 %, 182 at 32 % and 302 at 25 %, where every
slack at both corners was positive. Two runs of the unchanged unit at 32 %
on the tree of commit 9f8ae7d gave the same 182 (69 shorts, 66 metal spacing
and 47 end-of-line keep-outs). All of them lay within 0.1 µm of the pin edge
of one macro (``u_store``, row 2), 175 on M4 and 7 on M5. Of these, 109 were
against the macro's own supply rails and 66 against the macro itself, and
global routing had reported no overflow. The macro placer had set the pin
centres of that macro 2 nm from an M5 track, where a via dropped onto a pin
meets the rails that end 24 nm from it, and those of the other three 5 nm
and 20 nm from one. The paired placement puts every pin halfway between two
M5 tracks, here in one column of two pairs with channels of 40.7 µm. At 40 %
(the tree of commit ec522e9 with that one setting changed, not committed) it
makes two columns with channels of 17.7 µm, and the router left 3 violations
at one pin of row 0 (a short with the macro's VDD rail, and a metal spacing
and an end-of-line spacing fault against the macro), so ``syn/config.mk``
keeps 32 %. The runs of the earlier trees at 40 % and 25 % were not run
again, and their violations were not located.

The first runs of the four register groups and of the tag allocator, at a
core utilization of 40 % and a buffer share of 60 %, missed hold at ``BC`` on
their outputs by 107 to 127 ps. The second hold repair stopped at its share
and then found the rows full. The tag allocator also had more pins than the
edge of its die held, at 40 % and at 20 %. These units now have a core
utilization of 20 % (12 % for the tag allocator) and a buffer share of 100 %.

The receive buffer passes at a core utilization of 22 % with its smallest
margin in hold at ``BC`` into the write address of a macro of its forward
queue (+11.8 ps). On the tree of commit 7d62700, which adds the window of a
transmit reset, the router left 69 spacing faults at 25 %, at the pin edges
of two macro columns. On the tree of commit cffa7c2, at 25 %, every path
into its 72 macros (64 ``fakeram7_256x32`` of the frame buffer and 8
``fakeregfile_128x64`` of the forward queue) met setup at ``WC`` with
104.2 ps to spare, the read address of the frame buffer among them, which is
the worst net of the block netlist before buffering. Timed in one mode for
both corners (tree of commit a52fa21), the same placement missed hold at
``BC`` on its outputs by up to 118.5 ps. ``read_ready`` is driven from 40
registers and from no input port, so the path from ``mac_word`` to
``read_ready`` of earlier trees is gone.

The frame builder passes with its smallest margin in hold at ``BC`` between
two stages of its egress time conversion (+13.4 ps). Its latest path at
``WC`` runs from the age of a launch count conversion to the output
``launch`` (+95.7 ps). On the tree of commit 9490204 it missed setup by
331.4 ps at ``WC`` and 194.6 ps at ``BC``, from the input ``epoch`` to the
output ``launch``, because each copy's ``bdc_launch_count`` marked the count
valid and chose it by comparing ``epoch`` with its registered copy in the
same cycle. The count and its mark now come from flops. The first run with
that RTL, on the tree of commit b31443d at 35 %, met every clock (+109.9 ps
setup at ``WC``, +5.4 ps hold at ``BC``) but left 3 router violations at the
write data pin ``wdata_in[13]`` of one macro of the frame store, against its
VSS rail on M4. The router had set a via from M5 on the pin. A second run at
32 % left 17 at the pin edges of four macros, with 5 shorts, so that run has
no timing after routing. The run in the table keeps M5 clear for 0.1 µm on
each side of the pin edges (see Layout) and routes with no violation. On the
tree of commit ba99dd2, timed in one mode for both corners at a core
utilization of 40 %, the path from ``epoch`` missed by 422.5 ps, and at 40 %
with a mode for each corner the router left 33 violations at the pin edges
of three register files.

The scheduler passes at a core utilization of 30 % with its smallest margin
in hold at ``WC``, from the input ``tx_map`` into its registers (+8.0 ps).
Its first run on its present RTL, on the tree of commit e005466 at 35 %, met
both corners at global routing (worst setup +46.6 ps), but the router left 3
violations at one pin of one of its 37 ``fakeregfile_128x64`` macros
(``u_table.g_desc_copy[0]``, row 3), a short and two spacing faults against
the macro's own VDD rail on M4, and the extraction of the final report
refused the short, so that run has no timing after routing. At 40 % on the
tree of commit ba99dd2 the router left 16 violations at the pin edges.

Equivalence
-----------

``make equivalence`` proves each routed netlist (``6_final.v``) of ``make
pnr`` against the RTL that synthesis read, with the inner stages of that
synthesis run as hints. The checker compares in its mode ``replace``: every
power-up state of the netlist must act as some power-up state of the RTL,
and registers may be merged or moved. Glitches on clocks and resets and the
clock crossings are not checked (``control_rule: off``), because each unit
with more than one clock needs that setting. Only exit status 0 passes, and a
run that reaches its wall budget fails.

.. list-table:: Routed netlists of the release tree against the RTL, measured by ``make equivalence``
   :header-rows: 1
   :widths: 22 58 20

   * - Unit
     - Result
     - Wall time, peak memory
   * - ``bdc_mac``
     - proved equal (exit 0), clocks ``clk``, ``gmii_tx_clk``,
       ``gmii_rx_clk``, routed netlist of the release tree
     - 7.8 s, 587 MB
   * - ``bdc_timebase``
     - proved equal (exit 0), clocks ``clk``, ``gmii_tx_clk`` and the four
       bits of ``gmii_rx_clk``, routed netlist of the release tree
     - 15.2 s, 880 MB
   * - ``bdc_servo``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 1.8 s, 240 MB
   * - ``bdc_sync_io``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 7.0 s, 600 MB
   * - ``bdc_rx_buffer``
     - proved equal (exit 0), clock ``clk``, its 72 macros compared at their
       pins, routed netlist of the release tree
     - 2.8 s, 350 MB
   * - ``bdc_image_mem``
     - proved equal (exit 0), clock ``clk``, its 64 macros compared at their
       pins, routed netlist of the release tree
     - 18.2 s, 1,063 MB
   * - ``bdc_tx_mux``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 3.4 s, 374 MB
   * - ``bdc_return_proc``
     - proved equal (exit 0), clock ``clk``, its 32 macros compared at their
       pins, routed netlist of the release tree
     - 180.4 s, 1,924 MB
   * - ``bdc_return_pieces``
     - proved equal (exit 0), clock ``clk``, its 4 macros compared at their
       pins, routed netlist of the release tree
     - 9.7 s, 569 MB
   * - ``bdc_tag_tracker``
     - proved equal (exit 0), clock ``clk``, its 88 macros compared at their
       pins, routed netlist of the release tree
     - 13.3 s, 824 MB
   * - ``bdc_frame_builder``
     - proved equal (exit 0), clock ``clk``, its 16 macros compared at their
       pins, routed netlist of the release tree
     - 20.7 s, 1,021 MB
   * - ``bdc_sched``
     - proved equal (exit 0), clock ``clk``, its 37 macros compared at their
       pins, routed netlist of the release tree
     - 24.1 s, 1,159 MB
   * - ``bdc_image_port``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 5.3 s, 518 MB
   * - ``bdc_regs``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 20.9 s, 988 MB
   * - ``bdc_regs_sync``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 1.2 s, 194 MB
   * - ``bdc_regs_red``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 0.5 s, 171 MB
   * - ``bdc_regs_servo``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 0.8 s, 204 MB
   * - ``bdc_regs_dc``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 0.7 s, 176 MB
   * - ``bdc_regs_dma``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 0.7 s, 181 MB
   * - ``bdc_dma``
     - proved equal (exit 0), clock ``clk``, its 16 macros compared at their
       pins, routed netlist of the release tree
     - 33.5 s, 1,475 MB
   * - ``bdc_redundancy``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 4.7 s, 400 MB
   * - ``bdc_redundancy_gate``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 1.1 s, 203 MB
   * - ``bdc_dc_engine``
     - proved equal (exit 0), clock ``clk``, its 10 macros compared at their
       pins, routed netlist of the release tree
     - 17.1 s, 750 MB
   * - ``bdc_dc_engine_alloc``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 0.7 s, 174 MB
   * - ``bdc_ring_status``
     - proved equal (exit 0), clock ``clk``, routed netlist of the release
       tree
     - 1.4 s, 240 MB
   * - ``bdc_resets``
     - proved equal (exit 0), clocks ``clk``, ``gmii_tx_clk`` and the four
       bits of ``gmii_rx_clk``, routed netlist of the release tree
     - 0.6 s, 154 MB

Every proof ran with two threads (``EQUIV_THREADS=2``) on the routed netlist
of its run in Layout results, in the clone that laid the unit out. The wall
time and the peak resident memory are those that the checker reports for the
proof. The proofs ran on the eight-core machine of the layouts, at times
beside the layouts of another clone, so their wall times are those of a
shared machine.

Gate level
----------

``make gate-level`` runs the netlist of ``make synth`` (the whole block) in
the four-state simulator with the platform's cell models, the timing checks
of the models off, and the behavioural models of the macros and of the clock
gate cell. Every register starts at X. ``top_smoke`` releases the resets,
waits for the register port and then checks that every GMII, sync,
interrupt, register port, image port and DMA port control output is known,
before its register and ring settings tests. ``GATE_TEST=top_loop`` and
``GATE_TEST=top_loop1`` send frames round ring 0 and ring 1, and
``GATE_TEST=top_launch`` runs the launch test of the top testbench, with
frames on both rings at once.

The top testbench's cover points read signals inside the RTL hierarchy,
which the flat netlist does not have, so a gate-level run leaves them out.
They hold no check. The checkers that the testbench binds into the tag
tracker and the transmit mux find no such modules in the netlist and do not
run, so the tag and guard band invariants are checked at RTL only. The
netlist has no timing in these runs.

A run of the top testbench on the block netlist needs about 3 GB. On the
netlist of commit 1d6601a the run of ``top_smoke`` peaked at 2.3 GB
resident and that of ``top_launch`` at 2.9 GB. On the netlist of commit
abe748b the run of ``top_launch`` took 15.0 minutes of wall time on a
shared machine, on that of commit 7294506 15.8 minutes beside other
jobs, and on that of commit e956bf3 13 minutes beside a full CI run. An earlier run of
``top_tx``, whose ring 1 has 256 node models, was stopped by the machine's
out-of-memory killer after 27 minutes with 1.8 GB resident, while other jobs
filled the memory, so it has no result.

.. list-table:: The block netlist, measured by ``make gate-level``
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``top_smoke`` (seed 1)
     - passes after 4,675 core cycles, every control output known after
       reset (netlist of commit e956bf3)
   * - ``top_launch`` (seed 1)
     - passes after 163,530 core cycles with 888 checks: 198 frames on each
       ring go out and return on rings of four node models, six cycles
       complete on each ring, and all 396 frames start within 3.825 ns of
       their offsets (netlist of commit e956bf3)
   * - ``top_loop`` (seed 1)
     - passes after 56,281 core cycles: frames of ring 0 loop back through a
       one-node ring model, and their data on the wire and the returned input
       image are checked
   * - ``top_loop1`` (seed 1)
     - passes after 56,281 core cycles: frames of ring 1 loop back through a
       one-node ring model, and their data on the wire and the returned input
       image are checked

The runs of ``top_loop`` and ``top_loop1`` above were made on the netlist of
commit 068ebb0 and were not repeated on the present one.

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

Every run writes the netlist and these reports: area, cell usage, overall
and per-clock worst setup slack, the twenty worst endpoints, the ten worst
failing paths in full, and the synthesis estimate of the layout, which lists
the latest paths and the largest operators. ``summary.txt`` in each folder
holds the figures that are quoted below.

A run passes when the synthesis estimate of the layout meets every clock
and every clock has at least one timed path. The estimate counts the wires,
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

Every clock has an uncertainty of 50 ps. The clocks are asynchronous to each
other, because every crossing goes through the synchronizer and FIFO
wrappers.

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
     - 2,000 ps
     - −500 ps
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er`` of port i
     - ``gmii_rx_clk<i>``
     - 5,500 ps
     - 500 ps
   * - ``rst_n``, ``link_up``, ``latch_in``
     - ``clk``
     - 1,042 ps
     - 0 ps
   * - ``gmii_tx_rst_n``, ``gmii_rx_rst_n`` of port i
     - own GMII clock
     - 4,000 ps
     - 0 ps

No path from a reset input, ``link_up`` or ``latch_in`` is timed. The resets
are asserted asynchronously and released by a reset synchronizer in their own
domain, and the other two enter through synchronizer wrappers.

A unit alone (``syn/bdc_unit_core.sdc``, ``syn/bdc_mac.sdc``,
``syn/bdc_timebase.sdc`` and ``syn/bdc_common.sdc``) gives each core-clock
port half of the core period, 1,042 ps maximum and 104 ps minimum, because
its ports meet a neighbouring unit in the same clock. A combinational path
from an input port straight to an output port therefore has no time left in
a unit run, and such paths are judged in the block run, where both ends are
registers. The MAC and time base keep the GMII delays of the block on their
GMII pins and give the counts that pass between them half of the GMII period.
The wrapper build ``bdc_common_lint_top`` has a second clock, ``other_clk``,
which takes the name ``gmii_tx_clk``.

Results
-------

The figures below were measured by ``make synth`` for the block and by
``make synth-units`` for the units, at the slow corner, on committed RTL. The
block and the units ``bdc_sched``, ``bdc_frame_builder``, ``bdc_image_mem``,
``bdc_image_port``, ``bdc_tx_mux``, ``bdc_redundancy`` and
``bdc_redundancy_gate`` were measured after the timing fixes described below.
The rows of the other units come from an earlier run of the same target and
were not measured again. Area is in square
micrometres and includes the macros. Slack is the worst setup slack, first by
the estimate of the layout over all clocks, then per clock on the netlist as
written before buffering.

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
     - 286,160
     - 430,218
     - 106,788
     - +6 ps, met
     - ``clk`` −1,746, ``gmii_tx_clk`` +4,013, each ``gmii_rx_clk<i>`` +2,420

The block build contains the time base, four MACs, both rings with their
scheduler, frame builder, transmit muxes, receive buffers, return processor,
tag tracker and image memory, the image port and the registers. The servo,
the sync and latch unit, the DC engine, the redundancy manager and the DMA
are not in it yet, so its figures will change as they join. The latest path
of the estimate runs in the return processor, from the datagram position
register of its stream stage to the line buffer of its image stage, with
6 ps to spare. The per-clock slack of the netlist before buffering is set by
unbuffered nets of high fan-out, which layout buffers.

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
     - 3,396
     - 22,788
     - 6,200
     - +36 ps, met
     - ``clk`` −164, ``gmii_tx_clk`` +1,061, ``gmii_rx_clk0`` +2,420
   * - ``bdc_timebase``
     - 5,878
     - 32,768
     - 9,954
     - +5 ps, met
     - ``clk`` +14, ``gmii_tx_clk`` +3,793, ``gmii_rx_clk<i>`` +6,336 or more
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
     - 16,677
     - 40,069
     - 10,945
     - +21 ps, met
     - ``clk`` −348
   * - ``bdc_frame_builder``
     - 8,531
     - 27,591
     - 7,474
     - −56 ps, missed
     - ``clk`` −107
   * - ``bdc_tx_mux``
     - 1,441
     - 8,640
     - 2,480
     - −33 ps, missed
     - ``clk`` −117
   * - ``bdc_redundancy``
     - 778
     - 4,852
     - 1,045
     - +4 ps, met
     - ``clk`` −112
   * - ``bdc_redundancy_gate``
     - 145
     - 1,065
     - 207
     - −81 ps, missed
     - ``clk`` −132
   * - ``bdc_regs``
     - 3,883
     - 23,983
     - 5,458
     - +7 ps, met
     - ``clk`` −204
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
     - 9,659
     - 13,852
     - 3,667
     - −126 ps, missed
     - ``clk`` −708, ``gmii_tx_clk`` +7,179

The worst miss of every unit that misses is a combinational path from an
input port to an output port, which a unit run leaves no time for. Once such
a path misses, synthesis aims the rest of the unit at what it can reach, so
smaller misses follow on other paths of the same unit. The worst paths are:

* ``bdc_frame_builder``: ``frame_read_valid`` of one copy to
  ``frame_read_ready`` of the other.
* ``bdc_tx_mux``: ``tx_domain_ready`` to ``mac_valid``, and ``launch_valid``
  to ``launch_ready``.
* ``bdc_redundancy_gate``: ``gate_commit_ready`` of one port to
  ``gate_commit_valid`` of the other, because a frame is committed on every
  port it leaves by in the cycle the answers come back.
* ``bdc_rx_buffer``: ``mac_word`` to ``read_ready``, and a register to
  ``forward_head`` that misses by 15 ps.
* the wrapper build: the bypass of the FIFO from ``data_in`` to
  ``fifo_data`` and the status outputs.

These close in the block run, where both ends are registers. In the
``bdc_sched`` run the smaller misses behind them are ``now_ns`` into the lead
point compare (19 ps), which has half a period of input delay in the unit
run, and one register path in the time-to-count conversion (8 ps). The same
conversion meets in the block run, where it is the latest path. Every
register path of ``bdc_frame_builder`` meets in its unit run, and its only
other misses are the launch queue outputs to ``launch`` (8 ps at most),
which reach the transmit muxes and meet in the block run.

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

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
``make synth-units`` for the units, at the slow corner, on the committed RTL
as it stood when this page was written. Area is in square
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
     - 47,169
     - 169,078
     - 46,224
     - +1 ps, met
     - ``clk`` −1,091, ``gmii_tx_clk`` +4,346, each ``gmii_rx_clk<i>`` +2,420

The block build contains the time base, four MACs, both rings' scheduler,
frame builder and transmit muxes, and the registers. The image memory, image
port, receive buffers, return processor, tag tracker, DMA, servo, sync unit
and DC engine are not in it yet, so its figures will change as they join.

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
     - 15,587
     - 36,253
     - 9,641
     - −146 ps, missed
     - ``clk`` −226
   * - ``bdc_frame_builder``
     - 8,531
     - 27,591
     - 7,474
     - −56 ps, missed
     - ``clk`` −107
   * - ``bdc_tx_mux``
     - 1,137
     - 6,847
     - 2,057
     - −36 ps, missed
     - ``clk`` −76
   * - ``bdc_regs``
     - 3,883
     - 23,983
     - 5,458
     - +7 ps, met
     - ``clk`` −204
   * - ``bdc_image_mem``
     - 27,883
     - 36,385
     - 8,227
     - −66 ps, missed
     - ``clk`` −320
   * - ``bdc_image_port``
     - 3,004
     - 19,941
     - 5,501
     - −140 ps, missed
     - ``clk`` −176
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
smaller misses follow on other paths of the same unit. In ``bdc_sched`` these
include register paths in its time-to-count multiplier (86 ps) and slow
cycle cursor (83 ps), which meet in the block run. The worst paths are:

* ``bdc_sched``: ``ctrl`` to ``next_launch_ns``.
* ``bdc_frame_builder``: ``frame_read_valid`` of one copy to
  ``frame_read_ready`` of the other.
* ``bdc_tx_mux``: ``launch_valid`` to ``launch_ready`` and
  ``gate_commit_ready``, and ``mac_report`` to ``report``.
* ``bdc_image_mem``: ``input_swap_valid`` and ``output_swap_valid`` to the
  swap-due outputs, ``builder_req_ready`` and ``status_ready``.
* ``bdc_image_port``: the AXI read and write address fields to
  ``s_axi_arready`` and ``s_axi_awready``, about 1.2 ns of logic.
* ``bdc_rx_buffer``: ``mac_word`` to ``read_ready``, and a register to
  ``forward_head`` that misses by 15 ps.
* the wrapper build: the bypass of the FIFO from ``data_in`` to
  ``fifo_data`` and the status outputs.

The first three close in the block run. The image port's ready outputs
depend on the address of the burst that they accept, and the block
constraints give the AXI4 ports 1,250 ps on each side, so these paths will
fail when the image port joins the block. The block's worst path by the
estimate is a 33-bit subtraction in the scheduler's slot cursor
(``lead_ns_q`` to ``low_relative_q``), within one 32-bit add but met with
only 1 ps to spare. At medium effort the same build missed it by 48 ps.

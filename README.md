# Barito-DC

Barito-DC is the main device of two redundant fieldbus rings, written in
SystemVerilog for ASAP7 with a 480 MHz core clock. Each ring launches cyclic
frames at exact system-time offsets on its primary GMII port, tracks every
frame by tag until it returns on the secondary port, and moves the returned
data into double-buffered process images that application cores read over
AXI. The specification is in `doc/` (start with `doc/index.rst`).

```
             AXI4-Lite              AXI4 sub (images)        AXI4 mgr
                 |                          |                    |
             bdc_regs                bdc_image_port           bdc_dma
      (error log, irq, table)               |            (descriptors, slots)
                 |               +----------+----------+         |
   bdc_timebase <- bdc_servo     |                     |  <------+
        |   \                bdc_ring[0]           bdc_ring[1]
        |    bdc_sync_io   sched and table, frame builder, tx muxes,
        |  (sync, latch)   rx buffers, return processor, tag tracker,
        |                  redundancy manager and acyclic gate,
        |                  DC engine, image memory
        |                     |        |            |        |
        +---- time maps --- bdc_mac[0] [1]      bdc_mac[2] [3]
                              |        |            |        |
                             GMII P0  S0           P1       S1
```

## Features

- Four GMII MACs with preamble, SFD and CRC-32, launch on an exact transmit
  count, SFD timestamps, receive checks, statistics and asynchronous FIFOs
  that flush on either side's reset. A frame cut by a core reset ends with an
  error byte.
- System time of 64-bit nanoseconds with a 32-bit fraction, stepping exactly
  25/12 ns per core tick with a modulo-12 remainder, a clamped rate
  correction, atomic steps with an epoch, and count-to-time maps for every
  GMII clock domain.
- The PI servo with median-of-three rejection, step threshold, anti-windup
  and hold, fed from the reference node's time in each returned system frame
  and discarding samples from frames launched before the last step.
- Per ring: a 64-slot frame table with fast and slow classes, 512 datagram
  descriptors and a shadow bank whose commit is checked and swaps at the next
  slow cycle (a table whose slots share a descriptor is refused), a pacer
  that requests each build a lead time ahead, launches on the nearest 8 ns
  transmit slot and finds the cycle grid of the new time after a step, the
  acyclic guard-band gate, a drain before a disabled ring runs again, and a
  frame builder at line rate that adds the block's two time datagrams to the
  system frame and drops a late frame at once.
- Per ring: 64 KiB receive buffers with a second queue for forwarded returns
  and arrival reports, a return processor that checks FCS, tag, generation,
  length and structure in a first pass before any write, merges copies by tag
  and catches partial copies for forwarding, a forwarder that sends a caught
  cyclic frame longer than every gap of S in pieces of whole datagrams, and a
  tag tracker with 1,024 tags, generations, piece counts, four deadline
  queues and cycle completion in order.
- Per ring: a redundancy manager with break detection from link, wrong-port,
  truncated, missing and short returns, break position, closed-ring recovery,
  a second break while broken and the join of its first repaired break, and
  the timed healing sequence with opening times from the nodes' own
  time, a HOLD request and answer with the DC engine, and healings given up
  with a reason, copies decided at each transmit mux 256 ns before launch,
  and an arbiter that sends forwarded, DC engine and DMA frames
  through the acyclic gates.
- Per ring: a DC engine with the broadcast latch rounds, rate correction over
  a 2^24 ns baseline, 16-round averages with rounding shifts, offset and delay
  writes, the reference time datagram, and new delays for the nodes past a
  break.
- Process images of 16 KiB outputs and 16 KiB inputs per ring in two banks,
  with software commit of outputs, a copy engine with a line interlock, swaps
  that wait for accepted bursts, and an input swap counter.
- The acyclic DMA with a descriptor ring in system memory, up to eight
  outstanding reads, eight shared 2 KiB slots, mailbox returns written back,
  the merge of two partial copies in broken mode, completion write-back with
  time stamps, and error recovery.
- Per ring two sync outputs with programmed phase and width and two latch
  inputs stamped in system time.
- AXI4-Lite registers for every group of "Interface", an error log, the
  interrupt causes, and the C header `sw/bdc_regs.h`, which `make lint`
  checks against the register map.

`doc/known_issues.rst` lists what is missing, every failing test and every
target not met or not measured. The block is not released: not every feature
is fully built and "Known issues" lists failing tests. The last `.ci/run`
(tree of commit 0ef1ee0) passed, in 92 minutes on 8 cores.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Launch error of every cyclic frame at the pins | 3.825 ns at worst over 396 frames | one 8 ns slot | `make test`, `top_launch` |
| Launch error with the acyclic queue full (all eight DMA slots held, both rings) | 3.825 ns at worst over 594 cyclic frames | one 8 ns slot | `make test`, `top_dma_launch` (both simulators, seed 1) |
| Time map error, worst and RMS | 53.6 ps and 24.5 ps | about 0.1 ns | `make test`, `timebase_map` |
| Timestamp error after calibration, worst | 57.3 ps plus the 8 ns quantization | one 8 ns period | `make test`, `timebase_map` |
| Time map error 2,000 to 2,500 counts ahead, from 1 µs after a rate change of ±500 ppm | 59.7 ps | about 0.1 ns | `make test`, `timebase_map` |
| Main device against the reference, 2,000 servo updates | 1.03 ns RMS, 3.33 ns worst | 10 ns RMS | `make test`, `servo_real` |
| Segment delay against the true delay after 16 rounds, DC engine alone, 8 ns quantization and 2 ns jitter | 1.735 ns at worst | ±3 ns | `make test`, `dc_precise` |
| Segment delay against the true delay after 16 rounds at the top level, a 256-node ring over ±100 ppm and an 8-node ring measured together, 15 node times wrapping 2^32 ns in mid-round | 1.627 ns at worst on the 256-node ring, 0.781 ns on the 8-node ring, 0.593 ns RMS over 266 segments | ±3 ns | `make test TEST=top_dc_delay` (four-state, seed 1; Verilator gave the same on an earlier tree) |
| Every node of both rings against the reference node after convergence, 200 cycles, 0.1 ppm/s wander and 2 ns cable jitter | 7.14 ns at worst on ring 0, 6.01 ns on ring 1 | ±20 ns | `make test TEST=top_dc_sync` (four-state, seed 1) |
| Main device against the reference node over the same 200 cycles | 4.09 ns RMS, 6.01 ns worst | 10 ns RMS | `make test TEST=top_dc_sync` (four-state, seed 1) |
| Every node's time stepped 40 µs with 2.9 system frames in flight (design review R6) | exactly one servo step, 3 samples discarded | one step | `make test TEST=top_dc_servo` (four-state, seed 1; Verilator gave the same on an earlier tree) |
| Reference time withheld for 48 cycles, then sent again | rate held for the 48 cycles; 37 samples and no step after it, main device 6.29 ns RMS over the next 30 cycles | rate held, no step | `make test TEST=top_dc_servo` (four-state, seed 1; Verilator gave the same on an earlier tree) |
| Time step exactness | 1,000,940 ticks exact against an integer model | exact | `make test`, `timebase_exact` |
| Sync pulses and latch stamps against system time, across a +12,345 ns and a -20,000 ns step | 24 fast and 6 slow pulses each 2 to 3 core periods after its programmed time and within one core period of its width; 48 latch stamps within the resolution of "Interface" | edge within one core period plus the fixed output delay; latch within 4.17 ns | `make test`, `top_dc_pulse` (both simulators, seed 1) |
| Break position after a break in the first segment, 256-node ring | 0.02 cycles | 2 cycles | `make test TEST=top_break_first` (both simulators, seed 1) |
| Cycles flagged by one break | 1 in the first and last segment, and in segment 129 of the 256-node ring with a table that meets the forwarding bound (`top_break_middle_fit`, `top_break_frame_fit`); 2 on a 20 µs cable that holds frames of two cycles (`top_c5`); 3 in segment 129 of the 256-node ring, whose two longest frames each hold a datagram that fits no gap on S even as a piece (`top_break_middle`); 0 on a 6-node and a 10-node ring whose two long frames go out in three pieces each (`top_break_pieces`) | 1 | `make test TEST="top_break_first top_break_last top_break_middle_fit top_break_frame_fit top_c5 top_break_middle top_break_pieces"` (seed 1; `top_break_last`, `top_break_middle` and `top_break_pieces` four-state only) |
| Break sweep, 32 breaks over one cycle and every segment of an 8-node and a 6-node ring: cycles flagged per break | 1 at worst | 1 | `make test TEST="top_break_sweep top_break_sweep_2"` (four-state, seed 1) |
| Break sweep: flagged frames passed as good | 0 | 0 | `make test TEST="top_break_sweep top_break_sweep_2"` (four-state, seed 1) |
| Break sweep: cycle after the break complete, with the reference model's WKCs | after all 32 breaks | after every break | `make test TEST="top_break_sweep top_break_sweep_2"` (four-state, seed 1) |
| Break sweep: break position reported | within 0.55 cycles | 2 cycles | `make test TEST="top_break_sweep top_break_sweep_2"` (four-state, seed 1) |
| Break sweep: cycles lost at healing | 0 over 32 healings | 0 | `make test TEST="top_break_sweep top_break_sweep_2"` (four-state, seed 1) |
| Single breaks on a 256-node ring whose table needs pieces (segments 18, 162 and 202) | no cycle flagged, the next cycle complete, position after 0.59, 0.79 and 1.05 cycles, with 3, 6 and 6 pieces forwarded | 1 cycle, position within 2 cycles | `make test TEST="top_break_pieces_long_1 top_break_pieces_long_2 top_break_pieces_long_3"` (four-state, seed 1) |
| Break sweep with healing on that ring, six breaks | at most 1 cycle flagged per break, none passed as good, the next cycle complete after every break, no cycle lost at healing; position within 2.39 cycles at worst, read every 2 µs. On the six-node ring of the same test one flagged frame passed as good after one break (the test fails, see "Known issues") | as above | `make test TEST=top_break_sweep_pieces` (four-state, seed 1) |
| Block synthesis at the slow corner, every unit in it | 826,086 cells, 199,163 registers, 382,816 µm²; the estimate of the layout meets 2,083 ps with 66 ps to spare, on the upper-half sum of a DMA stamp's time conversion, with the block built for 97 % of the period; the netlist before buffering is −1,781 ps, on unbuffered macro addresses. Trees of commits af07d0e and 668ccea | 480 MHz | `make synth` (15 minutes of processor time, 4.7 GB) |
| Layout unit by unit, slow and fast corner | all 26 units of `PNR_UNITS` pass on the RTL of this release (tree of commit 2dc8359, laid out from clean clones with the same RTL, constraints and layout settings), each corner timed in a mode of its own | every net routed, no router DRC violation, no negative slack | `make pnr` |
| Routed netlists against the RTL | proved equal: the routed netlist of every unit of those layouts. Registers are matched freely, and crossings and clock glitches are not checked | each routed netlist proved | `make equivalence` |
| Block netlist from unknown state, four-state simulator | `top_smoke` passes with every control output known after reset, and `top_launch` passes with 396 frames on both rings at once, all within 3.825 ns of their offsets (netlist of commit e956bf3); `top_loop` and `top_loop1` passed on an earlier netlist | one test with frames on both rings | `make gate-level` (seed 1; `GATE_TEST=top_launch` for the second) |
| Line and branch coverage of the RTL (files of `rtl/bdc_top.f`) and cover points | 97.76 % of line points and 97.25 % of branch points, 38 of 38 cover points hit by a passing run (`.ci/run` on the tree of commit 0ef1ee0) | 90 % each, every cover point hit | `make ci`, coverage step |

The delay and sync figures above come from the tree with every unit built,
including the DC engine's healing part (`make ci`, seed 1). After
an aborted healing of an eight-node ring every node stays within 5.73 ns of
the reference node over 30 cycles, the main device within 4.08 ns RMS, and
after the healing and the aborted healing every held node's new `DELAY` is
within 0.43 ns of its true path and its new offset within 6.6 ns
(`make test TEST=top_dc_heal`, four-state, seed 1, in the last `.ci/run`).
The break targets are not met on the 256-node ring: `doc/known_issues.rst`
gives the state of each. `top_break_sweep` and `top_break_sweep_2` measure
the break targets over 32 breaks and print the worst figure of each on their
`break sweep part` lines.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every shipped build, and the
register header against the register map), the unit and top-level tests
under Verilator and the four-state simulator, the synthesis lint of every
build, line, branch and cover point coverage of the Verilator runs, the
mutants of the units whose tests pass and the formal proofs, all in one
parallel make, and ends with a line `N passed, N failed`. The exactly-once
proof is bounded at a depth of 24 cycles, and the guard band proof is
unbounded (by induction). Its variant with the piece rules of the tag
tracker runs far longer, so `make ci` leaves it out, and `make formal-long`
runs it. The twenty-six
longest top-level tests (the DC measurements, which span the DC engine's
2^24 ns rate baseline, the long break tests and the healing tests) run under
the four-state simulator only, which runs this testbench 10 to 15 times
faster than the Verilator build, and `make ci` starts them first. A run still
going after 90 minutes of wall time is stopped and fails. `.ci/run` installs what the flow needs and runs the same
command. A run that is known to fail is listed in `dv/known_failures.txt`
by test, simulator and seed, with its recorded failure and its reason. It
still runs and is reported, and it does not fail `make test` as long as every
failure line of its log matches the recorded failure. Outside CI, `make model` runs the protocol models, `make synth`
and `make synth-units` the synthesis runs, `make pnr` the layout,
`make equivalence` the proof of each routed netlist against its RTL, and
`make gate-level` the block's netlist from unknown state. The block has about
800,000 cells, far more than the layout flow takes whole, so `make pnr` lays
out each unit of `PNR_UNITS` alone. Each unit is synthesized anew from its
file list under one set of constraints (`syn/bdc_layout.sdc`) and laid out at
the slow and fast corners under one config (`syn/config.mk`), which also holds
the floorplan settings of the units that need their own. `make pnr` therefore
does not use the netlist of `make synth`, and `make pnr PNR_UNITS=bdc_regs_sync`
lays out one unit. The verdict of each unit is in
`build/pnr/<unit>/summary.txt`, and "Synthesis", Pass criteria, lists the
checks behind it. `PNR_UNITS` holds every unit that the block and a ring
instantiate, the MAC with its GMII clocks, the time base with its four
receive clocks and the receive buffer and image memory with the ring's RAM
macros among them, the ring's status unit with its own registers and the
top's reset synchronizers. Every register is in a unit, and only a few gates
between units in `bdc_ring` and `bdc_top` are timed by `make synth` alone
("Synthesis", Layout). Each unit is laid out with the parameters that the
block gives its instances, which are its module's defaults. Each unit port
gives half the cycle to each side, so a path between two units that meets in
both unit layouts meets in the block, apart from the wire between them and
the skew between their clock trees. A unit still in synthesis or layout after
three hours is stopped and fails.
Every Verilator build of `make test` counts line, branch and cover point
coverage, and the coverage step of `make ci` reports it from those runs
("Verification plan", Coverage). `make coverage` runs `make test` and then
that report.
`make help` lists every target, and `tools/README.rst` names the tools that
run each step.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, with one `.f` file list per shipped build |
| `dv/` | unit testbenches, models, the reference model, top-level tests, formal proofs, protocol models and mutants |
| `doc/` | the specification and the unit documents |
| `syn/` | constraints and layout settings |
| `sw/` | the register header |
| `tools/` | everything specific to the installed simulator, synthesis, router and equivalence tools, described in `tools/README.rst` |

# Barito-DC

Barito-DC is the main device of two redundant fieldbus rings, written in
SystemVerilog for ASAP7 with a 480 MHz core clock. Each ring launches cyclic
frames at exact system-time offsets on its primary GMII port, tracks every
frame by tag until it returns on the secondary port, and moves the returned
data into double-buffered process images that application cores read over
AXI. The specification is in `doc/` (start with `doc/index.rst`).

```
             AXI4-Lite            AXI4 sub (images)      AXI4 mgr (DMA)
                 |                        |                    |
             bdc_regs              bdc_image_port           (idle)
        (error log, irq)                  |
                 |              +---------+---------+
   bdc_timebase  |              |                   |
   (time, maps)  |         bdc_ring[0]         bdc_ring[1]
        |        |     sched, frame builder, tx muxes, rx buffers,
        |        |     return processor, tag tracker, image memory
        |        |         |        |           |        |
        +--- time maps --- bdc_mac[0] [1]       bdc_mac[2] [3]
                           |        |           |        |
                          GMII P0  S0          P1       S1

   built and tested alone, not yet connected: bdc_servo, bdc_sync_io
```

## Features in this landing

- Four GMII MACs with preamble, SFD and CRC-32, launch on an exact transmit
  count, SFD timestamps, receive checks, statistics and asynchronous FIFOs
  that flush on either side's reset.
- System time of 64-bit nanoseconds with a 32-bit fraction, stepping exactly
  25/12 ns per core tick with a modulo-12 remainder, a clamped rate
  correction, atomic steps with an epoch, and count-to-time maps for every
  GMII clock domain.
- Per ring: a 64-slot frame table with fast and slow classes and 512 datagram
  descriptors, a pacer that requests each build a lead time ahead and
  launches on the nearest 8 ns transmit slot, the acyclic guard-band gate,
  a frame builder at line rate, 64 KiB receive buffers with a second queue for
  forwarded returns, a return processor with FCS, tag, generation, length,
  structure and WKC checks and the merge rules, a tag tracker with 1,024 tags,
  generations and deadline queues, and cycle completion in order.
- Process images of 16 KiB outputs and 16 KiB inputs per ring in two banks,
  with software commit of outputs, a copy engine with a line interlock, swaps
  that wait for accepted bursts, and an input swap counter.
- AXI4-Lite registers with time access, interrupts, an error log, ring
  settings and status, table windows and port statistics, and the C header
  `sw/bdc_regs.h`.
- The PI servo with median-of-three rejection, step threshold, anti-windup
  and hold, and the sync and latch unit, each with its own testbench.
- A redundancy manager per ring with break detection from link, returns and
  deadlines, break position, closed-ring recovery and the timed healing
  sequence, copies decided at each transmit mux 256 ns before launch, and an
  acyclic arbiter that sends forwarded, DC engine and DMA frames through the
  gates, each with its own testbench. Its connections to the receive side,
  the DC engine and the DMA are still being made.

Servo and sync wiring, the DC engine, the table's
shadow bank and the DMA are not built yet. `doc/known_issues.rst` lists
these and every failing test and unmet target.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Launch error of every cyclic frame at the pins | 3.825 ns at worst over 396 frames | one 8 ns slot | `make test`, `top_launch` |
| Launch error with the acyclic queue full (all eight DMA slots held, both rings) | 3.825 ns at worst over 583 launched frames; 11 frames of the last cycle not launched (see `doc/known_issues.rst`) | one 8 ns slot | `make test`, `top_dma_launch` (four-state simulator, seed 1) |
| Time map error, worst and RMS | 50.2 ps and 24.0 ps | about 0.1 ns | `make test`, `timebase_map` |
| Timestamp error after calibration, worst | 62.6 ps plus the 8 ns quantization | one 8 ns period | `make test`, `timebase_map` |
| Main device against the reference, 2,000 servo updates | 1.03 ns RMS, 3.33 ns worst | 10 ns RMS | `make test`, `servo_real` |
| Time step exactness | 1,000,940 ticks exact against an integer model | exact | `make test`, `timebase_exact` |
| Sync pulses and latch stamps against system time, across a +12,345 ns and a -20,000 ns step | 24 fast and 6 slow pulses each 2 to 3 core periods after its programmed time and within one core period of its width; 48 latch stamps within the resolution of "Interface" | edge within one core period plus the fixed output delay; latch within 4.17 ns | `make test`, `top_dc_pulse` (four-state simulator, seed 1) |
| Block synthesis at the slow corner | 430,218 cells, 2,083 ps met with 6 ps to spare on the layout estimate, layout not run | 480 MHz | `make synth` |

The sync target at top level, the delay target and the break targets need
the DC engine and the redundancy manager and are not measured yet.
`make test TEST=top_break_sweep` measures the break targets over 32 breaks and
prints the worst figure of each on its `break sweep:` line.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every shipped build), the unit and
top-level tests under Verilator and the four-state simulator, the synthesis
lint of every build and the mutants of the units whose tests pass, and ends
with a line `N passed, N failed`. `.ci/run` installs what the flow needs and
runs the same command. A test that is known to fail is listed with its reason
in `dv/known_failures.txt`; it still runs and is reported, but does not fail
`make test`. Outside CI, `make model` runs the protocol models, `make formal`
the proofs, `make synth` and `make synth-units` the synthesis runs.
`make help` lists every target.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, with one `.f` file list per shipped build |
| `dv/` | unit testbenches, models, the reference model, top-level tests, formal proofs, protocol models and mutants |
| `doc/` | the specification and the unit documents |
| `syn/` | constraints and layout settings |
| `sw/` | the register header |
| `tools/` | everything specific to the installed simulator, synthesis, router and equivalence tools, described in `tools/README.rst` |

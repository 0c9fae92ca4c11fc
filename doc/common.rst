Common wrappers
===============

Every RAM, FIFO, clock gate and clock domain crossing of the block sits behind
one of the wrappers in ``rtl/common``. The wrappers take plain ``DEPTH``,
``WIDTH`` or ``data_t`` parameters instead of the configuration struct,
because they serve every unit. All of them are listed in ``rtl/bdc_common.f``.

Memories
--------

``bdc_ram_sp`` has one port that reads or writes in a cycle, and
``bdc_ram_1r1w`` has one read and one write port on one clock. Read data are
registered and valid in the cycle after the read request. Neither has a write
mask. A cycle without a read leaves ``rdata`` unchanged in the flop build, but
a macro gives no such promise, so a user that needs the value later must hold
it. When ``bdc_ram_1r1w`` reads and writes the same address in one cycle, the
read returns the old word.

An array of 4,096 bits or less is built from flops. A larger array is built
from the PDK's macros when ``SYNTHESIS`` is defined, and from flops otherwise.
The wrapper tiles the array from the macro size with the smallest total area,
and the fewest macros among equals. Rows are selected by the upper address
bits and the read row is registered with the read data. A single-port array
uses the ``fakeram7`` macros and a one-read one-write array the
``fakeregfile`` macros, whose write mask is held at all ones. A one-read
one-write array is never made of two single-port macros.

============================  =======================================================
Wrapper                       Macros it may use
============================  =======================================================
``bdc_ram_sp``                ``fakeram7`` 64x21, 64x25, 64x28, 64x256, 128x64,
                              256x32, 256x34, 256x256, 2048x39
``bdc_ram_1r1w``              ``fakeregfile`` 32x46, 64x64, 128x64
============================  =======================================================

Behavioural models of these macros and of the clock gate cell are in
``rtl/common/models`` and listed in ``rtl/common/models/bdc_macro_models.f``.
They were written from the port lists of the macros' LEF and Liberty files.
The single-port model returns an unknown word after a write. Defining
``BDC_RAM_MACRO_MODELS`` builds the macro view in simulation with assertions
still on, which the ``common_ram_macro`` test does.

=========  =========  ======  =====================================================
Signal     Direction  Width   Description
=========  =========  ======  =====================================================
clk        in         1       clock
rst_n      in         1       reset, used only by the assertions
req        in         1       request (``bdc_ram_sp``)
write      in         1       write when set, read otherwise (``bdc_ram_sp``)
addr       in         log2 D  address (``bdc_ram_sp``)
read       in         1       read request (``bdc_ram_1r1w``)
raddr      in         log2 D  read address (``bdc_ram_1r1w``)
write      in         1       write request (``bdc_ram_1r1w``)
waddr      in         log2 D  write address (``bdc_ram_1r1w``)
wdata      in         WIDTH   write data
rdata      out        WIDTH   read data, one cycle after the read
=========  =========  ======  =====================================================

Synchronous FIFO
----------------

``bdc_fifo`` holds ``DEPTH`` words of type ``data_t``, where ``DEPTH`` is a
power of two of at least 2. A word moves on either side when valid and ready
are both high at a rising edge. ``out_valid`` is high whenever a word is
stored, and the output word stays stable while it waits. ``count`` is the
number of words stored. With ``FALL_THROUGH`` set, a word offered to an empty
FIFO is shown at the output in the same cycle and is not counted if it leaves
at once. Without it, a word can leave one cycle after it was written.

``in_ready`` is registered. It is low while ``rst_n`` is low, and rises at the
first rising edge after the release, so the first word is taken at the second
edge. ``flush`` empties the FIFO at the next edge, and in a cycle with
``flush`` high neither side transfers.

Storage of 4,096 bits or less is built from flops. Larger storage uses
``bdc_ram_1r1w`` with a two-entry output buffer that hides the read latency.
A word goes straight to the buffer when the RAM holds nothing older, so the
latency and throughput seen at the ports are the same in both builds.

=========  =========  =============  ===========================================
Signal     Direction  Width          Description
=========  =========  =============  ===========================================
clk        in         1              clock
rst_n      in         1              asynchronous reset, active low
flush      in         1              empty the FIFO
in_valid   in         1              input word offered
in_ready   out        1              input word accepted
in_data    in         ``data_t``     input word
out_valid  out        1              output word offered
out_ready  in         1              output word taken
out_data   out        ``data_t``     output word
count      out        log2(D+1)      words stored
=========  =========  =============  ===========================================

Asynchronous FIFO
-----------------

``bdc_async_fifo`` moves words of type ``data_t`` from the write clock
(``wr_clk``) to the read clock (``rd_clk``). ``DEPTH`` is a power of two of at
least 2, and the storage is built from flops. Each pointer crosses through
``bdc_sync_gray`` as a Gray code, with ``STAGES`` synchronizer flops (2 by
default). ``wr_count`` and ``rd_count`` give the fill level as each side sees
it. A word written at a write edge reaches the read side one write edge and
``STAGES`` read edges later. Space freed by a read reaches the write side one
read edge and ``STAGES`` plus one write edges later, because ``in_ready`` is
registered.

Both sides are flushed when either reset is asserted. The AND of
``wr_rst_n`` and ``rd_rst_n`` drives a reset synchronizer in each clock
domain, so each side sees the other's reset as a synchronized flag. The
assertion takes effect at once on both sides, and each side leaves reset on
its own clock.

* While either reset is low, ``in_ready`` and ``out_valid`` are low and both
  counts are zero. A reset of one side alone therefore also stops the other
  side, and a transfer that was waiting is withdrawn without a handshake.
* Every word stored when a reset is asserted is lost, on both sides.
* Once both resets are high, ``in_ready`` rises after the ``STAGES`` + 1
  rising edge of ``wr_clk`` (the third with the default), so the first word is
  accepted at edge ``STAGES`` + 2. The read side leaves reset after
  ``STAGES`` rising edges of ``rd_clk``, and ``out_valid`` rises when the
  first word written after the reset arrives.

=========  =========  =============  ===========================================
Signal     Direction  Width          Description
=========  =========  =============  ===========================================
wr_clk     in         1              write clock
wr_rst_n   in         1              write side reset, active low
in_valid   in         1              input word offered
in_ready   out        1              input word accepted
in_data    in         ``data_t``     input word
wr_count   out        log2 D + 1     fill level seen by the write side
rd_clk     in         1              read clock
rd_rst_n   in         1              read side reset, active low
out_valid  out        1              output word offered
out_ready  in         1              output word taken
out_data   out        ``data_t``     output word
rd_count   out        log2 D + 1     fill level seen by the read side
=========  =========  =============  ===========================================

Synchronizers and clock gate
----------------------------

``bdc_sync_bit`` passes one level through ``STAGES`` flops (2 by default) and
resets to ``RESET_VALUE``. A library synchronizer cell can replace the chain
inside it. ``bdc_sync_gray`` takes a binary count in the source domain,
registers its Gray code, synchronizes each bit with ``bdc_sync_bit`` and turns
it back into binary in the destination domain. The source count must step by
at most one per source clock, which an assertion checks. ``bdc_reset_sync``
asserts its output at once when ``rst_n`` falls and releases it after
``STAGES`` rising edges (2 by default).

``bdc_clock_gate`` latches ``enable`` or ``test_enable`` while the clock is
low and ANDs the latch with the clock. Under ``SYNTHESIS`` it is the PDK's
integrated clock gate cell, and the synthesis lint keeps it as a black box.

Verification
------------

The testbenches in ``dv/unit/common`` compare every wrapper with a queue or
array model, from random stimulus on fixed seeds, with backpressure, flushes
and resets in mid-traffic. The results are those of ``make test``.

The asynchronous FIFO test runs five FIFOs at once: 125 against 480 MHz in
both directions, near-equal clocks, and two clock ratios drawn from the seed,
one of them with three synchronizer stages. Each side is reset alone and both
together, with every reset edge placed at a random phase between clock edges
and at least 10 ps from any of them, because an edge that meets a clock edge in
one simulation step is a race. About a third of the pulses are shorter than
one period of either clock. The test checks the following.

* From the instant its own reset falls until it rises, a side holds its ready
  or valid output low and its count at zero. Otherwise its outputs change only
  at a rising edge of its own clock, except ``out_data`` while ``out_valid``
  is low.
* From the ``STAGES`` + 2 rising edge of its own clock after the other
  side's reset falls, and for as long as that reset stays low, a side offers
  nothing and accepts nothing.
* Once both resets have been high for 2 x ``STAGES`` + 6 rising edges of each
  clock, a word offered is taken unless ``DEPTH`` words are stored, counting
  those taken in the last read period and ``STAGES`` + 2 write periods, whose
  space may not have crossed yet. A stored word is offered within one write
  period and ``STAGES`` + 2 read periods of being written.
* Every word taken was written, in the order written, once and whole. Each
  word carries its own index, so a torn or repeated word matches none. Only
  the words stored when a reset falls may be lost, and the words that the
  write side takes in the ``STAGES`` + 2 edges after a read side reset
  falls, before it can know of it. Every other word must arrive, also after
  the last reset.
* A word held offered through a reset is taken in the first cycle that
  ``in_ready`` allows, and must arrive. Every FIFO must see this at least
  once.

A reset pulse of either side has no observable of its own at the other side
when it ends before that side's flush, so that it has been seen is checked
only through the words that arrive and the normal operation that follows.

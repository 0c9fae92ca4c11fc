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
least 2, and the storage is built from flops. Each side keeps its pointer in
binary and as a Gray code register. The Gray code crosses through ``STAGES``
``bdc_sync_bit`` flops per bit (2 by default) and one more register after its
conversion to binary. ``wr_count`` and ``rd_count`` give the fill level as
each side sees it. A word written at a write edge reaches the read side
``STAGES`` + 1 read edges later. Space freed by a read reaches the write side
``STAGES`` + 2 write edges later, because ``in_ready`` is registered.
``out_data`` is zero while ``out_valid`` is low.

Every register is reset by the reset of its own side alone. A side learns of
the other side's reset through ``bdc_reset_bridge``, a handshake on
synchronizer wrappers. The reset sets a request flag on its own side, which
stays set until the other side has answered it, so a reset of any length is
seen. A side that sees the request flushes on its own clock: it offers
nothing, its count reads zero and its pointer is set to zero. It answers at
the edge at which it first clears its pointer, and stays in its flush until
the request has fallen and its answer with it. The side that was reset stays
in its flush until it has seen the answer on ``STAGES`` + 5 consecutive edges
of its own clock, and one edge longer. The crossed pointer is registered once
more than the request, so the other side is in its flush before the jump of a
pointer to zero can be sampled, even when either synchronizer resolves one
edge late.

The run of answer samples matters when a side is reset again soon after a
release. The answer to the earlier request can then still be high while the
other side is about to leave its flush. A side that took it as the answer to
the new request would leave its flush while the other side clears its pointer
again. The stale answer of a side that is about to leave falls at most
``STAGES`` - 1 periods of its clock after the new reset falls, because that
side sampled the request low twice before the fall. The run breaks on it, even
with one edge lost to a late synchronizer, as long as ``STAGES`` + 3 periods
of the reset side's clock cover ``STAGES`` - 1 periods of the other clock. The
period of either clock must therefore be at most 5 periods of the other at
``STAGES`` = 2, and at most 3 at ``STAGES`` = 3. Every FIFO of the block meets
this, at a ratio of 3.84 with ``STAGES`` = 2. Beyond the limit a second short
reset can corrupt words.

The table gives the edge counts for ``STAGES`` = 2 and a reset that lasts
longer than the round trip of its request and answer. A shorter reset ends
each flush correspondingly later. Once both resets are high, the FIFO works
normally after at most 4 x ``STAGES`` + 12 rising edges of each clock (20 at
``STAGES`` = 2).

===========================  ======================================================
Event                        Effect on a side
===========================  ======================================================
own reset falls              offers nothing at once, and its count reads zero
other side's reset falls     offers nothing after its second rising edge from the
                             fall, or its third if a synchronizer flop resolves late
own reset rises              leaves its flush after its tenth rising edge, so the
                             first word can pass at the eleventh
other side's reset rises     leaves its flush after the third of its own edges
                             from the one that first samples the request low, and
                             the request falls at the ninth edge of the reset side
===========================  ======================================================

Words stored when either reset falls are lost, apart from those that the
read side takes before it has seen a write reset. Words written before the
write side has seen a read reset (two write edges, or three) are lost too.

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

``bdc_reset_bridge`` carries the reset of a source domain into a destination
domain without clearing any register of the destination. ``src_hold`` is high
from the source reset until the answer of the destination has been seen on
``STAGES`` + 5 consecutive source edges, and one source edge more. The run
keeps a second reset from being taken as answered by the answer to the first,
within the clock ratio that "Asynchronous FIFO" gives. ``dst_down`` rises
``STAGES`` destination edges after the source reset falls, however short the
reset, and falls one destination edge after the destination sees the request
fall. The asynchronous FIFO uses one bridge each way, and the MAC uses it for
the state of each domain as the others see it.

=========  =========  ===========================================================
Signal     Direction  Description
=========  =========  ===========================================================
src_clk    in         source clock
src_rst_n  in         source reset, active low
src_hold   out        source reset not yet answered by the destination
dst_clk    in         destination clock
dst_rst_n  in         destination reset, active low
dst_down   out        source seen in reset, on the destination clock
=========  =========  ===========================================================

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
* Once both resets have been high for 4 x ``STAGES`` + 12 rising edges of each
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

``common_async_fifo_reset`` numbers every word and resets either side or both,
half of the time for 0.3 ns. It checks that each side changes only at its own
rising edge or when its own reset falls, that neither side offers a word or
space once the other reset has lasted four of its edges, that words arrive in
order without repeats and are lost only near a reset, and that an empty FIFO
takes a word 4 x ``STAGES`` + 12 edges of each clock after both resets rose
(20 edges, because it builds every FIFO with two stages). It prints the
largest entry and release counts.

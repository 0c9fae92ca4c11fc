Block top and ring assembly
===========================

``bdc_top`` holds the reset synchronizers (``bdc_resets``), the time base,
the four port MACs, the two rings, the image port and the register block.
``bdc_ring`` joins the units of one ring: the scheduler, the frame builder, a
transmit mux and a receive buffer per port, the tag tracker, the return
processor and the image memory. The ring's own registers, for the error
records, the cycle completion and the ring status below, are in
``bdc_ring_status``. The few gates that join inputs of that unit to its
outputs without a register stay in ``bdc_ring``. Port 2r is the P port and port 2r+1 the S port of ring r. Both run on
the core clock with the core reset, except the MAC front ends, which take the
transmit and receive resets of their own domains.

Units not yet built leave their ports as follows. The DMA manager port keeps
every valid and ready low, ``sync_out`` is low, and the latch inputs and the
servo's rate are not read. Without the redundancy manager each ring stays in
normal mode and launches on P alone, and its redundancy events leave
``bdc_ring`` on ``event_valid`` and ``event_record`` with no reader at the
top. The DC engine and DMA frames that the return processor hands on are
taken and dropped, because no such frame is launched.

Port readiness
--------------

A port is ready to receive once its receive time map is valid and its MAC
reports the receive domain out of reset. That readiness is
``BDC_STATUS.RX_READY`` and also drives the MAC's ``rx_enable``, so a frame
that starts before the port is ready, or is in progress when it becomes
ready, is ignored by the receiver and is neither counted nor logged.
``PORT_ENABLE`` masks the link that the register block and the redundancy
manager see, and reaches the port's receive buffer, which drops what the port
receives after the MAC statistics and the error records.

Launch reports
--------------

The tracker has one report port per reporter: index 0 for the builder and 1
and 2 for the muxes of P and S. Each report goes to the tracker only, and its
error record is made in the cycle the tracker accepts it, so a report held
back by the tracker is logged once and never lost. The mux takes every MAC
report into its own queue, so backpressure from the tracker never reaches the
MAC.

.. list-table::
   :header-rows: 1
   :widths: 22 36 42

   * - Reporter
     - Report
     - Record
   * - builder
     - ``no_tag``
     - ``ERR_TAGS_EXHAUSTED``, P port, tag zero
   * - builder
     - ``late``
     - ``ERR_BUILD_LATE``, P port, tag
   * - mux of P or S
     - ``late``
     - ``ERR_TX_LATE``, port of launch, tag
   * - mux of P or S
     - ``aborted``
     - ``ERR_TX_ABORTED``, port of launch, tag

The builder reports a frame that is not launched once per copy. Only the
first report of a slot and cycle is logged, so the frame logs one record.

Error inputs
------------

Each ring has ten error inputs of the register block, and ring r takes
inputs 10r to 10r + 9 in this order: builder, mux of P, mux of S, receive
buffer of P, receive buffer of S, the three record outputs of the return
processor, the scheduler and the retirements. The last logs ``ERR_LOST`` on
the P port with the tag for every retirement that the tracker marks
``lost`` with a copy expected, because neither the tracker nor the return
processor logs it. The scheduler's input logs ``ERR_NOT_LAUNCHED`` on the P
port for every frame whose launch time had no transmit count, which happens
while the transmit domain is in reset or not ready. Such a frame still takes a
tag and retires as not launched. The inputs for the fall of the effective links follow those of the
rings inside the register block.

Cycle completion
----------------

The tracker signals each completed cycle for one core cycle, with no ready.
The ring queues the completions, 32 deep, which covers every cycle of the
tracker's window. The head is offered to the image memory as its input swap
when the return processor reports ``drained``, and leaves the queue when the
image memory takes it.

The return processor fills one cycle at a time, the oldest that has not
completed. The ring keeps that number. When the image memory takes the swap
of cycle n, the fill cycle becomes n + 1 in the next core cycle. When a
swap point of the scheduler finds the ring quiet (the tracker idle, no
completion queued or offered, and no input swap due), the fill cycle is set
to the cycle of that swap point, which is how the first cycle of every run is
found.

Ring status
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Source
   * - ``running``
     - set by the first build request after ``enable``, cleared with it
   * - ``draining``
     - ``enable`` clear while the ring is not quiet
   * - ``cycle``
     - cycle of the latest build request
   * - ``hops_valid``, ``hops``
     - latest hop count given by the return processor
   * - ``commit_pending``, ``output_bank``, ``input_bank``
     - image memory
   * - ``input_swap``, ``input_cycle``
     - one cycle after each input swap, with the cycle now visible
   * - ``frame_error``
     - with ``input_swap``, when a status word written for that cycle has
       ``LOST``, ``NOT_LAUNCHED``, ``WKC_SHORT`` or ``LENGTH_ERROR``
   * - ``frame_lost``, ``not_launched``
     - per status word written with ``LOST`` or ``NOT_LAUNCHED``
   * - ``copy_dropped``
     - return processor
   * - ``broken``, ``break_event``, ``healed``, table fields
     - zero, as their units are not built

Known limits
------------

- A frame that is not launched for want of a tag is ignored by the tracker,
  so it gets no status word and is not counted in ``RING_NOT_LAUNCHED``. The
  status word of its slot keeps the value of the last cycle that wrote it.
- When a ring is disabled, the scheduler stops before it has passed the last
  slot of the cycle in progress and never closes that cycle, so it never
  completes and its inputs never become visible.
- A transmit reset flushes the MAC's FIFOs with no report for the frames in
  them, while the mux still waits for those reports. The next report is then
  matched to the wrong frame, and the flushed frames are reported lost at
  their deadlines rather than not launched.

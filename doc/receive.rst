Receive path
============

Each ring receives its returns through three units. One ``bdc_rx_buffer`` per
port stores every frame that the MAC delivers and passes on only those that
ended with a good FCS. ``bdc_return_proc`` serves the buffers of both ports
of its ring, checks each copy against its tag and its slot's descriptors,
writes the inputs and WKCs into the input image and writes the frame status
words. The tag tracker holds the tag records that the return processor reads
and updates.

Every unit runs on the core clock ``clk`` with the asynchronous reset
``rst_n``. A valid/ready pair transfers on a cycle with both high, and the
sender holds its valid and payload until the transfer. A port marked "pulse"
is high for one cycle and has no ready.

Receive buffer
--------------

The buffer is one single-port RAM of ``Cfg.rx_buffer_bytes`` (64 KiB, 16,384
words) behind ``bdc_ram_sp``, used as a ring of frames. A frame is written
from its first word, two words after the end of the frame before it. When its
end word arrives with a clean status, the two words in front of it are
written with its length, status and forwarded flag and with its SFD count,
and the frame is then released to its queue. A frame that fails is never
released, and the write pointer returns to its start.

The MAC side is never stalled. ``mac_ready`` is high from the first cycle
after reset, and a word is written in the cycle it arrives. The two header
writes of a frame and every read wait for a cycle without a MAC word, so the
buffer needs two idle cycles between the ends of frames. The line rate leaves
about 75.

Queues
~~~~~~

The main queue holds the stored frames in arrival order. Each frame whose
fieldbus header has F set (bit 14 of bytes 18-19) also has its start address
pushed into the forwarded queue, a FIFO of 1,024 entries. The head of each
queue is read from the two header words of its frame and shown with
``bdc_rx_desc_t``: the word address of the frame's first word, its length in
bytes, its status and its SFD count.

The return processor can serve the forwarded queue while the main head
waits. A frame with F set that reaches the main head is never shown there.
It waits until the forwarded queue has popped it, and is then passed over,
which frees its space. Space is therefore freed in arrival order, by pops of
the main queue and by the passing of served forwarded frames.

The reader pops a head only after it has issued the last read of that frame.
A pop of the main queue frees the frame's space in the next cycle. A pop of
the forwarded queue frees nothing until the main queue passes the frame.

Drops
~~~~~

Each frame that is not stored is reported once, one cycle after its end
word.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Frame
     - Report
   * - any bit of its status set
     - error record with the first failing check in the order of "Interface",
       section Error log, and a ``EVENT_TRUNCATED`` event with the port's
       copy; tag zero
   * - clean, EtherType other than ``ethertype``
     - ``foreign_drop`` pulse, no record
   * - clean, found the buffer full
     - ``ERR_BUFFER_FULL`` with the tag of bytes 14-15 when they arrived, and
       the whole tag word on the ``full`` port for the return processor

A frame finds the buffer full when one of its words, or the two header words
with its first word, does not fit. It is dropped even if space is freed
before its end. The ``full`` port holds four tags. A tag that finds it full
is lost and only the error record remains.

The events of port resets are not filtered here. A truncated frame caused by
a receive reset of the port is reported like any other, and the redundancy
manager discounts it.

Ports
~~~~~

=============================  =====  =============================================
Port                           Dir    Use
=============================  =====  =============================================
``port``                       in     port number, for records and events
``ethertype``                  in     the ring's EtherType
``mac_valid/ready/word``       in     MAC receive words, ``bdc_mac_rx_t``
``main_valid``, ``main_head``  out    head of the main queue, ``bdc_rx_desc_t``
``main_pop``                   in     pop the main head
``forward_valid``,             out    head of the forwarded queue
``forward_head``
``forward_pop``                in     pop the forwarded head
``read_valid/ready/address``   in     word read, word address
``read_data_valid``,           out    read data, one cycle after the transfer
``read_data``
``full_valid/ready/tag``       out    tags of copies dropped on a full buffer
``event_valid``,               out    truncated returns, pulse, ``bdc_event_t``
``event_record``
``error_valid``,               out    error records, pulse, ``bdc_error_t``
``error_record``
``foreign_drop``               out    frame of a foreign EtherType dropped, pulse
=============================  =====  =============================================

Error records leave ``time_ns`` at zero, because the error log stamps the
time.

Reset
~~~~~

A reset empties both queues and the buffer. Every port is low in reset, and
``mac_ready`` and ``read_ready`` rise at the first rising edge after the
release, so the first transfer is taken at the second. Words that arrive
after the release inside a frame that started before it are dropped until the
next start of frame.

Verification
~~~~~~~~~~~~

``bdc_rx_buffer_tb`` (``make test TEST=rx_buffer``) drives frames of 60 to
1,514 bytes into a buffer of 8 KiB, so that it fills and wraps often, with
failing, foreign and forwarded frames mixed in. Two readers with random
backpressure check every byte, length and SFD count of both queues against
the frames sent. A model of the space in use, freed in arrival order, decides
which frames must be stored and which must be dropped, exactly when no reader
runs. Phases cover the forwarded queue served while the main head waits, a
full buffer, and a reset with frames stored and one in progress, followed by
a word and a read in the first cycle that the ports allow. A cycle watchdog
ends a hung run.

Known limits
~~~~~~~~~~~~

- MAC words that arrive back to back for a whole frame block the head
  fetches and the reads of the return processor until the frame ends. The
  testbench runs at up to four times the line rate.

Fieldbus protocol
=================

The fieldbus carries a chain of datagrams inside ordinary Ethernet frames. The
main device originates every frame and receives every frame back. Nodes never
originate a frame. Each node reads and writes its part of the datagrams on the
fly as the frame passes, adds to each datagram's working counter (WKC) and
sends the frame on without storing it. The nodes form a ring that starts and
ends at the main device, and a node that loses the link on one side turns
frames back, so a single cable break still reaches every node from one side or
the other.

Node j (1 to N) has two ports. The main device's primary port (P) is cabled to
port 0 of node 1, port 1 of node j to port 0 of node j+1, and port 1 of node N
to the main device's secondary port (S). Segment j is the cable between node j
and node j+1, with segment 0 next to P and segment N next to S.

All multi-byte fields are little-endian except the EtherType, which is sent in
network byte order as in any Ethernet frame.

Frame
-----

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Bytes
     - Size
     - Content
   * - 0-5
     - 6
     - destination address
   * - 6-11
     - 6
     - source address
   * - 12-13
     - 2
     - EtherType, programmable, most significant byte first
   * - 14-21
     - 8
     - fieldbus header
   * - 22 onward
     - area length
     - datagram area, a chain of datagrams
   * - after the area
     - 0 or more
     - zero padding up to a frame of 60 bytes
   * - last four
     - 4
     - FCS, appended and checked by the MAC

A frame is 60 to 1,514 bytes long without its FCS, so the datagram area holds
at most 1,492 bytes. The main device pads a shorter frame with zero bytes after
the datagram area. Nodes recognise fieldbus frames by the EtherType alone and
ignore both addresses. The main device sends its programmed destination and
source addresses, and nodes change neither. In a frame with F set the last
byte of the source address is the piece field instead (see Pieces). A frame
with any other EtherType, including one with a VLAN tag, is passed on
unchanged along the path that a fieldbus frame would take, and is not
processed.

Fieldbus header
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bytes
     - Bits
     - Field
   * - 14-15
     - [9:0]
     - tag
   * - 14-15
     - [13:10]
     - generation of the tag
   * - 14-15
     - [14]
     - copy, 0 for the P copy and 1 for the S copy
   * - 14-15
     - [15]
     - ring
   * - 16-17
     - [15:0]
     - hop count
   * - 18-19
     - [10:0]
     - datagram area length in bytes
   * - 18-19
     - [13:11]
     - reserved, zero
   * - 18-19
     - [14]
     - F, forwarded
   * - 18-19
     - [15]
     - C, cyclic
   * - 20-21
     - [15:0]
     - cycle number

The tag word (bytes 14-15) belongs to the main device, which uses it to match
a returning frame with its launch record. Nodes do not interpret it.

The main device sends the hop count as zero. Every node that processes the
frame adds one to it. The hop count of a returned frame is therefore the number
of nodes that processed it, and the value a node receives is its position along
the frame's path (the first node to process the frame receives 0).

The area length counts every byte of every datagram, WKCs included, and
excludes the padding.

The main device sets F in a frame that returned from a broken ring having
reached only some of the nodes and that it now sends out of its other port, so
that the nodes beyond the break complete it. Nodes ignore F.

C marks a cyclic frame, whose outputs belong to one fast cycle. The cycle
number is then the low 16 bits of the number of the fast cycle whose outputs
the frame carries. A slow-class frame carries the number of the fast cycle in
which it is launched. A frame with C clear carries zero in the cycle number,
and nodes ignore the field.

Apart from the hop count, nodes never change a byte of the header.

Pieces
~~~~~~

A frame that the main device forwards is sent whole or in pieces. A piece is
a frame of its own that carries a run of whole datagrams of the returned
frame, in their order and exactly as they returned, behind that frame's tag
word, hop count, flags and cycle number. Its datagram area length counts its
own datagrams only. The more-follows flag of every datagram is sent as it
returned, so the last datagram of a piece other than the last keeps the flag
set, and a node stops at the end of the area because the next datagram does
not lie within it.

In a frame with F set, byte 11 (the last byte of the source address) is the
piece field. Nodes neither interpret nor change it, as with every other
address byte.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Bits
     - Field
   * - 11
     - [6:0]
     - index of the piece's first datagram in the frame, 0 for its first
       datagram
   * - 11
     - [7]
     - L, set in the piece that ends with the frame's last datagram

A frame forwarded whole is a single piece with first index 0 and L set. Seven
bits index every datagram of a full area, which holds at most 124 datagrams
of 12 bytes. A frame with F clear carries the programmed source address in
byte 11.

Datagrams
---------

The datagram area is a chain of datagrams with no gaps. A datagram that starts
at byte D of the frame has this layout.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Bytes
     - Size
     - Field
   * - D
     - 1
     - command
   * - D+1
     - 1
     - flags, [7] more follows, [6:0] reserved zero
   * - D+2 to D+5
     - 4
     - address
   * - D+6 to D+7
     - 2
     - output length O, [10:0], with [15:11] reserved zero
   * - D+8 to D+9
     - 2
     - input length I, [10:0], with [15:11] reserved zero
   * - D+10 to D+9+O
     - O
     - output data
   * - D+10+O to D+9+O+I
     - I
     - input data
   * - D+10+O+I to D+11+O+I
     - 2
     - WKC

A datagram therefore takes 12 + O + I bytes, and the next one starts at
D + 12 + O + I. The last datagram of the area has the more-follows flag clear.

Output data travel from the main device to the nodes and input data from the
nodes to the main device. The main device sends every input byte as zero and
every WKC as zero. A read command carries only input data and a write command
only output data. A read-write command carries both, outputs first.

A node processes the datagrams of a frame in order. It stops at the first
datagram that does not lie wholly within the datagram area or that follows a
datagram with the more-follows flag clear, and passes that datagram and every
later byte on unchanged.

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 8 14 30 48

   * - Code
     - Name
     - Addressed node
     - Action and WKC
   * - 0x00
     - NOP
     - none
     - no node acts, the WKC is unchanged
   * - 0x01
     - POS_RD
     - position
     - read, +1
   * - 0x02
     - POS_WR
     - position
     - write, +1
   * - 0x03
     - POS_RW
     - position
     - read +1, write +2
   * - 0x04
     - CFG_RD
     - configured address
     - read, +1
   * - 0x05
     - CFG_WR
     - configured address
     - write, +1
   * - 0x06
     - CFG_RW
     - configured address
     - read +1, write +2
   * - 0x07
     - BC_RD
     - every node
     - read ORed into the data, +1 per node
   * - 0x08
     - BC_WR
     - every node
     - write, +1 per node
   * - 0x09
     - BC_RW
     - every node
     - read ORed into the data +1, write +2, per node
   * - 0x0A
     - LOG_RD
     - mapping windows
     - read, +1 per node with a matching window
   * - 0x0B
     - LOG_WR
     - mapping windows
     - write, +1 per node with a matching window
   * - 0x0C
     - LOG_RW
     - mapping windows
     - read +1, write +2, per node and part
   * - 0x0D
     - REF_TIME
     - time source, then later nodes
     - +1 at the source, +1 at each node that takes the time
   * - 0x0E
     - LATCH
     - every node
     - receive time latched, +1 per node that processes the frame

Every other command code is reserved. A node treats a reserved code as NOP.

For a read-write command the read part and the write part count separately. A
part with zero length does not count, so a node adds 3 to a read-write
datagram when it performs both parts, 2 for the write part alone and 1 for the
read part alone. The WKC is a 16-bit sum that wraps.

Register addressing
~~~~~~~~~~~~~~~~~~~

The position, configured and broadcast commands reach the node registers. The
address word holds the node selector in bits [15:0] and the register offset in
bits [31:16]. The selector is ignored by the broadcast commands.

Position
  The node whose received hop count equals the selector is addressed. Positions
  count along the frame's own path, so they only name the same node in every
  frame while the ring is intact.

Configured address
  The node whose CONFIGURED_ADDRESS register equals the selector is addressed.
  The value 0x0000 is that of a node not yet configured, and 0xFFFF is never
  assigned because REF_TIME gives it a meaning of its own.

Broadcast
  Every node that processes the frame is addressed. A broadcast read ORs the
  node's register bytes into the input data, so the result is the OR over all
  nodes.

A write puts output byte i into register byte offset + i. A read replaces input
byte i with register byte offset + i, except in a broadcast read, which ORs.
Register bytes that are not defined read as zero, writes to them and to
read-only bytes are ignored, and the datagram still counts in the WKC.

Logical addressing
~~~~~~~~~~~~~~~~~~

The address of a logical datagram is a 32-bit logical address A. Its output
bytes cover logical addresses A to A + O - 1 and its input bytes A to A + I - 1,
so in a LOG_RW both parts start at A. Each node has eight mapping windows. A
window maps the logical range from LOGICAL_START over LENGTH bytes onto the
node's register space from PHYSICAL_START.

An output byte whose logical address falls in a window with WRITE set is
written to the mapped register byte. An input byte whose logical address falls
in a window with READ set is replaced with the mapped register byte. A node
counts the write part once if at least one output byte matched and the read
part once if at least one input byte matched, however many windows matched. The
software that sets up the windows keeps the read ranges of different nodes
apart.

Read-write order
~~~~~~~~~~~~~~~~

A node takes in the whole frame before any of its writes take effect. The input
part of a read-write datagram therefore returns the register contents as they
were before the frame arrived, never the bytes written by the same datagram or
by an earlier datagram of the same frame. The writes of a frame take effect
together, after the FCS has been found good, and in the order of the datagrams
where two of them write the same byte.

Reference time
~~~~~~~~~~~~~~

A REF_TIME datagram has O = 8 and I = 0. Its output data hold a 64-bit system
time in nanoseconds, and bits [31:16] of its address are zero.

When bits [15:0] of the address are 0xFFFF, the main device has written into
the data its own system time at the SFD of the frame's launch, and no node
writes.

Otherwise bits [15:0] are the configured address of the time source node. The
source replaces the data with its own system time at its SFD (see Node times)
minus its DELAY register, rounded to the nanosecond, and adds 1 to the WKC. The
value is therefore the source's view of the instant the frame left the main
device.

A node other than the source takes the time when the address is 0xFFFF, or
when the WKC that it receives with the datagram is not zero, which shows that
the source has already written. A node that processes the datagram before the
source receives a zero WKC and does nothing. A node takes the time by comparing
the data plus its DELAY with its own system time at its SFD, and adds 1 to the
WKC. The difference is the node's offset sample, and the node steers its clock
rate to bring it to zero. A node with the HOLD bit set takes no time, adds
nothing to the WKC and keeps its last rate. HOLD does not stop a node from
acting as the source: a held source still writes its time and adds 1 to the
WKC.

A frame may carry more than one REF_TIME datagram, and a node handles each of
them by these rules on its own.

The time source does not take the time, and a frame with a bad FCS gives no
sample.

Latch
~~~~~

A LATCH datagram has O = 0 and I = 0 and is the first and only datagram of its
frame. Every node latches the low 32 bits of its local time at the SFD of a
latch frame into the receive-time register of the port on which the frame
arrived. This happens in both directions, including on the path that passes
frames from port 1 to port 0 without processing, so the node inspects byte 22
of every fieldbus frame on either path. A frame that a node turns back (see
Ports and loop-back) is latched only at the port where it physically arrived.
A latch takes effect only when the frame ends with a good FCS. A node adds 1 to
the WKC when it processes the latch frame, and nothing when it passes it
without processing.

Node processing
---------------

A node has two paths, one from port 0 to port 1 and one from port 1 to port 0,
each with its own processing logic and leading to its own transmitter. A frame
takes the path of the direction in which it travels. It is processed on that
path when its copy bit matches the direction and passed otherwise. A frame
with copy 0 (a P copy, and a P copy that the main device forwards) is
processed while it travels from port 0 to port 1. A frame with copy 1 (an S
copy, and an S copy that the main device forwards) is processed while it
travels from port 1 to port 0. Frames travelling in opposite directions
therefore never compete for a path. In normal mode the main device launches
P copies only, so every node processes each frame on its way from P to S.
Processing means incrementing the hop count, carrying out the datagrams and
sending the frame on with a new FCS. Passing changes no byte. A frame takes
the same time through a node whether it is processed or passed: FORWARD_TIME
from port 0 to port 1 and RETURN_TIME from port 1 to port 0.

A node holds back the writes of a frame until its last byte. If the received
FCS is bad, or the receiver reports an error, the node discards the writes,
latches and reference time sample of the frame and ends the frame that it sends
with the bitwise complement of the correct FCS, so that every later receiver
rejects it. If a frame stops before its end (the link is lost mid-frame), the
node appends at once the complement of the FCS of the bytes sent so far.

The path of each frame through a node is fixed at its SFD. A frame turned back
at a looped port (see Ports and loop-back) finishes on the path of the other
direction. If a frame needs a path or a port's transmitter while another frame
is still using it, the later frame is discarded whole, nothing of it is sent,
and the node counts it in ERROR_COUNTERS. That can only happen to two frames
that enter one path from different ports, a frame that arrives and a frame
that is turned back into the same path. The main device schedules its
launches, its port openings and its own closed ports so that this never
happens.

Output cycle
~~~~~~~~~~~~

A node applies the outputs of a cyclic frame only if they are not older than
the outputs it applied last. The node keeps the cycle number of the last
cyclic frame whose writes it applied, with a valid bit, in OUTPUT_CYCLE. For a
frame with C set and cycle number c, with L the kept number, the node computes
d = (c - L) mod 2^16.

- If the valid bit is clear, or d is below 2^15, the outputs are current. The
  node applies the frame's writes and keeps c.
- If d is 2^15 or more, the outputs are older than those already applied. The
  node skips every write of the frame, but still carries out every read, inserts
  its inputs and adds to each WKC exactly as if it had written.

Frames with C clear are not subject to this rule and do not change
OUTPUT_CYCLE. Several frames of one cycle carry the same number, so all of
them are applied. The comparison is only meaningful while consecutive cyclic
frames at a node are less than 2^15 fast cycles apart, so the main device
clears the valid bit in every node (a broadcast write of OUTPUT_CYCLE) before
it starts or restarts cyclic operation of a ring.

This rule keeps a frame that the main device forwards after a break from
taking a drive back to the setpoints of an earlier cycle. The frame still
completes its inputs and WKCs, so its cycle can complete. Its WKCs then no
longer show whether its outputs were applied, and the main device flags such
a frame itself.

Ports and loop-back
-------------------

Each port has a link state, given by its PHY, and an open state, kept by the
node. A port can carry frames out only while it has link and is open. A port
that cannot is said to be looped, and the node turns back the frames that would
leave through it.

- A frame that cannot leave through port 1 is turned back into the path from
  port 1 to port 0, as if it had arrived on port 1, and leaves through port 0.
- A frame that cannot leave through port 0 is turned back into the path from
  port 0 to port 1, as if it had arrived on port 0, and leaves through port 1.
- A frame that would have to be turned back at both ports is dropped.

A turned-back frame is processed on the one of its two legs through the node
that matches its copy bit, so no node processes a frame twice.

A turned-back frame behaves as if the port's transmitter were cabled to its
own receiver with a cable of zero length. A frame turned back at port 1
therefore leaves port 0 after the node's forward time plus its return time
(FORWARD_TIME plus RETURN_TIME after its SFD arrived on port 0), and one
turned back at port 0 leaves port 1 after its return time plus its forward
time.

With a break in segment k (0 to N), a frame launched on P is processed by
nodes 1 to k, turned back by node k, passes nodes k to 1 unprocessed and
returns to P with hop count k. A frame launched on S is processed by nodes N
down to k+1, turned back by node k+1, passes nodes k+1 to N unprocessed and
returns to S with hop count N - k. Every node is processed by exactly one of
the two copies. A P copy that the main device forwards out of S after a break
passes nodes N down to k+1, is turned back by node k+1 and is processed by
nodes k+1 to N on its way back to S.
For example, with N = 5 and a break in segment 2, the P copy returns with hop
count 2 and the S copy with hop count 3.

Closed ports and timed opening
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset a port that has link is open. A port closes when it loses link.
A port that gains link stays closed until the main device opens it, so that a
repaired cable does not join the two halves of a broken ring at an instant the
main device did not choose.

A closed port with link still accepts the frames that it receives. A frame
arriving on a closed port 0 travels on to port 1, and one arriving on a
closed port 1 travels on to port 0, each processed or passed by its copy bit.
Only the sending side of a closed port is looped.

The main device opens a port with a timed opening. It writes OPENING_TIME, in
the node's own system time, and then sets the port's ARM bit in PORT_CONTROL.
An armed port opens for every frame whose SFD reaches the node at or after the
opening time, and the frames that arrived before keep the path they had. Once
the port is open the ARM bit clears. An opening time that has already passed
opens the port at the next frame. Arming a port that has no link, or losing the
link while armed, clears the ARM bit and leaves the port closed.

A node that has received no frame on either port for 2^21 ns (about 2.1 ms,
twice the longest fast cycle) is isolated. An isolated node opens at once a
port that gains link, without waiting for the main device. No frame passes an
isolated node, so no frame can straddle the join. This is what lets a ring
with two breaks heal: the nodes between the breaks are reached by neither copy
and could never be opened by a write. When the first of the two cables is
repaired, the isolated node on its far side opens its port at once, and the
main device opens the near node's port, which only lengthens the line from its
own port. The isolation timer restarts with the next frame received.

Distributed clocks
------------------

Node times
~~~~~~~~~~

Each node has a 64-bit local time in nanoseconds, driven by its own
oscillator at a rate that the node steers from the reference time samples. Its
system time is its local time plus OFFSET. The SFD of a frame at a port is the
instant at which the first byte after the SFD crosses the port's media
interface, and every time in this protocol (latches, forward and return times,
delays and the reference time) refers to that instant. A node's SFD for a
datagram is the SFD at the port where the frame's processing leg begins
(port 0 for a P copy, port 1 for an S copy), or, for a frame turned back into
its processing leg, the instant it would have arrived at that port.

DELAY is the propagation time from the SFD of the frame's launch at the main
device to the node's SFD, along the path of the copy that the node processes.
It changes when a break changes that path, and the main device rewrites it.
While HOLD is set the node takes no reference time and runs at its last rate.

Delay measurement
~~~~~~~~~~~~~~~~~

A latch round is two latch frames. The first is launched on P and passes every
node from port 0 to port 1. When it has arrived at S, the second is launched on
S and passes every node from port 1 to port 0. Each node latches the first at
port 0 and the second at port 1 in its own local time.

For node j let L_j = RECEIVE_TIME_1 - RECEIVE_TIME_0, modulo 2^32, f_j its
FORWARD_TIME and r_j its RETURN_TIME. The main device takes the place of node
0 and node N+1 with its own timestamps.

- L_0 is the arrival of the second frame at P minus the launch of the first
  from P, and f_0 is zero.
- L_(N+1) is the launch of the second frame from S minus the arrival of the
  first at S, and r_(N+1) is zero.

With symmetric cables, segment j has the delay

   d_j = (L_j - L_(j+1) - f_j - r_(j+1)) / 2

for j from 0 to N. The difference L_j - L_(j+1) is the time the second frame
took from node j+1 back to node j plus the time the first took from node j to
node j+1, which is f_j + d_j + r_(j+1) + d_j. The formula is exact when the
node clocks run at the main device's rate, and the main device corrects the
node rates before it applies it.

Worked example
~~~~~~~~~~~~~~

Three nodes have forward times of 600, 640 and 600 ns and return times of 280,
300 and 280 ns. The segment delays, which the measurement has to find, are
500, 120, 1,000 and 300 ns for segments 0 to 3. The first frame leaves P at
time 0 and the second leaves S at 10,000 ns.

.. list-table::
   :header-rows: 1
   :widths: 10 24 24 20

   * - j
     - first frame at port 0
     - second frame at port 1
     - L_j
   * - 0
     - 0 (launch from P)
     - 12,780 (arrival at P)
     - 12,780
   * - 1
     - 500
     - 12,000
     - 11,500
   * - 2
     - 1,220
     - 11,580
     - 10,360
   * - 3
     - 2,860
     - 10,300
     - 7,440
   * - 4
     - 3,760 (arrival at S)
     - 10,000 (launch from S)
     - 6,240

Segment 1 then has the delay (11,500 - 10,360 - 600 - 300) / 2 = 120 ns, and
segment 3 (7,440 - 6,240 - 600 - 0) / 2 = 300 ns. The node clocks have
arbitrary origins, so a latch can wrap. If node 2's local time reads
4,294,966,000 when the first frame arrives, its RECEIVE_TIME_0 holds that
value and its RECEIVE_TIME_1 holds 4,294,976,360 - 2^32 = 9,064. L_2 is then
(9,064 - 4,294,966,000) modulo 2^32 = 10,360, as in the table.

Node registers
--------------

The register space of a node is byte addressed by the 16-bit offset of the
register addressing commands. Registers are little-endian. Bytes written by
one datagram take effect together, so a 64-bit register is never seen half
written. A read of SYSTEM_TIME returns the node's system time at its SFD for
that frame. Reset values marked "design" are fixed when the node is built.

.. list-table::
   :header-rows: 1
   :widths: 9 7 7 18 47 12

   * - Offset
     - Width
     - Access
     - Name
     - Meaning
     - Reset
   * - 0x0000
     - 16
     - RO
     - NODE_TYPE
     - kind of node
     - design
   * - 0x0002
     - 16
     - RW
     - CONFIGURED_ADDRESS
     - address for CFG and REF_TIME datagrams, 0x0000 for none
     - 0x0000
   * - 0x0004
     - 16
     - RO
     - ETHERTYPE
     - EtherType of the frames the node processes
     - design
   * - 0x0008
     - 16
     - RO
     - PORT_STATUS
     - [0] LINK_0, [1] OPEN_0, [2] LOOPED_0, [3] ARMED_0, and the same for
       port 1 in [4] to [7]; LOOPED_p is set when port p has no link or is
       closed
     - link as given, open where link
   * - 0x000A
     - 16
     - RW
     - PORT_CONTROL
     - [0] ARM_0, [1] ARM_1, open the port at OPENING_TIME; cleared by the
       node when the port opens or the arming fails
     - 0x0000
   * - 0x000C
     - 32
     - RO
     - ERROR_COUNTERS
     - [7:0] frames received with a bad FCS or receive error, [15:8] frames
       cut short, [23:16] frames discarded because their path was busy; each
       saturates at 255
     - 0
   * - 0x0010
     - 64
     - RW
     - OPENING_TIME
     - system time at which an armed port opens, ns
     - 0
   * - 0x0018
     - 32
     - RW
     - OUTPUT_CYCLE
     - [15:0] cycle number of the last outputs applied, [16] VALID
     - 0
   * - 0x0020
     - 32
     - RO
     - RECEIVE_TIME_0
     - local time of the SFD of the last latch frame at port 0, ns modulo
       2^32
     - 0
   * - 0x0024
     - 32
     - RO
     - RECEIVE_TIME_1
     - the same at port 1
     - 0
   * - 0x0028
     - 32
     - RO
     - FORWARD_TIME
     - SFD in at port 0 to SFD out at port 1, 2^-8 ns
     - design
   * - 0x002C
     - 32
     - RO
     - RETURN_TIME
     - SFD in at port 1 to SFD out at port 0, 2^-8 ns
     - design
   * - 0x0030
     - 64
     - RO
     - SYSTEM_TIME
     - system time at the node's SFD of the frame that reads it, ns
     - none
   * - 0x0038
     - 64
     - RW
     - OFFSET
     - system time minus local time, ns
     - 0
   * - 0x0040
     - 32
     - RW
     - DELAY
     - path delay from the main device's launch to the node's SFD, 2^-8 ns
     - 0
   * - 0x0044
     - 16
     - RW
     - DC_CONTROL
     - [0] HOLD, take no reference time and keep the last rate
     - 0x0000
   * - 0x0080
     - 8 x 128
     - RW
     - MAPPING_WINDOW
     - eight mapping windows of 16 bytes, window w at 0x0080 + 16w
     - 0
   * - 0x1000
     - 4 KiB
     - RW
     - PROCESS_DATA
     - process data memory, the usual target of the mapping windows
     - none

Offsets not listed are reserved. Like every write, a write to OFFSET takes
effect when its frame ends with a good FCS, and the node's system time then
steps by the change.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Window byte
     - Width
     - Field
   * - 0
     - 32
     - LOGICAL_START, first logical address of the window
   * - 4
     - 16
     - LENGTH in bytes, 0 disables the window
   * - 6
     - 16
     - PHYSICAL_START, register offset onto which LOGICAL_START maps
   * - 8
     - 8
     - [0] READ, [1] WRITE, [7:2] reserved
   * - 9
     - 56
     - reserved

What a node keeps in PROCESS_DATA is its own application's business. A drive
takes its setpoints from the bytes it is written and refreshes the bytes it is
read with its measured values.

Bebhionn-CF Interface Specification
===================================

Overview
--------

Bebhionn-CF is the fabric adapter of a 64-node cell-switched chassis. It takes classified packets from the
line card's packet processor on a 1,024-bit AXI4-Stream port, holds them in 8,192 virtual output queues
(VOQs) until the destination node grants credit, and sends them as cells of up to 256 bytes sprayed over 12
fabric links. Cells arriving from up to 64 sources are put back in order per source, reassembled into
packets and sent on a 1,024-bit egress stream that serves 16 ports. Everything except the APB slave runs on
one 450 MHz core clock.

The receiving side decides who may send. Every source VOQ tells its destination how much of its backlog is
not yet covered by credit, and the destination's credit scheduler grants cells only against free space in
its own cell store. Statuses, grants and returns travel as 32-bit messages in control cells. Control cells
share the links with data cells but overtake them at every link queue.

A packet takes this path through the units:

1. bcf_ing_seg checks the packet at its first beat, asks bcf_ing_buf for admission and writes the beats into
   the 4 MiB ingress buffer, where bcf_ing_buf keeps one linked list per queue.
2. bcf_voq_ctl tracks the backlog and credit balance of each VOQ and reports status changes to the
   destination.
3. bcf_ing_sched picks VOQs that hold credit, packs their packets into cells, stamps the sequence number
   toward the destination and replicates multicast packets.
4. bcf_spray picks a link for each cell and adds the CRC. Each of the 12 bcf_link instances frames cells
   and link-control words on its link.
5. bcf_ctl gathers outgoing messages into control cells and parses the control cells it receives.
6. At the destination, bcf_egr_reord stores data cells and releases them in sequence order per source.
   bcf_egr_reasm rebuilds the packets and transmits them, and bcf_egr_credit issues the grants.
7. bcf_regs holds the registers, the mode sequencer, the interrupt and the table access.

Clocks and resets
-----------------

======  =============  ==========================================================================
Clock   Frequency      Contents
======  =============  ==========================================================================
clk     450 MHz        Every datapath, every configuration register, counters, tables and ``irq``
pclk    up to 200 MHz  The APB slave, the ID and BRIDGE registers and the APB side of the crossing
======  =============  ==========================================================================

The two clocks are asynchronous. The block is timed with ``pclk`` at 200 MHz, and any slower ``pclk``
works. Both resets are active low. They assert asynchronously and are released through a reset
synchronizer inside the block.

A core reset (``rst_n`` low) on its own returns all core state to its reset values, the configuration
registers, counters, tables and peer incarnations included. From the moment ``rst_n`` falls until NODE_CFG
is written again, ``s_axis_tready``, ``m_axis_tvalid``, ``tx_valid`` and ``irq`` are low and the link
receivers ignore their inputs. Interrupt causes are still recorded in that time. The APB side keeps working.
An access to a core register answers with PSLVERR and read data 0 while BRIDGE.CORE_READY is 0, and an
access that is waiting for the core when ``rst_n`` falls ends the same way. An access that the core has
already answered can still complete normally, because its answer is on its way back. CORE_READY falls
within 4 ``pclk`` cycles of ``rst_n`` falling and rises within 4 ``pclk`` plus 4 ``clk`` cycles of
``rst_n`` rising, so an access in the first ``pclk`` cycle after the release still gets PSLVERR. The
first access once CORE_READY is 1 completes normally.

Streams and links are cut by a core reset. An ingress packet in progress is lost, and the next beat after
the reset is taken as the first beat of a packet. An egress packet in progress stops without TLAST, so the
downstream logic must treat a core reset as a reset of the egress stream. A cell in progress on a TX link
stops, and the peer sees a cut-short cell.

An APB reset (``presetn`` low) on its own returns the APB slave and its side of the crossing to idle.
PREADY, PRDATA and PSLVERR are low from the moment ``presetn`` falls, so no transfer is accepted while it
is low, and the slave state follows two
``pclk`` edges later. Until then a core access in its setup phase can still be handed to the core. The
core keeps running with the configuration it has and traffic is not disturbed. A core access that was in
flight when ``presetn`` fell still completes in the core (a write takes effect) and its answer is
dropped. The first access after ``presetn`` rises completes normally. It can see PREADY held low for up
to 16 ``clk`` plus 8 ``pclk`` cycles longer than usual while the dropped access finishes, because its
request and acknowledge must both fall across the crossing first.

After ``rst_n`` rises the block clears its tables and free lists. STATUS.INIT_DONE rises within 16,384
``clk`` cycles. The block then waits for software to write NODE_CFG (node number and incarnation). Until
that write, TREADY stays low, the links send nothing and received words are ignored. Every other register
has a reset value that lets the adapter run, so a single write of NODE_CFG is enough to start it.

Ports
-----

Every port of the core domain is synchronous to the rising edge of ``clk``, and the APB ports to ``pclk``.
Outputs of the core domain are low during a core reset, and ``pready``, ``pslverr`` and ``prdata`` are low
during an APB reset.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Core clock and active-low asynchronous core reset
   * - ``pclk``, ``presetn``
     - in
     - 1, 1
     - APB clock and active-low asynchronous APB reset
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tlast``
     - in, out, in
     - 1 each
     - Ingress AXI4-Stream handshake and last beat
   * - ``s_axis_tdata``
     - in
     - 1,024
     - Ingress data, byte k in bits [8k+7:8k]
   * - ``s_axis_tkeep``
     - in
     - 128
     - Byte enables
   * - ``s_axis_tuser``
     - in
     - 28
     - ``bcf_in_user_t``, valid on the first beat of a packet
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - out, in, out
     - 1 each
     - Egress AXI4-Stream handshake and last beat
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - 1,024, 128
     - Egress data and byte enables
   * - ``m_axis_tdest``
     - out
     - 4
     - Egress port
   * - ``m_axis_tuser``
     - out
     - 10
     - ``bcf_out_user_t``: class, source node, multicast flag
   * - ``tx_valid``, ``tx_start``
     - out
     - [11:0]
     - Per link, a word is sent and it is the first word of a cell or link-control word
   * - ``tx_data``
     - out
     - [11:0][127:0]
     - Per link TX word, zero while ``tx_valid`` is low
   * - ``rx_valid``, ``rx_start``, ``rx_pcs_ok``
     - in
     - [11:0]
     - Per link RX word valid, first word, PCS aligned
   * - ``rx_data``
     - in
     - [11:0][127:0]
     - Per link RX word
   * - ``paddr``
     - in
     - 16
     - Byte address of a 32-bit register
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 write and read data
   * - ``pstrb``, ``pprot``
     - in
     - 4, 3
     - Write byte strobes, protection (ignored)
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 ready and error
   * - ``irq``
     - out
     - 1
     - Level interrupt, synchronous to ``clk``

Ingress stream
~~~~~~~~~~~~~~

A beat moves when TVALID and TREADY are both high. The first byte of a packet is byte 0 of its first beat,
and the bytes follow in order. TKEEP is all ones on every beat but the last. On the last beat it is
contiguous from bit 0 and not zero, so the number of bytes is the count of ones. A packet that breaks
either rule is dropped and counted. Packets must be 64 to 9,216 bytes long. TUSER is taken from the first
beat only and ignored on the others.

TREADY is high whenever STATUS.INIT_DONE, STATUS.CONFIGURED and CTRL.ENABLE are all set. The adapter never
uses TREADY to push back on traffic. A packet it cannot take is still accepted beat by beat and dropped,
and the drop is counted. When software clears ENABLE, TREADY falls after the last beat of the packet in
progress.

==========  ========  ===================================================================
Bits        Field     Meaning
==========  ========  ===================================================================
[5:0]       node      Destination node (unicast)
[9:6]       port      Egress port at the destination
[12:10]     tc        Traffic class
[14:13]     dp        Drop precedence, 0 is kept longest
[15]        mcast     Multicast packet
[27:16]     group     Multicast group, used when mcast is 1
==========  ========  ===================================================================

Egress stream
~~~~~~~~~~~~~

Packets leave whole and never interleave. TDEST and TUSER hold their values for every beat of a packet.
TKEEP follows the ingress rules. TVALID can drop between two beats of a packet, though this is rare.
TREADY low stalls the whole stream, every port included.

==========  ========  ===================================================================
Bits        Field     Meaning
==========  ========  ===================================================================
[2:0]       tc        Traffic class of the packet
[8:3]       src       Source node
[9]         mcast     The packet is a multicast copy
==========  ========  ===================================================================

Link ports
~~~~~~~~~~

Each link carries one 128-bit word per cycle in each direction, with no backpressure from the PCS. A cell
is sent as its words on consecutive cycles with ``tx_valid`` high and ``tx_start`` high on the first word
only. A link-control word is a single word with ``tx_start`` high. Between cells ``tx_valid`` can be low.

On receive, a word counts only when ``rx_valid`` and ``rx_pcs_ok`` are both high. ``rx_start`` marks the
first word of a cell or link-control word and is ignored when ``rx_valid`` is low. The receiver expects the
words of a cell on consecutive cycles, and the framing rules are given under Links.

APB
~~~

The slave follows APB4. Registers are 32 bits wide at word-aligned byte addresses, and ``paddr[1:0]`` is
ignored. PSTRB selects the bytes a write changes, which applies to write-one fields too. PPROT is ignored.
An access to an address not in the register map answers PSLVERR with read data 0. A write to a read-only
register is ignored and answers without error. Registers of the APB domain answer without wait states,
except for the first access after ``presetn`` rises (see Clocks and resets).
Registers of the core domain go through the crossing and take a few cycles of each clock with PREADY low.

Formats
-------

Every format below is a packed structure of ``bcf_pkg``, and the bit positions are those of the package.
Bit 0 is the least significant bit. Byte k of a 128-bit word is bits [8k+7:8k]. A cell on the 2,048-bit
path keeps word w in bits [128w+127:128w], so cell byte 16w+k is byte k of word w. Word 0 goes on the link
first. The 32-bit values placed in a payload (segment headers and control messages) are stored with their
least significant byte first.

Cell header
~~~~~~~~~~~

Word 0 of every cell is the header (``bcf_cell_hdr_t``).

=========  ===========  =====  ==========================================================================
Bits       Field        Width  Meaning
=========  ===========  =====  ==========================================================================
[1:0]      kind         2      0 data cell, 1 control cell (2 marks a link-control word, 3 is invalid)
[2]        mcast        1      Multicast copy (data cells)
[3]        rsvd0        1      Zero
[9:4]      src          6      Sending node
[15:10]    dst          6      Destination node
[17:16]    src_inc      2      Sender's own incarnation
[19:18]    dst_inc      2      Incarnation the sender holds for the destination
[31:20]    seq          12     Sequence number from src to dst (data cells)
[35:32]    port         4      Egress port at the destination (data cells)
[38:36]    tc           3      Traffic class (data cells)
[39]       rsvd1        1      Zero
[47:40]    vcount       8      Cell count of the VOQ or multicast stream (data cells)
[55:48]    first_seg    8      Payload offset of the first segment header that starts here, 0xFF if none
                               (data cells)
[63:56]    len          8      Payload length in bytes
[64]       announce     1      The sender has not yet taken an answer from the destination since its core
                               reset (control cells)
[65]       answer       1      The last control cell the sender accepted from the destination had announce
                               set (control cells)
[95:66]    rsvd2        30     Zero
[127:96]   crc          32     CRC-32 of the cell, bytes 12 to 15
=========  ===========  =====  ==========================================================================

Fields a control cell does not use (seq, port, tc, vcount, first_seg) are sent as zero and ignored, and so
are announce and answer in a data cell.
Reserved fields and the bytes past ``len`` in the last word are sent as zero and ignored on receive,
although the CRC covers them.

Cell length and CRC
~~~~~~~~~~~~~~~~~~~

Payload byte i of a cell is cell byte 16 + i. A cell has one header word and ceil(len/16) payload words,
which makes 2 to 16 words. The payload is counted in dwords of 4 bytes, so ``len`` is a multiple of 4 from 4
to 240 in both kinds of cell. A control cell carries 1 to 60 messages.

The CRC is zlib's ``crc32()`` computed over all 16 x words bytes of the cell in byte order, with bytes 12 to
15 taken as zero. The 32-bit result is stored in the crc field, so byte 12 holds its bits [7:0]. For
example, a control cell from node 3 (incarnation 1) to node 9 (believed incarnation 2) that carries one
grant of 8 cells for port 5, class 2 is two words long. Its 32 bytes are::

   31 24 09 00 00 00 00 04 00 00 00 00 53 5c 89 2f
   00 00 4e 15 00 00 00 00 00 00 00 00 00 00 00 00

and its CRC is 0x2f895c53.

Data cell payload
~~~~~~~~~~~~~~~~~

The payload of a data cell is a slice of one VOQ's byte stream. In that stream each packet is preceded by a
4-byte segment header (``bcf_seg_hdr_t``).

=========  ======  =====  ======================================================================
Bits       Field   Width  Meaning
=========  ======  =====  ======================================================================
[13:0]     len     14     Packet length in bytes, 64 to 9,216
[15:14]    dp      2      Drop precedence of the packet
[23:16]    rsvd    8      Zero
[31:24]    mark    8      0xB5
=========  ======  =====  ======================================================================

The segment header of a 1,500-byte packet with drop precedence 1 is thus the bytes ``dc 45 00 b5``. The
packer follows these rules:

* Each packet is padded with zero bytes to a multiple of 4 in the stream, so a packet of L bytes takes
  4 + 4 x ceil(L/4) bytes. A 9,216-byte packet takes 9,220 bytes.
* Packets run across cell boundaries freely. Segment headers start at multiples of 4, and a cell holds 60
  dwords, so a segment header never crosses a cell boundary.
* A cell ends either where a packet and its padding end or in the middle of a packet. After the padding of
  a packet that ends inside a cell, the next bytes are a segment header.
* ``first_seg`` is the payload offset of the first segment header that starts in the cell (a multiple of 4
  below len), or 0xFF when none starts there.
* ``vcount`` is the count of data cells sent from the VOQ so far, modulo 256. The first cell after reset
  carries 0 and each later cell one more. The receiver finds lost cells by gaps in it.
* ``seq`` is 12 bits per pair of source and destination node, shared by unicast and multicast cells. It
  starts at 0 after reset or a restart of the destination and wraps from 4,095 to 0.
* A job takes up to 16 cells of a VOQ's balance, one for every cell it sends. It ends at the boundary of a
  128-byte ingress buffer row or of a packet, so its last cell can be short.

For example, take a VOQ that holds packet A of 100 bytes and packet B of 300 bytes and gets a 2-cell job.
Neither needs padding, and the stream is 408 bytes. Cell 0 has len 240 and first_seg 0, with A's header at
offset 0, A at 4 to 103, B's header at 104 and the first 132 bytes of B. Cell 1 has len 168, first_seg 0xFF
and the vcount of cell 0 plus one.

A multicast copy carries exactly one packet. Its first cell has first_seg 0, and the copy ends with the
packet, so no other packet shares its cells.

Control cells and messages
~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload of a control cell is a list of 32-bit messages, all for its destination node, with message m at
payload bytes 4m to 4m+3. Bit 31 tells a vector message from the others. A message of all zeros is a filler,
which is neither handed on nor counted as malformed. Any other message with kind 0 is malformed, and so are
kinds 4 to 7 and a status value of 3. A return of 0 cells is a repeat (see Returns, write-off and late
cells).

Grant (``bcf_msg_grant_t``), sent by an egress to a source for the source's VOQ {egress node, port, tc}:

=========  =========  =====  ====================================================================
Bits       Field      Width  Meaning
=========  =========  =====  ====================================================================
[31]       vector     1      0
[30:28]    kind       3      1 (grant)
[27:24]    port       4      Egress port
[23:21]    tc         3      Class
[20:17]    cells_m1   4      Cells granted minus one (1 to 16 cells)
[16:0]     rsvd       17     Zero
=========  =========  =====  ====================================================================

Return (``bcf_msg_return_t``), sent by a source to an egress for the flow {source node, port, tc}:

=========  =========  =====  ====================================================================
Bits       Field      Width  Meaning
=========  =========  =====  ====================================================================
[31]       vector     1      0
[30:28]    kind       3      2 (return)
[27:24]    port       4      Egress port
[23:21]    tc         3      Class
[20:12]    cells      9      Cells of credit given back, 1 to 511, or 0 in a repeat
[11:2]     total      10     Cells the VOQ has returned so far, this return included, modulo 1,024
[1:0]      rsvd       2      Zero
=========  =========  =====  ====================================================================

Status (``bcf_msg_status_t``), sent by a source to an egress for one VOQ:

=========  =========  =====  ====================================================================
Bits       Field      Width  Meaning
=========  =========  =====  ====================================================================
[31]       vector     1      0
[30:28]    kind       3      3 (status)
[27:24]    port       4      Egress port
[23:21]    tc         3      Class
[20:19]    status     2      0 off, 1 slow, 2 normal
[18:9]     received   10     Grant cells received by the VOQ, modulo 1,024
[8:0]      backlog    9      Uncovered backlog in cells, saturating at 511
=========  =========  =====  ====================================================================

Status vector (``bcf_msg_vector_t``), one of 64 messages that report all 128 VOQs {port, class} of the
sender toward the destination. The local VOQ number is port x 8 + class. Message ``index`` carries local
VOQs 2 x index (even entry) and 2 x index + 1 (odd entry).

=========  =================  =====  =============================================================
Bits       Field              Width  Meaning
=========  =================  =====  =============================================================
[31]       vector             1      1
[30:25]    index              6      Pair of local VOQs, 0 to 63
[24:23]    odd.status         2      Status of local VOQ 2 x index + 1
[22:13]    odd.received       10     Received count of that VOQ
[12:11]    even.status        2      Status of local VOQ 2 x index
[10:1]     even.received      10     Received count of that VOQ
[0]        rsvd               1      Zero
=========  =================  =====  =============================================================

Link-control word
~~~~~~~~~~~~~~~~~

A link-control word (``bcf_lcw_t``) is one word with ``start`` set. It carries its own CRC, which is zlib's
``crc32()`` of bytes 0 to 11 stored in bytes 12 to 15.

=========  ============  =====  ===========================================================================
Bits       Field         Width  Meaning
=========  ============  =====  ===========================================================================
[1:0]      kind          2      2
[2]        sender        1      0 adapter, 1 fabric element
[3]        rsvd0         1      Zero
[9:4]      node          6      Sender's node number (an adapter)
[10]       xoff_data     1      The receiver must stop starting data cells on this link
[11]       xoff_ctl      1      The receiver must stop starting control cells on this link
[12]       reach_valid   1      ``reach`` is meaningful (sent by fabric elements)
[15:13]    rsvd1         3      Zero
[23:16]    keepalive     8      Count of link-control words sent on the link, modulo 256
[87:24]    reach         64     Nodes reachable through this link, bit n for node n
[95:88]    rsvd2         8      Zero
[127:96]   crc           32     CRC-32 of bytes 0 to 11
=========  ============  =====  ===========================================================================

The adapter sends sender 0, its own node, reach_valid 0 and reach 0. The keepalive count is not checked on
receive. As an example, the word that node 9 sends with xoff_data set and keepalive count 0x2a reads
``92 04 2a 00 00 00 00 00 00 00 00 00 77 3a 97 13``.

Queues, flows and contexts
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Object
     - Number
     - Notes
   * - VOQ
     - node x 128 + port x 8 + class (0 to 8,191)
     - Unicast queue at the source, {node, port, class}
   * - Multicast queue
     - 8,192 + class
     - One per class at the source
   * - Local VOQ
     - port x 8 + class (0 to 127)
     - Position of a VOQ in a status vector toward its node
   * - Flow
     - source x 128 + port x 8 + class (0 to 8,191)
     - Unicast credit and reassembly state at the egress
   * - Multicast context
     - source x 8 + class (0 to 511)
     - Reassembly state for multicast at the egress
   * - Multicast stream
     - destination x 8 + class
     - vcount of multicast copies at the source

The reduced layout build keeps 512 VOQs and 512 flows, which are nodes 0 to 3 as destination and as source.
Packets to other nodes are dropped as bad destination, and cells from other sources as out of range. A
multicast copy to a node of 4 or more is dropped and counted in ING:0302.

Ingress
-------

bcf_ing_seg accepts one beat every cycle. At the first beat it checks the packet and, for a packet that
passes, asks for admission. A dropped packet is still taken beat by beat up to TLAST and does not leave the
adapter. It is counted once, under the reason found first, and reasons found on the same beat are taken in
this order:

=====  ======================  ==================================================================================
Order  Reason                  Condition
=====  ======================  ==================================================================================
1      bad destination         unicast: node x 128 is not below the build's VOQ count, or port not below its
                               port count. Multicast: the group is not below the group count
2      bad class               tc is 4 or more while MODE.classes8 is 0
3      unready destination     unicast and ``ready_vec[node]`` is 0 at the first beat
4      closed                  the queue is closed by a mode change in progress
5      bad keep                TKEEP breaks the rules on any beat
6      bad length              the packet is shorter than 64 or longer than 9,216 bytes
7      admission refused       the buffer refuses the packet at its first beat
8      buffer cut              the free buffers run out in the middle of the packet
=====  ======================  ==================================================================================

Admission is decided at the first beat. Reasons 5 and 6 can also be found on a later beat of an admitted
packet, and reason 8 only there. The beats already written are then freed. Only the reduced build has
destinations that fail reason 1. A packet longer than
9,216 bytes is cut at the beat that passes the limit.

A packet is admitted into its queue if the queue is not over VOQ_CAP, is not owed by a mode-change flush (see
Close, drain and flush at the ingress) and either its class holds fewer buffers than GUARANTEED[tc] or the
shared pool holds fewer than SHARED_THRESHOLD[tc][dp]. The buffer has 32,768
buffers of 128 bytes, and each beat of a packet takes one. A class's buffers count against its guaranteed
number first and against the shared pool beyond it. Buffers are charged as beats are written, so the pool
can overshoot a threshold by the packets in flight, and the thresholds must leave room for that.

Multicast
~~~~~~~~~

A multicast packet is stored once, in the multicast queue of its class. For each node set in the group's node
mask (table GROUPS), in ascending node order, a copy is read from the buffer and sent as cells to that node
with that node's sequence numbers and the vcount of its multicast stream. The mask is read once per packet, so
every copy of a packet follows one mask. A node takes copies while its ready bit is 1 and the source knows its
incarnation, that is, once a control cell from it has been accepted. A copy to any other node is dropped and
counted, and a packet whose mask is empty is freed and counted. The buffers are freed after the last copy.
Copies take no credit. Each class is paced by a token bucket that gains MCAST_RATE[class] per cycle (in the
rate unit given under Registers), holds at most 4,096 bytes and is charged with the payload bytes of every
copy cell. A class is served while its bucket is not negative.

The replication engine (bcf_ing_mcast, inside bcf_ing_sched) serves one packet at a time. Each class reads up
to four of its packets and their masks ahead, in queue order and whatever its bucket holds, so the group reads
of different classes can come in any order. The engine takes the next packet in hand from the classes in turn,
among those that have a packet read ahead and whose bucket is not negative. The bucket seen there holds the
charge of every copy issued before, those of the packet just finished included, so a class alone can take a
new packet every cycle and the engine carries up to one copy per cycle for one class as for several. The
packet in hand takes one node of its mask per cycle. The ready and known bits of that node are sampled in
that cycle. A node that is ready and known gets a copy, and any
other node is dropped (ING:0302). The known bit matters for a node that only receives multicast from us. It
first hears from us at a refresh vector, and until then it would drop every copy as coming from an unknown
source (EGR:0001), while the sequence numbers spent meanwhile would later cost it up to half of the sequence
space in stale and skipped cells. A copy is issued only while its queues toward bcf_ing_buf and the packer
have room, so backpressure delays copies and never drops them. Copies of one packet all leave before the first
copy of the next packet, and packets of one class are copied in the order they were queued.

Each copy is charged to its class bucket when it is issued, with the bytes its cells carry, 4 + 4 x
ceil(L/4) for a packet of L bytes. A dropped copy is not charged. The bucket starts at 0 after reset. Because
a packet's copies are charged one by one, a bucket can go as far below zero as one packet's copies take,
and the class then waits until the bucket has refilled. From any moment on, the copies of a class therefore
carry at most 4,096 bytes plus MCAST_RATE over the time since, plus one packet's copies. For example, at
MCAST_RATE 2,333 a class that copies 6,009-byte packets to three nodes sends at most 4,096 + 4.56 x t +
18,036 bytes in the t cycles from a full bucket. Over a long run every class that always holds
packets gets its configured rate. For example, MCAST_RATE 4,096 is 8 bytes per cycle, so a class that copies 1,500-byte packets to three
nodes starts a new packet about every 564 cycles, and at MCAST_RATE 8,214 a class alone that copies
64-byte packets to one node issues a copy of 68 bytes about every 4.2 cycles.

A copy carries exactly one packet, as given under Data cell payload. Its cells carry the mcast flag, the
packet's own port and class from TUSER, and the destination's sequence numbers. Their vcount counts the
cells of the multicast stream {destination, class}, and every copy advances it by ceil((4 + 4 x
ceil(L/4)) / 240) cells when it is issued. A copy is checked against the ready bit of its node before each
row, like a unicast job, and it ends early at a row boundary once the bit has fallen (counted in ING:0033).
Its stream's vcount still moves on by the whole copy, so the egress sees a gap at the next copy on that
stream, discards the partial packet and takes the next copy from its first_seg.

A copy to the adapter's own node is sent like any other copy. The fabric returns it, and the egress takes
it as a cell from a source equal to its own node under the rules of Incarnations and restart. The node
knows itself once it has received its own control cells (the status vectors that a node sends to every
ready node, itself included, carry its incarnation), and before that the copy is dropped and counted in
ING:0302. In mesh mode no link reaches the own node, so its ready bit stays 0 and the copy is dropped and
counted in ING:0302.

Each class keeps the descriptors of at most 512 queued multicast packets. bcf_ing_buf hands the engine a
descriptor (``bcf_mcast_enq_t``: class, port, group and length) in the cycle it reports the packet's
enqueue, when the packet is already linked in its queue. While a class holds 496 or more descriptors, its
bit of ``mcast_full`` is set and bcf_ing_buf refuses new multicast packets of that class at admission
(ING:0008). The 16 places left cover the packets already admitted whose enqueue is still on its way.

A mode change that flushes the multicast queues of some classes reaches the engine first. It drops the
descriptors of those classes at once, drops their packets read ahead as their masks come back, and takes no
packet in hand until it reports done. It reports done when the packet in hand has left as jobs. That packet
is copied normally, whatever its class, and bcf_ing_buf frees what is left in the queues only after that
report. A dropped packet had no job, so it is still in its queue there.

Multicast jobs
^^^^^^^^^^^^^^

The engine hands each copy to the dequeue engine of bcf_ing_buf as a job (``bcf_mcast_job_t``) and to the
packer as a copy (``bcf_mcast_copy_t``). Both are valid/ready handshakes, and the two streams are in the same
order.

=========  =====  ================================================================================
Field      Width  Meaning
=========  =====  ================================================================================
tc         3      Class, so the job works on multicast queue 8,192 + tc
first      1      First job of a packet. The queue is opened and its head packet is taken
send       1      The packet's rows are read and delivered to the packer
free       1      The packet's buffers are freed and the queue head moves past the packet
=========  =====  ================================================================================

The jobs of one packet follow each other in the engine's stream, the first with ``first`` set and the last
with ``free`` set, and no other job has ``free``. A packet therefore gets one of these sequences:

==============================================  ================================================================
Case                                            Jobs
==============================================  ================================================================
No later node of the mask is ready at a copy    the copies so far (free 0), and that copy with free 1
A node turns unready after the copy before it   the copies so far (free 0), then a release (send 0, free 1)
Empty mask, or no node ready at its turn        one release (first 1, send 0, free 1)
==============================================  ================================================================

bcf_ing_deq follows these rules for multicast jobs:

* A job is taken only between unicast picks, never between two jobs of one pick. Jobs of one packet may
  have unicast picks between them.
* A job with ``first`` opens the queue and keeps its head (buffer, length and precedence of the packet).
  Every later job of the packet starts again from that head.
* A job with ``send`` reads the whole packet, one row a cycle, and delivers its rows like a unicast job
  (``pkt_first`` on the first row, ``pkt_last`` and ``job_last`` on the last, ``queue`` 8,192 + tc). It is
  never split by a cell budget.
* A job without ``free`` neither frees a buffer nor moves the head. A job with ``free`` frees every buffer of
  the packet exactly once (the queue's tail buffer under the same rule as for unicast) and closes the
  queue with its head at the next packet.
* A release walks the packet's link entries without reading the buffer and delivers no row.
* A stop from the packer ends a copy at the row being read, and the last row delivered carries
  ``job_last``. A copy with ``free`` then walks the rest of the packet without reading, to free it.
  Consecutive copies of one packet share a queue, so the dequeue engine tells the rows of one copy from
  those of the next by a tag that alternates from job to job, and a stop meant for a copy whose rows are
  still on their way never ends the copy after it.
* When a unicast pick and a multicast job wait together between picks, they take turns.
* The first job of a packet opens its queue in the pointer pipeline only while no job that frees a
  packet of its class is outstanding. Otherwise it is chained to that job and opens nothing. The job
  that frees the packet ahead then closes the queue and reopens it at the next packet, and the chained
  job starts from the link entry of that packet's last buffer, which names the next packet because that
  packet was linked before its first job came. When the packet ahead ended at the tail that the queue
  had at its open, the next head is the one the pointer bank kept behind that tail, and the chained job
  waits for the bank's answer.

The multicast queue stays open in the pointer pipeline from a packet's first job to the job that frees
it, and on through the packets chained behind it, so a mode-change flush passes over it meanwhile (see
Mode changes).

The walk reads one row a cycle, and the copies of one packet follow each other without a gap. A
chained packet starts in the second cycle after the last row of the packet ahead, so a packet of r rows
with n copies takes n x r + 1 cycles of the walk. Each chained packet costs its class's pointer bank an
enqueue and a close, and no open. For example, one class of 64-byte packets to one node (r and n both 1)
reaches at most half a copy per cycle, 34 bytes a cycle (MCAST_RATE 17,408), so such a class set above
that rate falls short of it.

The packer takes one copy for every job with ``send``, in order, with the first row of the job. That row
is the only multicast row with ``pkt_first`` set, so bcf_ing_sched pops the copy port when such a row is
accepted by the packer, and the packer has no ready of its own on that port.

=========  =====  ================================================================================
Field      Width  Meaning
=========  =====  ================================================================================
node       6      Destination node, also the node whose ready bit is checked before each row
port       4      Egress port at the destination, from the packet's TUSER
tc         3      Class
vcount     8      vcount of the copy's first cell. Cell i of the copy carries vcount + i
cells      6      Cells of the whole copy, 1 to 39
=========  =====  ================================================================================

The packer starts the copy in a new cell with first_seg 0 and closes its last cell with the packet, so
a copy takes exactly ``cells`` cells unless it is stopped. Its cells carry mcast 1, the copy's node, port
and class, the node's next sequence numbers (shared with unicast cells to that node) and vcount + i. The
packer neither reads nor writes a VOQ's cell count for them. It sends no job report and no pick close for
multicast rows, because multicast queues have no credit. The group mask is read through a port of
bcf_ing_sched's group table (``bcf_group_req_t`` with a valid/ready handshake, answered in order by
``bcf_group_rsp_t`` with a valid and no ready, one or more cycles after the request). The engine never has
more than four reads outstanding. A GROUPS access from software goes first, and a read of the engine in
the same cycle waits.

The ports of bcf_ing_buf and the packer that carry multicast are these.

.. list-table::
   :header-rows: 1
   :widths: 16 24 8 18 34

   * - Unit
     - Port
     - Dir
     - Type
     - Meaning
   * - bcf_ing_buf
     - ``mcast_enq_valid``, ``mcast_enq``
     - out
     - 1, ``bcf_mcast_enq_t``
     - Descriptor of a multicast packet, in the cycle of its enqueue
   * - bcf_ing_buf
     - ``mcast_full``
     - in
     - ``[CLASSES-1:0]``
     - Multicast packets of class c are refused at admission while bit c is set
   * - bcf_ing_buf
     - ``mcast_job_valid``, ``mcast_job_ready``
     - in, out
     - 1 each
     - Multicast job handshake of the dequeue engine
   * - bcf_ing_buf
     - ``mcast_job``
     - in
     - ``bcf_mcast_job_t``
     - The job
   * - bcf_ing_pack
     - ``copy_valid``, ``copy``
     - in
     - 1, ``bcf_mcast_copy_t``
     - The copy at the head of the engine's copy queue, popped with the copy's first row

Credit protocol
---------------

Credit is counted in cells of 240 payload bytes. The credit size of 1, 2 or 4 KB is a grant of 4, 8 or 16
cells.

bcf_ctl keeps up to 60 waiting messages per destination node, beside a cell's worth already being sent. It
sends a control cell when 60 messages have gathered or the oldest has waited GATHER_WAIT cycles, and only
while the node's reach bit (see Spray) is set. A message for a node that already holds 60 waits while the
node is reachable, since that node is about to be served. If the node is not reachable, the message is
dropped and counted. Vectors and lost-grant detection repair what such a loss leaves behind, and a lost
return is repaired by its repeat.

A message is never sent late. When the oldest waiting message of a node has waited 512 cycles without
being sent, typically because the node has not been reachable, all of that node's waiting messages are
dropped and counted in CTL:0010, within 2 x 64 cycles more when many nodes age at once. A message that
finds its node holding 60 messages waits at most 64 cycles at the input and is then dropped and counted in
CTL:000C. A node's cell is started at most 512 cycles after its oldest message was taken, and GATHER_WAIT
must stay well below 512 for messages to be sent at all. Every other queue of the control path has an age
limit of its own as well (see Control delivery bound), so a control message either reaches its unit within
the bound or is dropped and counted on the way.

Messages move between the units in two lanes, each its own valid and ready pair. Order is kept within a
lane but not between the two, which costs nothing because messages carry no order. Small packets spread
over all VOQs set the rate the lanes must carry. At 128 bytes and 95% load every packet is its own
one-packet job, so an adapter sends about 0.95 grants, 0.95 turn-on statuses and up to 0.3 vector
messages per cycle, 2.2 in all, and receives as many. Each stage is built with margin over that demand:

==========================================================  ===========  ================
Stage                                                       Demand       Capacity
==========================================================  ===========  ================
bcf_voq_ctl to bcf_ctl (statuses, vectors, returns)         1.25         2 (two lanes)
bcf_egr_credit grant issue (one-cell grants)                0.95         0.98 sustained
bcf_ctl transmit (grants and bcf_voq_ctl messages)          2.2          3 (one grant, two lanes)
bcf_ctl receive to bcf_voq_ctl (grants)                     0.95         2 (two lanes)
bcf_ctl receive to bcf_egr_credit (other messages)          1.25         2 (two lanes)
==========================================================  ===========  ================

The filler messages that end a node's announcing (see Incarnations and restart) add at most 64 messages
after each core reset, one per node with the node's own included, which is far below the margin of every
stage.

bcf_voq_ctl applies two grants per cycle and bcf_egr_credit takes two other messages per cycle, so neither
end of a lane waits on the unit behind it while the demand stays below capacity. bcf_voq_ctl holds a
grant lane for a restart only while the grant at its output is toward the restarting peer (see Status at
the source). In bcf_egr_credit a message becomes events on its flows' rows, which wait in an event queue
of 32 entries in each of the eight banks.
``credit_msg_ready`` falls on both lanes only while a bank holds more than 18 events, because up to 14 more
can still arrive before the stop takes effect. The gather rings of
bcf_ctl take the grant and both bcf_voq_ctl lanes in the same cycle. The 60-message limit and the send
rules above apply to the rings of a node together, and when a node has fewer free places than messages
arrive for it, the grant is placed first, then lane 0, and the rest wait for the next cycle. A node's cell
carries its grants first, then the messages of lane 0 and then those of lane 1. Cells leave bcf_ctl back to
back, a cell of n messages taking ceil(n / 4) cycles, so at GATHER_WAIT 64 a cell holds about three
messages and bcf_ctl sends 2.2 messages per cycle with none older than about 90 cycles.

On receive, bcf_ctl takes one control cell per cycle from the 12 links in turn, the next one in the cycle
the last word of the previous one is done, and walks each cell one word of four messages at a time. Each
cycle the first two grants and the first two other messages of the word leave for the two lanes of their
kind, the first of a kind to the lane with fewer waiting and the second to the other one. Each lane has a
queue of 8 messages and an output register. A second message whose lane is full waits for the next cycle
while the other lane has room, so a lane that its unit serves slowly costs rate but no message. Lane 1 of a
kind is used only once its unit has raised ``grant_ready[1]`` or ``credit_msg_ready[1]`` since reset, and
until then every message of that kind goes to lane 0. A message
that finds both lanes of its kind full is dropped and counted in CTL:0011, and a message that reaches the
head of its queue 32 cycles after its cell was taken is dropped and counted in CTL:0012.

Every message in a receive lane keeps the count of restarts of its peer that had been taken when its cell
arrived, so that a message of a peer's older incarnation is dropped rather than handed on after the peer's
restart (see Incarnations and restart). The count is kept rather than the incarnation, because a peer can
come back at the value it had. Such a message is dropped as it leaves its queue. One that already waits in the lane's output
register is withdrawn in the cycle of the restart notice, in which bcf_voq_ctl and bcf_egr_credit take no
message. This is the only case in which a lane's valid falls without the message being taken, and the
handshake checks of the unit behind a lane must allow for it.

When the offered messages exceed these capacities anyway, for example in a status incast (every remote
adapter turning all 128 of its VOQs toward one node at once), messages back up and reach the age limits
of the control path (see Control delivery bound). They are then dropped and counted, throughput falls, and
the repair rules below put every VOQ back into service. No accepted packet is lost and no VOQ keeps data
without credit.

Status at the source
~~~~~~~~~~~~~~~~~~~~

For every VOQ the source keeps its backlog in bytes (the sum of length plus 4 over its queued packets), the
backlog in cells b = ceil(bytes / 240), its balance c (cells granted and not yet used or returned) and its
received count (grant cells accepted, modulo 1,024). The uncovered backlog is u = b - c when positive and 0
otherwise. The status is off when u is 0, slow when u is below SLOW_THRESHOLD and normal otherwise. Because
jobs end at row boundaries a VOQ can need more cells than b, and it then asks again for the rest.

A status message goes out when the status changes, whenever the status is slow and u changes, and when a
normal VOQ has accepted grants since its last status message that add up to the backlog that message
reported. Without the last rule a VOQ that stays normal would wait for the next vector for more credit. A
vector entry that reports a VOQ as normal counts as such a status message with a backlog of SLOW_THRESHOLD,
which is what the egress assumes for it. Otherwise a VOQ whose first status message was dropped (it was sent
before the source knew the destination's incarnation) and then reported by the vector of the first contact
would wait for grants covering a backlog the egress never saw. A
reported backlog of 511 means 511 cells or more, and the egress then grants a normal flow up to FLOW_LIMIT
in flight, so a single VOQ can reach 400 Gb/s. A
VOQ is eligible to send while it holds data and a positive balance. Its cells each use one cell of balance.

A slow VOQ that one grant turns off leaves out the off message when the grant's cells equal the backlog
of its last report, status message or vector entry (1 for a slow vector entry, as the egress takes it). The
egress turns such a flow off by itself (see Status at the egress). A one-packet VOQ then costs one status
message and one grant instead of two status messages and one grant, which matters because small packets
spread over all VOQs make one such job per packet. Because the egress takes that grant as an off report,
a VOQ that the same grant leaves on (an enqueue arrived meanwhile, for example) reports its status again. If
a later grant finds the VOQ still off after such an omission, the VOQ sends the off message after all, so
that the extra grants of the slow rows stop.

A status message is handed to bcf_ctl within 8,320 cycles of the event that changed the status, counting
only the cycles in which bcf_ctl can take a message on both lanes, and within 16,640 cycles counting the
cycles in which it can take one on either lane. A bank holds at most 1,040 statuses (1,024 rows in its
resend queue, 8 in its status queue and 8 in flight), the banks are served in turn, and statuses take at
least one message in every cycle in which both lanes take one and every other message otherwise, so
1,040 x 8 status turns take at most 8,320 or 16,640 cycles. Each VOQ has at most one status change
waiting, and the bound is approached only when statuses change faster than bcf_ctl takes them, for example
when a thousand VOQs change together. A change that is undone before its message leaves is not sent. For
example, a VOQ that turns on and is covered by a grant before its status message leaves sends neither
message.

Nothing is sent toward a node whose reach bit is 0. The reach vector decides rather than the known-peer
vector, because bcf_ctl only sends cells to reachable nodes, so a message for an unreachable node would wait
in its gather buffer and, once 60 wait there, be dropped. Status changes of VOQs toward an unreachable node
are kept and the node gets a status vector when its reach bit rises. A status, return or vector message that
is already waiting in bcf_voq_ctl when the reach bit falls is discarded and counted, and a discarded
return is repaired by its repeat. At most four messages for a node (two in each lane) can be handed
over after its reach bit falls, so bcf_ctl drops none of ours while reach bits are steady.

A peer's restart clears its VOQs' rows one restart step at a time (see Incarnations and restart), while
statuses, returns and vector entries of those rows may already wait in bcf_voq_ctl or still be read by
the walk before their row's step. None of them may reach the peer. bcf_voq_ctl therefore counts the
restarts it has taken per peer, modulo 4, and a restart step stamps its row with that count. Every status,
return and vector message carries the stamp of the row it was read from, and it is discarded and counted
in ING:020F if the stamp differs from the peer's count as it moves on to a lane, or if the peer's restart
notice arrives in that cycle. A message that already waits in a lane toward the peer is marked at the
notice and dropped and counted when it reaches the lane's output, without being offered. One that waits
at the output is withdrawn in the notice cycle. This is the only case in which ``msg_out_valid`` falls
without the message being taken, and bcf_ctl drops a message toward the peer in that cycle anyway. The
VOQs that the discarded messages described are reported again by the restart's own vector. For example,
if a vector pass has read a peer's first three rows when the notice arrives and their twelve messages
still wait in bcf_voq_ctl, all twelve are discarded, and those rows are reported by the vector that their
restart steps send.

Grants must land on the right side of the clearing too. Every grant of the peer that bcf_voq_ctl took
before the notice is applied before its row's restart step, and no grant toward the peer is taken from
the notice until the peer's restart steps are done (``restart_done_valid``). A grant taken then belongs to
the new incarnation and is applied after the clearing. A peer whose restart waits behind another peer's
is held in the same way from its own notice. Grants toward every other peer are taken as usual, and the
two grant lanes are taken independently, so a held grant stops only its own lane while the other lane
goes on. A grant of the peer's new incarnation needs a status or vector entry that we sent after the
notice, so it comes back only after two crossings of the fabric. With the fabric delay of 200 cycles or
more that the targets assume, none arrives before the steps are done. In ``make
test-voq_ctl-restart-grants`` a restart took 59 cycles from the notice to ``restart_done_valid``, and
grants toward other peers waited at most the notice cycle.

The count has two bits, so the rule holds while fewer than four restarts of one peer are taken during
the time a message waits in bcf_voq_ctl or a row waits for its restart step. The hold after each
restart keeps a peer's restarts at least CONTROL_BOUND cycles apart, so four restarts take at least
3 x CONTROL_BOUND cycles (15,360 at the reset value). With CONTROL_BOUND 0 nothing bounds it.

The source also sends status vectors (64 messages covering all 128 local VOQs) to a node:

* in a vector pass started every REFRESH_PERIOD cycles, to every node whose reach bit is set,
* to every reachable node at once when one of its own links goes down,
* to a peer as soon as it learns that peer's incarnation, at first contact or at a restart,
* to a known peer whose reach bit rises (a node not known yet gets its vector at first contact, because a
  cell that does not carry its incarnation is dropped there).

Entries for a class that is not active report off.

bcf_voq_ctl walks its VOQs in a fixed order, one lap every 4,096 cycles (2,048 in the reduced build). A
vector pass takes one lap, and a node's entries leave when the walk reaches that node's VOQs. Periodic
vectors to one node are therefore a whole number of laps apart, at least one lap and less than
REFRESH_PERIOD plus one lap. A pass that falls due while another runs starts when that one ends.

Status at the egress
~~~~~~~~~~~~~~~~~~~~

The egress keeps, per flow, the status and backlog of the latest status message. A vector entry sets the
status, and if it changes the status it also marks the backlog unknown. A flow never heard from is off.
Messages carry no order, so an old status message can overtake a newer one. The wrong status then lasts at
most until the next vector arrives, that is REFRESH_PERIOD plus one walk lap plus the control latency.

A slow flow is covered once a grant issued to it equals its backlog, taken as 1 when the backlog is known
only from a vector. A covered flow turns off when its outstanding falls to 0, as if an off message had
arrived, and until then the slow rows of the grant table apply to it as before, so only the timeout rule
can grant it again. A status message or vector entry that arrives meanwhile sets the flow's status as
usual. For example, a VOQ reports slow with a backlog of 1, gets a grant of 1 cell and sends its cell. The
egress turns the flow off when that cell is consumed, and the source sends no off message. The egress must
apply this rule, while leaving out the off message is the source's choice.

Grants
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Flow status at the egress
     - Grant size in cells
     - When a grant may be issued
   * - normal
     - credit size
     - while outstanding plus size stays within FLOW_LIMIT and the grant cells in flight do not yet cover
       the reported backlog
   * - normal, backlog known only from a vector
     - credit size
     - as for normal, with SLOW_THRESHOLD taken as the reported backlog
   * - slow, backlog known
     - smaller of backlog and credit size
     - when nothing is outstanding, or the newest grant is older than REORDER_TIMEOUT
   * - slow, backlog known only from a vector
     - 1
     - as for slow
   * - off
     - none
     -

The grant cells in flight of a flow are the cells it was issued minus the received count of its latest
report, modulo 1,024. The latest report is the latest status message or vector entry, whichever came
last. A normal flow is served while they are below the uncovered backlog of that report, so a flow that
reports 20 cells with 2 KB credit gets three grants (24 cells) and then waits for the next report. When a
vector entry made the flow normal and its backlog is unknown, SLOW_THRESHOLD takes the place of the
backlog. Granting up to FLOW_LIMIT regardless of the backlog would tie up store space for credit that comes
back unused.

The timeout rule in the slow rows gives a slow flow one more grant from free cells when its last grant has
not come back in time. The older grant stays outstanding until it is consumed, returned or written off.
This way a data cell lost on a cut link cannot hold a slow VOQ until the backstop write-off. A grant of
this kind is counted as an extra grant. Note that the credit of a lost data cell stays outstanding, so
while the flow keeps asking it gets one grant per REORDER_TIMEOUT. Its grants and cells keep the flow
active, so the backstop clears that cell only once the flow has gone quiet for WRITEOFF_LIMIT cycles.

The scheduler serves ports, then classes, then flows:

* Ports take turns among those with a requesting flow, a store gate that allows the grant and a grant
  bucket that is not negative. The grant bucket gains PORT_RATE per cycle, holds at most 16 beats and is
  charged with 240 bytes (1.875 beats) per cell when a grant is issued. Cells that are returned, written
  off or never consumed are not given back to the bucket.
* Within a port, classes set in CLASS_STRICT come first, highest class number first. The other classes
  share by deficit round robin with a quantum of CLASS_WEIGHT x 16 cells (a weight of 0 counts as 1).
* Within a port and class, flows share by deficit round robin with a quantum of the credit size. Only
  when the store gate refuses flows without an open packet (see below) are the flows with an open packet
  served alone, in turn. Giving open packets priority at all times would starve a flow whose cells happen to
  end on packet boundaries. A grant made while a flow is served alone is taken off its deficit like any
  other, and the deficit may go below zero, so the flow gives the cells back in later rounds. Otherwise a
  port that sits at its share serves mostly alone and the flows' shares drift apart by 10% and more. A
  flow that stops asking for credit starts again with a deficit of zero.

The bucket is charged at issue and not when the cells arrive, because a bucket charged at consumption
cannot see the grants in flight. Take the isolation case, 8 sources sending 50 Gb/s each to a 100 Gb/s
port with a 2,048-cell share. Charged at consumption, the bucket stays positive for a whole round trip
while grants go out at up to one per cycle, so the share fills in one burst. The cells of that burst then
drive the bucket about 3,840 beats below zero, which takes 17,700 cycles to earn back. By then the store
has drained, and the port idles for another round trip until the next burst arrives. Such a port loses
about one round trip in every 17,700 cycles (11% with a 2,000-cycle round trip), so no source gets its
eighth. Charged at issue, grants go out at the port rate in turn, each source gets one grant in eight,
and the port holds only its rate times the round trip in the store, which leaves the rest of the store to
the other ports.

At most one grant is issued per cycle. The source adds each grant it accepts to its balance and its
received count. A grant for a VOQ that is flushed by a mode change, or of a class that is not active,
is dropped and counted, and it is not added to the received count, so the egress will find it lost.

Store gate and open packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Packets wait in the egress store until they are complete, so credit must never leave a port full of partial
packets. A packet is open from the arrival of its first cell until its last cell or its discard. Its need
is the cells it may still take. Jobs end at 128-byte row boundaries, so in the worst case (one-cell grants)
every cell carries a single row, and a cell can be shared with the previous packet's tail. A
maximum-size packet is therefore counted as 73 cells, not the 39 it takes when cells are full. The packet
events of bcf_egr_reasm carry no length, so every open packet is counted as a maximum-size one. Its need
is 72 cells when it opens, less one for every cell of its flow that arrives while it is open, and 0 once it
completes or is discarded. For each port we keep:

* used, the store cells holding unicast cells of the port,
* outstanding, the cells granted to the port's flows and not yet consumed, returned or written off,
* the reserve, 73 cells (one maximum-size packet in the worst case) held back for the port.

A grant of n cells to a flow of port p must keep used + outstanding + the undrawn reserve within
PORT_SHARE[p], and the sum of that over all ports within 8,192 - MCAST_SHARE store cells. Port shares may
add up to more than the store, and the reserves are always kept out of the common part. The needs of the
open packets count only beyond what their flows already hold as outstanding credit, since those cells are
already counted. Beyond this:

* While the gate refuses flows without an open packet, the flows with an open packet of the port and
  class are served alone, in turn.
* The reserve belongs to one open packet at a time, the first that needs it, until that packet completes or
  is discarded. That packet may draw on the reserve up to its need. The next packet of the same flow, even
  one that opens in the cell that completes the last, must win the reserve again like any other. A grant
  that draws on the reserve is cut to the free room plus what the packet still needs beyond its
  outstanding credit, so it can be smaller than the credit size. Freed cells refill the reserve first.
* A flow without an open packet is granted only if the share, after the needs of the open packets and the
  reserve, still holds a maximum-size packet (73 cells). That room stays set aside for the flow until its
  first cell arrives, or until its outstanding credit falls to 0 through a return or a write-off. Without
  the second condition, room set aside for flows whose grants came back unused is never released and the
  port stops granting.
* A flow without an open packet that the gate refuses at the head of its class becomes the port's waiting
  flow, if the port has none. It keeps its place and claims a maximum-size packet (73 cells, less its own
  outstanding) against every other grant of the port until it is granted, or until it opens a packet or
  stops requesting. Meanwhile the flows with an open packet are served only from the room beyond that claim
  or from the reserve. Without the claim, a port held at its share by a slow egress serves its open packets
  from every freed cell, and each of them opens the next packet in the cell that ends the last one, so a
  flow whose grant happened to end on a packet boundary never gets room again.
* While no packet holds the reserve, the waiting flow may take it, ahead of the flows with an open
  packet, and it keeps it for the packet it opens until that packet completes, or until its credit comes
  back unused. A grant of this kind is
  cut like any grant that draws on the reserve, with 73 cells less the flow's outstanding as the need.
  Without it, a port held at its share keeps its free part below 73 cells, because freed cells refill
  the reserve first and the open packets draw them out again, so the waiting flow's room never builds up
  and a flow whose packets chain one into the next takes almost every cell.

Received counts and lost grants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Grants carry no sequence number. The egress keeps, per flow, a 10-bit grant count of the cells it issued,
a copy of that count taken CONTROL_BOUND to 2 x CONTROL_BOUND cycles ago, and the cells granted since that
copy was taken, saturating at 512. CONTROL_BOUND must be at least the longest delivery time of a grant plus
the longest delivery time of a report (see Control delivery bound below). When a status message or vector
entry with received count r arrives for a flow:

* let d = (old copy - r) modulo 1,024,
* if d is 1 to 511, d is not more than the flow's outstanding, and fewer than 512 cells were granted to the
  flow since the copy was taken, then d cells are known lost,
* the lost cells are written off, and d is taken off the flow's outstanding, its grant count, its old
  copy and the copy being taken, so the same loss is not found twice. The flow may be granted again at once.

A report can run ahead of the egress's count, when (r - grant count) modulo 1,024 is 1 to 511, that
difference plus the flow's outstanding is below 1,024, and fewer than 512 cells were granted to the flow
since the old copy was taken. This happens only when a grant that was written off as lost arrives after
all, for example after control held beyond the delivery bound. The egress then takes r as its grant
count, its old copy and the copy being taken, counts a resynchronization in EGR:0206, and goes on granting
as usual. The outstanding is left as it is. The cells of such a grant arrive as late cells, or come back
in a return as excess. In normal operation a resynchronization does not happen.

The last two conditions keep a report that is merely behind by more than 512 from passing for one ahead.
Every grant issued before the old copy was taken has reached the source before a report that arrives now
took its count, so without loss a report is behind by at most the cells granted since the copy. The
outstanding alone does not bound that distance, because the cells of grants that reached the source after
the report was built can be consumed before the report arrives. For example, a flow with FLOW_LIMIT 64
is granted 700 cells while one of its reports is on its way. The report arrives 700 cells behind, and
(r - grant count) modulo 1,024 is 324, which plus the 64 outstanding is below 1,024, but the flow is
busy, so nothing changes. The second condition covers a flow that is not busy but has a lost grant not yet
found. A report that does run ahead while the flow is busy is ignored. Its received count still counts as
the latest report, so the grant cells in flight of a normal flow look like 513 or more and the flow is
not granted. Within 2 x CONTROL_BOUND it is no longer busy, and its next report, at the latest its next
vector, resynchronizes it.

A grant that is merely slow is never written off by this rule, because every grant issued before the copy
has either reached the source or been lost by the time the report is sent. When the loss is 512 cells or
more, or the flow is busy, the rule waits for a quieter report or leaves the loss to the backstop.

The 512-cell limit keeps the 10-bit count unambiguous. A flow is busy when it is granted 512 cells within
the copy's age, which is up to 2 x CONTROL_BOUND, that is about 43 Gb/s at the reset value of 5,120. Note
also that d is the loss less the cells the source has received of grants issued after the copy. A flow
that keeps running has received such grants by the time it reports, so its loss is found
only from a report sent once it has been quiet for about CONTROL_BOUND. Until then the lost cells stay
outstanding and hold part of its FLOW_LIMIT, so a flow at full rate keeps a lost grant while it runs.

No rule on these counts can do better without writing off grants that are only slow. Take a report that
arrives at cycle t. Every grant issued before t - CONTROL_BOUND has reached the source or been lost, but
any grant issued after that may or may not be counted in r, because both delays may take up to
CONTROL_BOUND / 2. So the loss is known only to be at least (count at t - CONTROL_BOUND) - r, and a flow
that has received more cells of later grants than it lost shows no loss at all. The count of cells
granted since the copy bounds the grants in flight from above only, which keeps a busy flow from a wrong
write-off but cannot prove a loss. Finding the loss while the flow runs would need reports that tell
which grants arrived, for example a sequence number in every grant.

Control delivery bound
~~~~~~~~~~~~~~~~~~~~~~

The delivery time of a grant runs from the cycle bcf_egr_credit offers it to bcf_ctl until the cycle the
source's bcf_voq_ctl applies it. The delivery time of a report (a status message or vector entry) runs from
the cycle bcf_voq_ctl takes the received count it carries until the cycle the egress applies it.
Lost-grant detection needs the longest delivery time of a grant plus the longest delivery time of a report
to stay within CONTROL_BOUND.

We make those times bounded by construction. Every queue that a control message or control cell passes
has an age limit, and what reaches the limit is dropped and counted instead of being delivered late. A
dropped grant is found lost, a dropped report is repaired by the next vector, and a dropped return by its
repeat. No adapter raises XOFF on the control class. A control cell that finds the link's control RX FIFO
full is dropped and counted in LINK:l0A, although with the age limit below the FIFO never holds more than
64 cycles of cells, which is less than its 128 words. A fabric element may still hold our control class
under XOFF, and the cells then age out in spray's control queue.

The stages and their worst cases, in cycles:

========================================================================  ==========  ==============
Stage                                                                     Worst case  Dropped at
========================================================================  ==========  ==============
bcf_voq_ctl, taking the received count to handing the report over (2)     130
bcf_ctl input, a message for a node that holds 60 messages                64          CTL:000C
bcf_ctl gather rings, handover to the start of the node's cell            512         CTL:0010
bcf_ctl emission, 15 rows, read stage and 3 cells ahead at the output     20
bcf_spray, input to the link's control queue                              2
bcf_spray control queue, until the link takes the cell                    96          LINK:0C0F
bcf_link transmit, the cell's 16 words                                    17
Fabric, ``tx_data`` to the peer's ``rx_data``, wire and PCS included      F
bcf_link receive, last word to the commit into the control RX FIFO        3
bcf_link control RX FIFO, commit until bcf_ctl takes the cell             64          LINK:l0E
bcf_ctl receive, the take until the message leaves its lane queue         32          CTL:0012
bcf_ctl lane output register                                              1
bcf_voq_ctl or bcf_egr_credit, offer to application (1)                   64
========================================================================  ==========  ==============

(1) A budget for the unit that applies or hands over the message, which takes a message in the cycle it is
offered as long as the demand stays below the capacity of its lane (see Credit protocol). At a peer's
restart bcf_egr_credit stops for at most two cycles in a row, and for longer only when two peers restart
within 16 cycles of each other (see Incarnations and restart).

(2) A report enters its bank's status queue with at most 7 statuses ahead of it, and the banks are served
in turn, so at most 64 statuses leave up to and including it. Statuses take every other message of a lane
that takes messages alone and one of the two messages of a cycle in which both lanes take one, which gives
64 x 2 cycles, and the lane queue adds 2. A vector message waits less.

A message thus leaves the sending adapter within 64 + 512 + 20 + 2 + 96 + 17 = 711 cycles of its offer to
bcf_ctl, and the receiving adapter applies it within 3 + 64 + 32 + 1 + 64 = 164 cycles of its cell's last
word. A grant is delivered within 711 + F + 164 = 875 + F cycles and a report within 130 + 875 + F = 1,005
+ F cycles, so

   CONTROL_BOUND >= 875 + 1,005 + 2 x F = 1,880 + 2 x F.

With the fabric delay of up to 1,200 cycles that the targets assume this is 4,280 cycles. The reset value
of 5,120 covers it with 840 cycles to spare and is also the reference model's default. A fabric with a
longer delay bound needs a larger value, 2 x 256 cycles more for every 256 cycles of fabric delay. Note
that the bound holds whatever the message rate, because every stage either delivers in time or drops. A
message rate above the capacities of the credit protocol, for example in a status incast, shows up as
dropped messages in the counters above and never as a late grant.

Returns, write-off and late cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The source gives credit back in return messages of up to 511 cells each:

* whenever a VOQ is empty and holds a balance, the whole balance,
* when a VOQ's balance has gone unused for AGE_LIMIT cycles, the whole balance,
* when a VOQ is flushed by a mode change, the whole balance.

A balance that the picker has been offered is returned only after the offer has been withdrawn (an
eligibility event with allowance 0) and the picker has answered the withdrawal, so that a job never spends
credit that is being returned. The picker answers every withdrawal once. When no pick holds the
VOQ it answers with a release, and when a pick holds it the answer is that pick's job report, however long
the pick stays open. The job's cells are then taken off the balance, and only the rest is returned. A
withdrawal that meets a pick being made in the same cycle is answered by that pick's report, even when the
pick reads the allowance of 0. Until the answer the VOQ is offered nothing.

For example, a VOQ is granted 24 cells and a pick of 20 cells opens on it. ENABLE is cleared after 3 of
the cells have left, and a change of classes8 then flushes the VOQ. bcf_voq_ctl withdraws the offer, which
the busy picker ignores, and returns nothing. When ENABLE is set again the pick sends its other cells,
say 5 more, and reports 8. The VOQ then returns 16 cells.

The releases reach bcf_voq_ctl in any of its four event slots (enqueue, job report and the two grant
lanes) that is free in that cycle. Those slots carry about 2.85 events per cycle at 128-byte packets (see
Credit protocol), which leaves 1.15 per cycle, and releases come at most one per cycle because each
answers one eligibility event. A release that finds no free slot waits in a queue of 8 in bcf_ing_sched,
which holds back eligibility events while fewer than four places are free.

The age of a balance is kept in units of 256 cycles from its last change and is looked at by the VOQ walk
(see Status at the source). The first visit after the age has reached AGE_LIMIT withdraws the offer, and the
balance is returned once the picker has answered. A balance left unused is therefore returned at the latest
AGE_LIMIT plus 256 cycles plus three walk laps after its last change, as long as its node is reachable and
no pick holds it. The exact time within that is left free. A pick that cannot send (ENABLE at 0, or every
link under XOFF) keeps the balance until it ends.

Every return carries the VOQ's returned total, the cells it has returned so far modulo 1,024, and the
egress keeps the same count per flow. On a return with total T the egress works out
d = (T - its count) modulo 1,024:

* d from 1 to 511 is new credit given back. It is taken off the flow's outstanding, the part beyond the
  outstanding is counted as excess, and the egress count becomes T.
* d = 0 is a repeat of a return already applied, and it is ignored.
* d of 512 or more is an older return overtaken by a newer one. It is ignored and counted as stale in
  EGR:0207.

Returns of one flow that meet in bcf_egr_credit's event queue, or arrive on both lanes in one cycle, are
combined first, and the total further ahead stands for both. The credit taken off is the same as if each
had been compared in turn, but a stale return combined with a later, newer one is not counted in EGR:0207.
For example, with a count of 5, a delayed return with total 1 followed by the repeat with total 5 counts
nothing. Every other stale return is counted, however many returns of one flow meet in the queue. A
return that arrives behind the one it is combined with is counted when they are combined, and the
combined return is counted when it is compared with the count. With a count of 0, returns with totals
1,020, 1,019, 1,018, 1,017 and 1,016 that arrive in that order and meet in the queue count 5.

A return can therefore be lost without harm as long as a later one arrives. To make sure one does, the
source repeats the latest return of every VOQ that has returned credit since its last status vector
toward that node, with the next vector it sends there. The repeat is a return with cells 0 and the VOQ's
current total. A lost return is so repaired within REFRESH_PERIOD plus one walk lap plus the control
delivery bound, before the backstop. For example, a VOQ returns 5 cells with total 17 and the control cell is lost. At
the next refresh the source sends a vector and a repeat with total 17, the egress finds d = 5 and takes
the 5 cells off the outstanding. The totals are cleared at both ends with the received counts when the
incarnation of either end changes (see Incarnations and restart).

A backstop write-off leaves the flow's returned count unknown, because the credit it writes off can hold
returns that never arrived, and the source's total still counts them. The next return of the flow that
the egress accepts therefore takes only its own ``cells`` off the outstanding and sets the returned count
to its ``total``, and a repeat (0 cells) only sets the count. The distance d is applied again from the
return after that. Taking the whole distance instead would take those dead cells off credit granted
after the write-off, and the data cells of that credit would then arrive late and uncounted by the store
gate. For example, a VOQ returns 1 cell, and the return and its repeat are both lost. The backstop writes
the cell off. The flow is then granted 2 cells and the VOQ returns both. The egress sees d = 3 with 2
outstanding.

The distance is unambiguous only while every return in flight is overtaken by fewer than 512 cells of
later returns of its flow. A return overtaken by 512 to 1,023 cells arrives with d from 1 to 511 and is
taken as new, and the credit it takes off is live. A flow can return only what it was granted, so this
needs more than 512 cells granted to one flow and returned unused within the delivery time of one
return. A VOQ flushed with FLOW_LIMIT (1,023 cells) of balance returns 511, 511 and 1 cells, so its first
return is overtaken by exactly 512 cells and is still seen as stale. The source does not limit its
returns further today (see the design review, Control-path rules).

A return that bcf_voq_ctl discards because the reach bit of its node fell counts in the total all the
same, so the vector sent when the reach bit rises carries its repeat. A repeat that finds its bank's
return queue full goes out through the bank's retry queue shortly after the vector instead. A repeat that
is itself discarded is not sent again, and its VOQ is repaired by its next return. Note that the total
reaches only 511 cells: when a lost return and the returns after it add up to 512 cells or more before
the next vector, the egress takes the newer total for an old one, and the cells are left to the backstop.

Every unicast data cell that passes the incarnation and destination checks consumes one cell of its flow's
outstanding, whether it is then stored, recorded as an empty entry, or dropped as stale or duplicate. A cell
that finds the outstanding at 0 is late. It is counted as late and not as consumed, and it is stored like
any other cell.

As a backstop, a flow whose outstanding has seen no grant, consumption or return for WRITEOFF_LIMIT cycles
has it written off. WRITEOFF_LIMIT must exceed the latest age return (AGE_LIMIT plus 256 cycles plus three
walk laps) plus the data latency plus REFRESH_PERIOD plus one walk lap plus twice CONTROL_BOUND, so that
sources return unused credit first. Credit held by a pick that stays open longer than that can still be
written off, and the pick's cells then arrive as late cells. The egress keeps a flow's last activity in units
of 4,096 cycles and finds the flow with a scan of its bank, which visits each of the bank's 1,024 flows once
per lap. A lap takes 1,024 cycles in a bank that has nothing else to do and at most 65,536 cycles under any
load. The write-off therefore comes at most 8,191 cycles plus one lap after WRITEOFF_LIMIT.

Conservation
~~~~~~~~~~~~

For every port, at every instant:

   issued = consumed + returned + written off + outstanding

Issued counts every granted cell. Written off counts lost grants, backstop write-offs and the write-off at a
peer restart. Late cells and excess returns are counted apart and are not part of the sum. All of these
are visible per port in table PORT_CREDIT, where a snapshot reads them from a single instant.

Incarnations and restart
------------------------

Software sets the 2-bit incarnation in NODE_CFG once after every core reset and increments it from one
initialization to the next. Every cell carries its sender's incarnation as src_inc, and as dst_inc the
incarnation the sender holds for the destination (0 while it knows none). A control cell takes its dst_inc
when bcf_ctl builds it and keeps it while it waits in bcf_ctl's output queue and spray's control queue.
Every node records, per peer, the peer's incarnation and whether it has recorded one at all. Only control
cells change these values.

Two bits cannot tell a restart by value alone. A peer can restart several times before any of its cells
reaches us, and after four restarts it is back at the value we hold. We therefore also use what a restarted
node does not know yet, which is whether its peers have taken its restart. Each node keeps two flags and a
hold per peer:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - announcing
     - Set toward every peer by a core reset. The first control cell we take from the peer with answer set
       and dst_inc equal to our own incarnation starts the hold, and announcing is cleared CONTROL_BOUND
       cycles after that take. A later take that starts the hold again does not move this end. While it
       is set, our control cells toward the peer have announce set.
   * - answering
     - Set to the announce bit of an accepted control cell from the peer, except for a late announcing
       cell in the hold (see below), which leaves it clear. While it is set, our control cells toward the
       peer have answer set.
   * - hold
     - Covers the CONTROL_BOUND cycles after a take that records the peer's incarnation (first contact or
       restart), clears answering or is the first answer that ends our announcing. We take no restart of
       the peer in those cycles. CONTROL_BOUND 0 gives no hold.

A control cell that passes the destination and length checks is handled by this table. "Recorded" is the
incarnation we hold for the sender.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Received
     - Outcome
   * - Control cell from a peer not yet known
     - Accepted. Its src_inc is recorded and the hold starts. This is not a restart.
   * - Control cell, src_inc equal to the recorded value, announce clear
     - Accepted. If we were answering, answering is cleared and the hold starts.
   * - Control cell, src_inc equal to the recorded value, announce set, while we answer
     - Accepted. The peer has not taken our answer yet.
   * - Control cell, src_inc equal to the recorded value, announce set, not answering, during the hold
     - Accepted as a late cell. Answering stays clear and the hold goes on. An announcing cell overtaken
       by the peer's first cell without announce lands here.
   * - Control cell, src_inc equal to the recorded value, announce set, not answering, hold over
     - Accepted as a restart of the peer back to the same incarnation.
   * - Control cell, src_inc other than the recorded value, hold over
     - Accepted as a restart of the peer.
   * - Control cell, src_inc other than the recorded value, during the hold
     - Dropped and counted. Nothing changes. A cell delayed across the peer's restart lands here.
   * - Control cell accepted, dst_inc not our own incarnation, or answer clear while we announce toward
       the sender
     - The rules above still apply, but the messages are dropped and the cell is counted as wrong
       incarnation.
   * - Data cell, src_inc equal to the recorded value and dst_inc equal to our own incarnation, unless we
       announce toward the sender and have not yet taken an answer from it
     - Accepted.
   * - Any other data cell, or a data cell from a peer not yet known
     - Dropped and counted, without consuming credit.

A restart records the new src_inc, starts the hold and sets off the actions below, IRQ_PEER_RESTART and a
count. Any accepted cell can also start the end of our announcing toward the peer.

We rely on two facts. First, a control cell reaches the peer's bcf_ctl within 202 + F cycles of the cycle
its header is built (the stages from bcf_ctl emission to bcf_ctl receive under Control delivery bound),
which is well within CONTROL_BOUND. Every cell sent before a peer's restart has therefore arrived or been
lost by the end of the hold that our take of the restart starts, and an announcing cell overtaken by the
peer's first cell without announce arrives within the hold that this cell starts. Such a late cell was
built by the incarnation we hold, so its messages are taken like those of any other cell. Second, a
restarted node announces until it takes our answer, and it sends us a status vector at least every
REFRESH_PERIOD. A restart whose cells were lost or fell into a hold is therefore taken with a later cell,
and a lost answer only makes the peer announce longer, which we take as repeats.

A peer that goes quiet once its announcing ends would leave us answering until its next control cell. To
avoid that, when our announcing toward a peer ends and no message for the peer waits in bcf_ctl's gather
rings, bcf_ctl places one filler message (all zeros) for the peer in them, as if it had been handed over
in that cycle. Its cell is built after the end of announcing and lacks announce, so it ends the peer's
answering and starts the peer's hold. When messages for the peer already wait, their cell does the same
and no filler is placed. The filler follows the gather rules of any message. It leaves within GATHER_WAIT
while the peer is reachable, reaches the peer within the delivery bound of a message (Control delivery
bound), is dropped and counted in CTL:0010 when it waits 512 cycles unsent, and counts as a message sent
in CTL:0001. The receiver ignores it like every filler. A node sends at most one filler per peer after
each core reset. Its own node counts as a peer here, because its cells to itself follow the same rule, so
that is 64 fillers in all, which adds nothing measurable to the message rates of Credit protocol. If the
cell is lost, the peer answers until our next control cell, at the latest our next status vector.

For example, N records incarnation 1 for P and P restarts three times without reaching N, so that it comes
back with incarnation 0. Its first cell has src_inc 0 and announce set. N takes it as a restart, starts
its hold and answers. P clears announcing when it takes one of N's answers with dst_inc equal to 0, and
the first cell of P without announce clears N's answering and starts a new hold at N. Had P restarted four
times instead, the cell would carry src_inc 1, and since N no longer answers P, its announce alone makes it
a restart. A cell that P sent with announce before its last reset and that reaches N 2,000 cycles after N
took the restart falls in the hold and is dropped. In the other direction, say P's last announcing cell
after its first contact with N carries two grants and is overtaken by the filler that P sends when its
announcing ends. The filler clears N's answering and starts N's hold, and the late cell then arrives with
src_inc 0 and announce set. N takes it as a late cell, hands both grants on and keeps answering clear.

While we announce toward a peer, dst_inc alone cannot tell its cells for our new incarnation from those it
sent to an earlier one, because after four restarts the two values are equal. The peer sets answer in
every control cell it builds from its first take of our announce until it takes one of our cells without
announce. A control cell that lacks answer while we announce was therefore built before the peer took our
restart, and its messages are dropped. Such a cell can be overtaken by the peer's first answer, and it
then arrives within CONTROL_BOUND of our take of that answer. This is why announcing lasts through the
hold that the answer starts. The peer's data cells are dropped only until we take its first answer.
Our egress grants the peer credit only after it has taken a status from a cell with answer set, and it
can do so right away, so the cells sent under that credit must not wait for the hold. Multicast copies
that the peer sends before its answer reaches us are dropped and counted, and the reorder window skips
their sequence numbers.

At first contact after power-up both ends announce, and the cells that each end builds before it has
taken a cell from the other lack answer. Their messages are dropped. The status vector that each node
sends as soon as it learns the peer's incarnation repairs them, because it is built after our take of
the peer's announce and therefore carries answer. It leaves within one walk lap of that take. If it is
lost, the next periodic vector repairs the status within REFRESH_PERIOD plus one walk lap. No grant is
lost this way, because the egress grants only against a status it has taken. Announcing ends CONTROL_BOUND
cycles after the first answer arrives, which is about one control round trip plus CONTROL_BOUND after
the first cell. A lost answer only makes the peer announce longer, and since every cell we build while we
answer carries answer, none of our messages is dropped meanwhile. Apart from the hold that the first
answer starts, the rule changes no incarnation state, and the restart rules above still decide every
restart. A restart of the peer whose cells fall in that hold is taken with a later cell, as in any other
hold. The node's own cells returned by the fabric follow the same rule.

A node that learned a peer's incarnation at first contact from a cell sent before the peer's own restart
records a stale value. The peer's next cells then carry another src_inc, and the first of them after the
hold is taken as a restart, with or without announce.

One case stays open. Say P restarts back to the incarnation we hold for it while we still answer that
value, or while one of our answers to it or one of P's own cells with it is still on its way. The new
incarnation's announcing cells then look like those of the earlier one and are taken as repeats, or an
answer meant for the earlier one ends its announcing. No restart is taken, and the pair keeps the sequence
numbers, windows and credit of the earlier incarnation. We answer an incarnation from our take of its first
announcing cell until we take one of its cells without announce, at the latest its filler. Without loss
that is at most one walk lap for our answer to leave, the delivery time of our answer, CONTROL_BOUND and
the delivery time of P's filler. With the full build's walk lap and the reset value of CONTROL_BOUND this
is 4,096 + 2 x (875 + F) + 5,120 cycles, or 13,366 cycles with F = 1,200. When cells are lost, answering
lasts until P's next cell without announce that arrives, at the latest its next status vector after the
loss. The case therefore needs four restarts of P in that time, none of the incarnations in between
reaching us.

A restart of P back to the incarnation we hold whose first cells reach us in the hold that the end of our
answer starts is taken late. Its cells in the hold are late cells by the table, so their messages are
applied to the state of the earlier incarnation, and answering stays clear. P keeps announcing because it
gets no answer, and its first announcing cell after the hold is taken as the restart, which then clears
that state as listed below. Until then P drops our messages as unanswered, and its statuses can make our
egress count lost grants of the earlier incarnation's flows.

A second case stays open. A data cell that N sent to P's earlier incarnation before it took P's restart is
taken by P if it arrives after N's first answer, because data cells wait only for that answer. The case
needs four restarts of P with none of the incarnations in between reaching N, and a data cell slower than
N's answer.

When node N sees a restart of peer P:

* N's sequence numbers toward P start again at 0 with the next job toward P, and N's received counts toward
  P return to 0.
* The balances of N's VOQs toward P are cleared and counted. Their data stays queued and asks again. N's
  picker drops its offers toward P and cuts the picks toward P that it has already made, as described
  below.
* Every message waiting in N's gather buffer for P is discarded and counted, and N sends P a status vector.
  A cell toward P that bcf_ctl is reading from the gather buffer at the notice is dropped, and its
  messages are counted in CTL:000E with the others. Every message that bcf_voq_ctl read from a row of P
  before that row's restart step is discarded and counted in ING:020F (see Status at the source), so
  every message that leaves with P's new incarnation carries the cleared counts.
* N's reorder window for P returns to 0. The cells waiting in it are freed and counted.
* P's partial packets at N are discarded and counted. Complete packets still leave.
* The outstanding credit of P's flows at N is written off, their grant counts return to 0 and their status
  becomes off. Grants that N's egress issued to P before the notice and has not yet handed to bcf_ctl are
  dropped, whether they wait in bcf_egr_credit's grant queue or are still on their way out of its banks,
  and bcf_ctl drops the one it is offered in the notice cycle. Their cells are part of the write-off, so
  no grant of P's older incarnation reaches the new one.
* Messages that N received in P's cells of the older incarnation and has not yet handed on to bcf_voq_ctl
  or bcf_egr_credit are dropped and counted in CTL:000E, or in CTL:0012 when they reach the age limit
  first. Those handed on before the notice are applied before the clearing above.

Picks toward a restarted peer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When N takes P's restart, bcf_ing_sched may hold offers of P's VOQs that bcf_voq_ctl no longer backs, and
picks toward P that were made from them. bcf_voq_ctl clears the balances without an eligibility event, so
the picker must forget these offers by itself. We cut every pick toward P that was made up to the cycle
of the restart notice, and no cell of such a pick may reach P's new incarnation or spend its credit.

* At the notice the picker drops every offer toward P. Until bcf_voq_ctl reports that P's restart steps
  are done, and every eligibility event queued before them has left, an event toward P is taken with an
  allowance of 0. A settling event still ends the VOQ's pick, and a withdrawal that finds no pick is
  still answered with a release.
* A cut pick is closed as if P were not ready. A job of the pick that has not started is issued with 0
  cells, and a job that runs stops after the row being read (ING:0033 and ING:0034 count these with the
  unready ones). The packets that the cut leaves in the queue are sent later under new credit, and a
  packet cut in the middle is discarded at P as a partial packet.
* The cells of a cut pick that are built after the notice carry P's new incarnation plus 2 as dst_inc
  and take no sequence number. P drops them as wrong incarnation without consuming credit, also when P
  came back at the incarnation we held.
* The job report of a cut pick carries 0 cells, with its bytes as usual. The pick spent credit of P's
  earlier incarnation, which the restart clears in any case, so the report takes nothing off the credit
  that P's new incarnation grants.
* P is not picked again until every cut pick has sent its job report. Picks toward P therefore never mix
  with cut ones, and P's sequence numbers start at 0 with the first cell of a pick made after the notice
  or of a multicast copy started after it.

For example, N holds offers of 12 cells for four of P's VOQs while P is not ready, and P restarts. The
offers are dropped at the notice, and events with the old allowances that arrive before the restart is
done set nothing. When P is ready again N sends it nothing until P's egress grants 4 cells to one VOQ,
and that VOQ then sends 4 cells. Had a pick of 200 cells been running toward P, held up by spray three
cells in, its rows after the notice would have left with P's incarnation plus 2 and its report would
carry 0 cells.

Multicast copies are not cut. A copy toward P that is running at the notice finishes with the
incarnation and sequence numbers it started with, and P drops its cells as wrong incarnation unless it
came back at the value we held.

bcf_egr_credit clears P's flows in 16 steps, one per port of P, each clearing the flows of that port in
all eight classes. It takes one step per cycle while its banks have room, starting in the cycle after the
notice. It takes no message in the notice cycle, and from the next cycle it takes the messages of other
peers as usual while the steps run. A message of P is taken in the cycle that clears its flows' row or
later, so it always applies to the cleared state. A message for a row not yet cleared brings that row's
step forward, and when both lanes offer messages of P for two different rows not yet cleared, the first
row is cleared and both lanes wait one cycle. A restart therefore stops the intake for at most two cycles
in a row and nine cycles in all, besides the stops of a full bank event queue (see Credit protocol). For
example, if P's new status vector reaches the lanes right behind the notice, two of its messages for ports
3 and 7 are offered together, port 3 is cleared and both lanes wait, and in the next cycle port 7 is
cleared and both messages are taken.

A second notice that arrives while another peer's flows are being cleared waits until that clearing
ends, and the messages of its peer wait with it at the head of their lanes. Both lanes then stop for up to
16 cycles for each clearing ahead. This needs restarts of two peers within 16 cycles of each other. No
grant is picked from the notice until 73 cycles after the last step of the last clearing, so that every
pick reads cleared rows.

Reordering
----------

Each source has a window of 1,024 sequence numbers over the shared store of 8,192 cells. The window starts
at 0 after reset and after a restart of the source. For a cell with sequence q and a window head h, let d
= (q - h) modulo 4,096:

============================  ============================================================================
d                             Outcome
============================  ============================================================================
0 to 1,023                    Stored in the window (a second cell for a full entry is a duplicate)
1,024 to 2,047                Beyond the window. The head skips until the cell fits, then it is stored
2,048 to 4,095                Stale, behind the head. Dropped and counted
============================  ============================================================================

The head entry is released as soon as it holds a cell, up to one cell per cycle, and the head moves on. A
missing head is skipped once the oldest cell waiting in the window has waited REORDER_TIMEOUT cycles, and
from then on every missing head is skipped at once for as long as that remains true. Several lost cells
therefore cost one timeout and not one each. The skip happens between REORDER_TIMEOUT and REORDER_TIMEOUT +
64 cycles after that arrival, because arrival times are kept coarse, and this holds while the release is
busy with the cells of other sources. Put another way, every missing entry behind the furthest waiting
cell that has waited REORDER_TIMEOUT is skipped. The gaps that a cut link leaves in a source's stream
therefore each wait one timeout from the first cell behind them, and never one timeout after another. A
cell beyond the window forces the same skip. Entries that hold cells are released in order and missing
ones are skipped until the cell fits. Each skipped entry is counted and raises IRQ_REORDER_SKIP.

A multicast cell goes into the window of its source like any other cell, because multicast and unicast
cells of a source share its sequence numbers. A multicast cell that finds MCAST_SHARE cells of the store
already holding multicast cells is recorded as an empty entry. A cell that finds no free store cell at all
(possible only for late cells) is recorded the same way. An empty entry is released like a cell that
carries nothing, so its sequence number is not waited for. Both are counted.

Two links can deliver cells of one source in the same cycle. They are taken in either order, and the
outcome is the same because only the sequence number places a cell.

Reassembly and transmit
-----------------------

bcf_egr_reasm follows every flow and multicast context through its released cells in order. A context
expects the vcount after the last one it saw and knows where the open packet ends. A packet is complete
when its last byte has arrived. It is then queued on its port and class.

A packet is discarded, counted and reported with IRQ_REASM_DISCARD when:

=====================  ==============================================================================
Reason                 Condition
=====================  ==============================================================================
gap                    A cell arrives with a vcount other than the expected one while a packet is
                       open
bad segment header     The mark is not 0xB5, the length is outside 64 to 9,216, the cell len is not a
                       multiple of 4, first_seg is neither 0xFF nor a multiple of 4 below len, or the
                       first segment header does not start where the open packet and its padding end
idle                   An open packet has gone IDLE_LIMIT counted cycles without a new cell
restart                The source restarted
=====================  ==============================================================================

After a discard the context picks up again at the next segment header. After a gap or a bad first_seg, that is
first_seg of the same cell (if first_seg itself is out of range, the whole cell is dropped). After any other
bad segment header it is first_seg of the next cell, and the rest of the current cell is dropped. A cell with
first_seg 0xFF that reaches a context that is not synchronized is dropped whole. After reset or a restart a
context starts unsynchronized in the same way and takes the vcount of the first cell it uses. A loss of
exactly a multiple of 256 cells of one VOQ leaves no vcount gap, and the segment header checks then catch most
cases.

A multicast packet is followed in the multicast context {source, class} of its cells, apart from every
unicast flow of the source, so a copy in progress never breaks a unicast packet of the same port and
class. It leaves on the port that its cells carry, which is the egress port that TUSER gave at the
source, so every node of the group sends the packet on that port number and on no other. It is queued
with the unicast packets of that port and class, leaves in order of completion like them and has
TUSER.mcast set.
A multicast packet makes no packet event toward bcf_egr_credit, and the store cells it frees are marked
as multicast, so the open packets and the store use of the unicast flows never count it. A copy that
was stopped at its source leaves a partial packet, and the next copy on its stream shows a vcount gap,
so the partial packet is discarded as a gap and the next copy is taken from its first_seg of 0. A copy
with an empty entry is discarded the same way.

The idle time of an open packet counts only while its flow has credit outstanding or its status at the
egress is off. A packet that waits for credit therefore keeps its cells however long it waits. For a
multicast context the idle time always counts. The check runs as a background scan, so a discard happens
between IDLE_LIMIT and IDLE_LIMIT + 8,192 cycles of counted idle time.

The transmitter sends complete packets on the egress stream. Within a port it serves classes by strict
priority, highest class number first, and within a class in order of completion. Ports take turns among
those with a complete packet and a bucket that is not negative. Each port bucket gains PORT_RATE per cycle,
holds at most 16 beats and is charged one beat (128 bytes) per beat sent, the last one included. A packet is
started only when its port's bucket is not negative, and its beats then follow without waiting for the
bucket. Strict priority applies to packets not yet chosen. The transmitter chooses ahead of the stream, and
a packet already chosen when TREADY falls still leaves ahead of a higher-class packet completed later. What
can be chosen ahead is bounded by the transmitter's queues: 4 packet descriptors, a ring of 16 cell pieces
and 4 beats of output. The stream moves at most one beat per cycle, so a port sending 64-byte packets
reaches at most 230 Gb/s and one sending 129-byte packets at most 232 Gb/s. Configured rates must allow for
this.

Spray
-----

bcf_spray takes one data cell and one control cell per cycle and never holds either back. The candidates for
a cell are the links that are set in LINK_MASK, are up, reach the cell's destination and have room in their
TX queue for the cell's class. A data cell goes to the candidate with the smallest byte deficit (ties go to
the lowest link number), taken from the first of three groups that is not empty:

1. candidates without XOFF for data whose data queue holds fewer than 11 cells (the fill line),
2. candidates without XOFF for data,
3. candidates under XOFF.

XOFF stops a link's transmitter but not its queue, so a queue under XOFF takes cells only when no other link
has room for them. The cell adds its length in bytes (16 x words) to its link's deficit. Control cells take
their candidates in turn, those without XOFF for control first, and add their bytes to the deficits too, so
the links are level in bytes of both kinds. After reset the turn starts at link (node number modulo 12), so
that nodes started together do not send their control cells for one destination over one plane. The turn is
kept per link. A link is marked when it takes a control cell, and a control cell goes to the first candidate
from the start link on that is not marked. When every candidate of a cell is marked, the marks of those
candidates are cleared and the cell goes to the first of them. Destinations whose candidates share no link
therefore keep separate turns. For example, in mesh mode with one peer on links 0 to 5 and another on links
6 to 11, control cells that alternate between the peers take links 0, 6, 1, 7, 2, 8 and so on. While a link
is down or out of the mask its deficit follows the smallest deficit among the links that are set in the mask
and up. A link that becomes a candidate again therefore starts level with the least loaded link, and it
neither takes a run of cells nor waits for the others to catch up. A link that comes up is used from the
second cycle after ``up`` rises. A cell with no candidate is dropped and counted. For data cells that
happens only when no link in the mask and up reaches the destination, or when the links changed while the
cell was on its way, because the queues are sized so that they never run full.

In mesh mode every link reaches the one peer at its far end, so the links form one group per peer and a
peer's cells are spread over its group only. Spray then keeps the deficits level within each group and
never compares the deficits of two groups, which drift apart when the peers get different loads. A link
that is down follows the smallest deficit of its group, and a link whose peer changes starts at the
smallest deficit of the other links of its new group.

Each link has a data queue of 129 cells and a control queue of 4 cells. Each link queue sends control cells
ahead of data cells at each cell boundary, and a due link-control word goes ahead of both. A control cell
that the link has not taken 96 cycles after it entered its queue is withdrawn and dropped, one per link and
cycle, and counted in LINK:0C0F. Without XOFF this does not happen, because a cell waits at most for the
cell in progress, a link-control word and three control cells ahead of it (66 cycles).

The mode sequencer's drain of a link (see Mode changes) waits until spray's two queues of the link are
empty, the cells in the pick and write stages included, and the cell the link took last has left its
port. Spray counts that cell's words itself, as the link sends them on the cycles after it takes the cell.

When a mode change flushes the TX queues of a link (step 3 of Mode changes), spray takes the link out of
the candidates and out of the ready and reach vectors, withdraws the cells it offers to the link and
drops one data and one control cell per cycle. Both queues are empty at most 131 cycles after the flush
request, and the link is used again from the next cycle. The dropped cells are counted in LINK:0C0E and
raise no interrupt of their own. A cell that the link had already started finishes.

The ready bit of destination d, ``ready_vec[d]``, is 1 when some link that is set in the mask, up, reaches d
and is not XOFF for data holds at most 2 data cells. It counts the cells that spray accepted up to two
cycles before. It also gates unicast admission and multicast copies, and it can be read in READY_LO and
READY_HI. In mesh mode the threshold is 16 cells and the fill line below is 25 cells, because a peer's
group of six links drains 0.375 cells per cycle while one job arrives at about 0.5, and at 2 cells a single
job to one peer would take its bit down and drop packets at the ingress. Every bound below holds for
these values in the same way, the late cells of a mesh group filling a link to at most 25 + 3 + 71 = 99
cells.

Control messages follow the reach bit instead, ``reach_vec[d]``, which is 1 when some link that is set in
the mask and up reaches d. It is registered like the ready bit and counts a link from the second cycle after
``up`` rises, when the link becomes a candidate, so a control cell sent on a set reach bit is dropped only
when the links change while it is on its way. The ready bit falls whenever every link toward d holds three
data cells, which happens many times a second at full load, and control messages gated by it were held until
they aged out, while a vector for every rise of it flooded the links.

bcf_ing_sched checks the bit before every cell of a job and ends the job at the next row boundary once it
has fallen. The data queues are sized from two bounds on the cells between that check and spray's input:

* A cell that passed the check in cycle t is accepted by spray no later than as the 6th data cell accepted
  after cycle t, because the packer holds at most 6 cells.
* From the first cycle in which ``ready_vec[d]`` is 0, spray accepts at most 17 more data cells for d: the
  6 the packer may hold, one for the open cell of the job being packed, and the 10 that the issue stage
  lets bcf_ing_buf read ahead for one destination.
* However many bits fall in one cycle, spray accepts at most 71 more data cells for all of those
  destinations together: the 6 in the packer, the open cell, and 4 rows for each of the 16 jobs that the
  issue stage can have in flight, which are the rows bcf_ing_buf may have read before the stop reached it.

On top of these come at most three cells that the bit the scheduler read had not yet counted. A cell that
passed the check therefore finds a link without XOFF that holds at most 2 + 3 + 5 = 10 cells, below the fill
line, unless that link went under XOFF meanwhile, in which case the cell takes room past the fill line. The
other destinations' cells stop at the fill line. When the bits of several destinations fall together
because the one link they share filled up or went under XOFF, their late cells can all land on that link,
which then holds at most 11 + 3 + 71 = 85 cells. The queues are deeper than that because the 128-row
register file behind each one costs the same at any depth above 32. A data cell thus always finds room, and
a data cell is dropped only when no link in the mask and up reaches its destination. A long XOFF on the
only link toward one node keeps that node's cells in its queue while the other nodes' cells go on at their
own rate.

Links
-----

Transmit
~~~~~~~~

A link sends its queued cells word by word. It inserts a link-control word when its XOFF state changes
and at least every KEEPALIVE_INTERVAL cycles, at the first word boundary after KEEPALIVE_INTERVAL - 32 cycles
since the previous one started. A link that has received XOFF for a class starts no new cell of that class
later than 4 cycles after the link-control word arrived. The cell in progress always finishes, and
link-control words are never held back by XOFF.

A link sends link-control words whether or not it is up, set in the mask or enabled, as soon as NODE_CFG has
been written. Cells are sent only while ENABLE is 1 and the link is up and in the mask.

Receive
~~~~~~~

The receiver frames words by ``rx_start`` and the header. A word with ``rx_start`` set begins a cell if its
kind is 0 or 1, and a link-control word if its kind is 2. A cell then takes 1 + ceil(len/16) words. A word
that follows the header of a cell belongs to it. A cell is discarded and counted as follows:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Counted as
   * - kind 3, len 0 or len above 240 in a word with ``rx_start``
     - framing error, and words are skipped until the next ``rx_start``
   * - words without ``rx_start`` outside a cell
     - framing error, one per run of such words
   * - a cycle without a valid word inside a cell
     - cut short
   * - ``rx_start`` inside a cell
     - cut short, and the new word starts the next cell
   * - ``rx_pcs_ok`` low inside a cell
     - cut short
   * - CRC mismatch
     - cell CRC error, or link-control word CRC error

A run of words without ``rx_start`` ends at the next word with ``rx_start``. Such words that follow a
cut-short cell or a bad start word belong to that error and are skipped without a count of their own, and
so are the words that arrive before the first ``rx_start`` after a reset. For example, a good link-control
word followed by eight words without ``rx_start`` gives one framing error, and a cell cut short by
``rx_pcs_ok`` whose last words then arrive with ``rx_pcs_ok`` high gives one cut-short count and nothing
else.

A good cell goes to the RX FIFO of its class, data or control. Every good cell is accepted whether the link
is up or not. A link raises XOFF for data at a FIFO threshold that leaves room for the round trip. It never
raises XOFF for control, because held control would arrive after the control delivery bound. A control
cell that bcf_ctl has not taken 64 cycles after its commit into the FIFO is dropped and counted in
LINK:l0E, the cell on offer to bcf_ctl included, which is then withdrawn. No
cell is lost as long as no cell of that class starts on ``rx_data`` later than 60 cycles after our
link-control word with XOFF set left ``tx_data``. That covers a partner that reacts within 4 cycles, as
an adapter does, behind 28 cycles of wire and PCS latency each way. The threshold is 96 words of free
room, and a link partner with a longer round trip needs a larger one. A cell that finds its FIFO full
anyway is dropped and counted.

Keepalive and reachability
~~~~~~~~~~~~~~~~~~~~~~~~~~

A link is down after reset. Good words are the words of link-control words and of cells that pass their CRC.
The link comes up at a good link-control word once at least LINK_UP_WORDS good words have arrived with no
error in between, that link-control word included. A CRC error, a framing error or a keepalive interval
without a good link-control word starts the count again. The link goes down after three keepalive intervals
in a row without a good link-control word, between 3 x KEEPALIVE_INTERVAL and 3 x KEEPALIVE_INTERVAL + 16
cycles after the last one. A peer that sends one at least every KEEPALIVE_INTERVAL cycles thus survives two
lost words in a row, and the third takes the link down. Coming up raises IRQ_LINK_UP and going down raises
IRQ_LINK_DOWN.

Reachability follows every good link-control word. In fabric mode it is the ``reach`` field of the latest
word with reach_valid set. In mesh mode it is the single node of the latest word from an adapter, so links
group themselves per peer. A link that goes down loses its reachability, and both modes clear it when the
mode changes, so it is learned again from the next word.

When a link goes down, the cells in its TX queues are dropped and counted. The cell in transmission
finishes. The link's reachability is cleared, the ready and reach vectors follow, and the node sends status
vectors to every reachable node.

Mesh mode
~~~~~~~~~

In mesh mode (``mode`` 1 in MODE) two or three adapters are joined directly, without fabric elements. Each
link is wired in both directions to one link of one peer adapter, and the links toward one peer form that
peer's group. Spray spreads a peer's data cells over its group by byte deficit and rotates its control
cells over the same links, exactly as in fabric mode but with the deficits of each group kept level by
themselves. A peer's share of the payload rate follows its share of the links, so a peer with six links
gets 324 Gb/s of cell payload.

The split of the 12 links among the peers is free, and each adapter learns it from the link-control
words. Nothing is configured per link. For three adapters (nodes 0, 1 and 2) a testbench can wire them as
follows, and with two adapters all 12 links go to the one peer.

=============  ==================  ==================
Node 0 links   Far end             Far-end links
=============  ==================  ==================
0 to 5         node 1              0 to 5
6 to 11        node 2              0 to 5
=============  ==================  ==================

Links 6 to 11 of node 1 then go to links 6 to 11 of node 2. A link must not be looped back to its own
adapter, since its words would make the adapter reach itself.

Everything on a link works as in fabric mode, so a testbench model of a peer adapter must behave like an
adapter on each of its links:

* send link-control words with sender 0, its own node, reach_valid 0, reach 0 and a correct CRC, at least
  every KEEPALIVE_INTERVAL cycles and whenever its XOFF state changes;
* raise XOFF for a class by the rule of Receive, and stop starting cells of a class within 4 cycles of an
  XOFF word from us, with at most 28 cycles of wire and PCS latency each way;
* send cells with our node as dst, its own node as src, its own incarnation and sequence numbers per
  destination, and take our cells as a remote adapter does in fabric mode.

A link comes up as in Keepalive and reachability, after LINK_UP_WORDS good words and a good link-control
word. Its reachability is then the node of the latest good link-control word from an adapter, one bit in
the reach gauge (LINK index 0x80). A word from a fabric element gives no reachability in mesh mode, and a
change of mode clears the reachability of every link until its next word arrives. A link whose words
name another node moves to that node's group and starts at the smallest deficit of its new group's
other links. A link that goes down leaves its group, and the group goes on with the links it has left.

``ready_vec`` and ``reach_vec`` therefore have bits only for the peers, and a peer's ready bit uses the
mesh threshold of the Spray section (16 cells on some link of its group). A packet for any other node is
dropped at the ingress as an unready destination, and a multicast copy for a node that is not a peer is
dropped as under Multicast. Cells and messages keep their formats, and sequence numbers, incarnations,
credit, refresh vectors and reordering work per pair of adapters as in fabric mode. An adapter never
forwards a cell. A cell that arrives for another node is dropped and counted like one misrouted by a
fabric element.

A testbench enters mesh mode after NODE_CFG by writing ``mode`` 1 into MODE_SHADOW and setting
MODE_CTRL.REQUEST, then waits for MODE_CTRL.BUSY to clear and for LINK_UP and the READY bits of the peers
before it sends traffic. It can check the following:

* every data and control cell for a peer leaves on a link of that peer's group;
* within each group the bytes of data and control cells sent per link stay within two cells (512 bytes)
  of each other over any stretch of steady traffic;
* nothing is sent to a node that is not a peer, and no cell is lost while the XOFF rules are kept;
* every packet is delivered once and in order per source, port and class.

Mode changes
------------

Software writes new values into MODE_SHADOW and LINK_MASK_SHADOW and sets MODE_CTRL.REQUEST. The mode
sequencer in bcf_regs then runs these steps, with MODE_CTRL.BUSY set throughout:

1. Close. Admission closes for the classes of the affected queues from the cycle after the REQUEST write,
   and their packets are dropped as closed (ING:0005). Spray stops using links that leave the mask,
   and from here LINK_MASK reads the links still in use (the old mask ANDed with the new one).
2. Drain. The sequencer waits until bcf_ing_buf holds no buffer of an affected class and the TX queues of
   the affected links are empty. Closed VOQs still take grants, since they drain only with credit.
3. Flush. If they are not empty after DRAIN_TIMEOUT cycles, MODE_CTRL.FLUSHED is set and what is left is
   discarded and counted. The TX queues of the affected links are emptied (LINK:0C0E). bcf_voq_ctl clears
   the backlog of the affected VOQs and returns their balances (see Returns, write-off and late cells for
   a VOQ that a pick holds), and the multicast engine drops its
   descriptors of the affected classes. Once both have finished, bcf_ing_buf frees every packet still
   queued in those classes (ING:0100). A multicast packet admitted before the close that reaches its
   queue after the engine's flush is not handed to the engine, and this flush frees it.
4. Apply. All new values take effect together in one cycle. After a change of mode, ``ready_vec`` and
   ``reach_vec`` read 0 from the next cycle until the links learn their reachability again, so a packet
   that starts after this step is admitted only for a node that the new mode reaches.
5. Reopen. Admission reopens in the next cycle, BUSY clears and IRQ_MODE_DONE is raised once.

==========================  ======================================================================================
Change                      Affected
==========================  ======================================================================================
classes8 from 1 to 0        VOQs and multicast queues of classes 4 to 7, which stay disabled afterwards
classes8 from 0 to 1        nothing to drain
credit                      nothing to drain, new grant size from the apply step
link_mask                   TX queues of links that leave the mask
mode                        every queue and every TX queue, and reachability is learned again
==========================  ======================================================================================

A request that affects nothing goes straight to the apply step, so BUSY is set for one cycle. A change of
mode keeps every link in use during the drain, because the VOQs drain through them and the credit protocol
needs its control cells. Its TX queues count as drained at the first cycle in which all of them are empty
together.

The class count only concerns the ingress. The egress keeps serving all 8 classes. A grant that arrives for
a flushed or disabled VOQ is dropped and counted (ING:0201) and is not added to the received count, so the
egress writes it off as lost and its credit stays accounted for. A VOQ counts as flushed from the flush
until its next enqueue. REORDER_TIMEOUT and every other register take effect at once, without the
sequencer.

Close, drain and flush at the ingress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer closes queues at bcf_ing_seg with two class masks, one for the unicast VOQs and one for the
multicast queues, so a change of class count sets bits 4 to 7 of both and a change of mode sets all of
them. A packet whose queue is closed at its first beat is dropped as closed (reason 4, ING:0005). Packets
admitted before the close are still written and enqueued, and they belong to the drain.

bcf_ing_buf tells the sequencer, for each class, when it holds no buffer of that class and no admitted
packet of the class is still on its way in (``classes_empty``). The bit counts the VOQs and the multicast
queue of the class together, and a buffer being freed in the background still counts. A drain of classes
ends as soon as every affected class reads empty, so it waits for DRAIN_TIMEOUT only when packets are
held, for example while ENABLE is 0.

The flush request names classes (``bcf_voq_flush_t``). bcf_ing_buf first waits until no admitted packet of
those classes is on its way in. It then steps through the VOQs of the classes, node by node, and after them
through their multicast queues, one queue per cycle in which the queue's pointer bank has nothing else
to do. A queue that holds packets is emptied at once, and its packets, a partly sent head packet
included, are added to ING:0100. Its chain of buffers is parked in the queue's pointer row, so the queue
can take new packets right away. A queue that a pick holds open is passed over and marked as owed, and
the walk is repeated while a pass has met an open queue, three passes at most. ``flush_done`` is raised
for one cycle after the last pass. A pass over four classes of 8,192 VOQs is 4,100 ops, at most one a
cycle.

The pick of an owed queue reads the rows it was granted. When it closes the queue, whatever it left is
flushed at once, a partly sent packet included. Those packets are added to ING:0100, and their chain is
freed in the background like a parked one. A pick that closes between two passes is handled the same way, and
the next pass finds its queue empty. Until its close an owed queue refuses every new packet as admission
refused (reason 7), also after admission has reopened, so that nothing new is queued behind the packets
that are to be flushed. Its buffers count as used until they are free.

A pick can stay open for as long as its rows cannot leave, for example while ENABLE is 0 or every link
is under XOFF. The flush never waits for a pick beyond the third pass, so a stalled fabric cannot hold
up a mode change, and the queue's packets are flushed whenever the pick ends, later than the change.
This also covers a class that the change disables, whose packets could not be sent later because grants
for the class are dropped. bcf_voq_ctl has cleared the VOQ's backlog by then, so the pick's job report
takes the backlog below 0, which is held at 0 and counted in ING:0209.

The pick keeps the credit it was offered. bcf_voq_ctl withdraws the offer at the flush and returns the
VOQ's balance only after the pick's job report, less the cells that the report takes off (see Returns,
write-off and late cells). The cells the pick sends after the flush are therefore covered, and the egress
counts no excess return and no late cell for them.

For example, with ENABLE at 0 a pick of 10 cells holds a VOQ of class 5 with 8 packets and a balance of
16 cells open through a change of classes8 to 0. Once ENABLE is set again the pick sends its 10 cells, say
the first 2 packets and part of the third, and at its close the other 6 packets are added to ING:0100.
No packet of that VOQ is left queued and none of its buffers stays used. Nothing is returned before the
pick's report, and then the VOQ returns 6 cells.

After ``flush_done`` a last pass hands the parked chains to the dequeue engine, which frees each one
between picks in the way it frees cut packets. The buffers count as used, and against their class, until
they are free, so ``classes_empty`` rises only then. This pass waits for the dequeue engine, and the next
flush request is taken only when it has ended.

The queues must be closed before the flush is requested, because a packet admitted after its queue has
been passed stays queued. The multicast queues of a class may be flushed only once the replication
engine has reported its own flush done (see Multicast), so bcf_top sends the request to bcf_ing_buf
after that report.

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 18 36

   * - Unit
     - Port
     - Dir
     - Type
     - Meaning
   * - bcf_ing_seg
     - ``close_voq``
     - in
     - ``[CLASSES-1:0]``
     - Unicast VOQs of class c are closed while bit c is set
   * - bcf_ing_seg
     - ``close_mcast``
     - in
     - ``[CLASSES-1:0]``
     - The multicast queue of class c is closed while bit c is set
   * - bcf_ing_buf
     - ``flush_valid``, ``flush_ready``
     - in, out
     - 1 each
     - Flush request, taken when both are high. Ready is low from a request until the parked chains
       have all been handed out
   * - bcf_ing_buf
     - ``flush``
     - in
     - ``bcf_voq_flush_t``
     - Classes whose VOQs and multicast queues are flushed
   * - bcf_ing_buf
     - ``flush_done``
     - out
     - 1
     - One-cycle pulse after the last marking pass
   * - bcf_ing_buf
     - ``classes_empty``
     - out
     - ``[CLASSES-1:0]``
     - Bit c is set while no buffer of class c is held and no admitted packet of class c is on its way in

Errors
------

Each error drops what the table shows and counts it. Counters are named as table:index (hexadecimal), and
the tables are listed under Tables and counters.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Event
     - Dropped
     - Counter
     - Interrupt
   * - Ingress packet dropped, each reason
     - the packet
     - ING:0002 to ING:0009
     - IRQ_DROP
   * - Multicast copy to a node that is unready or not yet known
     - the copy
     - ING:0302
     - IRQ_DROP
   * - Multicast packet with an empty group
     - the packet
     - ING:0303
     - IRQ_DROP
   * - Grant for a flushed or disabled VOQ
     - the grant
     - ING:0201
     - IRQ_DROP
   * - Data or control cell with no spray candidate
     - the cell
     - LINK:0C00, LINK:0C01
     - IRQ_DROP
   * - Cell CRC error, link-control word CRC error
     - the word or cell
     - LINK:l06, LINK:l07
     - IRQ_CRC_ERROR
   * - Cut-short cell, framing error
     - the cell or words
     - LINK:l08, LINK:l09
     - IRQ_CRC_ERROR
   * - RX FIFO full
     - the cell
     - LINK:l0A
     - IRQ_DROP
   * - Link down
     - the link's TX queues
     - LINK:l0B, LINK:0C0C, LINK:0C0D
     - IRQ_LINK_DOWN
   * - Control cell with a stale incarnation
     - the cell
     - CTL:0007
     - IRQ_DROP
   * - Control cell with a wrong dst_inc
     - its messages
     - CTL:0008
     - IRQ_DROP
   * - Control cell for another node, bad control length
     - the cell
     - CTL:0009, CTL:000A
     - IRQ_DROP
   * - Malformed message, gather buffer full, message unsent after 512 cycles
     - the message
     - CTL:000B, CTL:000C, CTL:0010
     - IRQ_DROP
   * - Received message with both lanes of its kind full, or not handed on within 32 cycles
     - the message
     - CTL:0011, CTL:0012
     - IRQ_DROP
   * - Control cell not taken from the control RX FIFO within 64 cycles of its commit
     - the cell
     - LINK:l0E
     - IRQ_DROP
   * - Control cell not taken from spray's control queue within 96 cycles
     - the cell
     - LINK:0C0F
     - IRQ_DROP
   * - Peer restart
     - see Incarnations and restart
     - CTL:000D, CTL:000E, ING:0203, ING:020F, EGR:000B, EGR:0106, EGR:0205
     - IRQ_PEER_RESTART, and IRQ_REASM_DISCARD for a packet discarded (EGR:0106)
   * - Data cell with a wrong incarnation, for another node, or from a source out of range (when several
       apply, only the first of other node, out of range, incarnation is counted)
     - the cell, no credit consumed
     - EGR:0001 to EGR:0003
     - IRQ_DROP
   * - Stale or duplicate data cell
     - the cell
     - EGR:0004, EGR:0005
     - IRQ_DROP
   * - Window entry skipped on timeout or by a cell beyond the window
     - the entry
     - EGR:0007, EGR:0008
     - IRQ_REORDER_SKIP
   * - Multicast share full, store full
     - the cell, as an empty entry
     - EGR:0009, EGR:000A
     - IRQ_DROP
   * - Reassembly discard (gap, bad segment header, idle)
     - the packet
     - EGR:0103 to EGR:0105
     - IRQ_REASM_DISCARD
   * - Lost grant, backstop write-off
     - the credit
     - EGR:0201, EGR:0202, PORT_CREDIT written off
     - IRQ_CREDIT_LOST
   * - Late cell, excess return
     - nothing
     - PORT_CREDIT late, EGR:0204
     - IRQ_CREDIT_LOST
   * - Packets and cells flushed by a mode change
     - the packets and cells
     - ING:0100, LINK:0C0E
     - IRQ_MODE_DONE
   * - Cells received while ENABLE is 0
     - the cell
     - CTL:000F, EGR:0006
     - none

Here l is the link number in hexadecimal, so LINK:l06 of link 10 is index 0x0A06.

Concurrent events
-----------------

Where two events meet on one address or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - A W1C write of an IRQ_CAUSE bit and a new event of that cause in the same cycle
     - The bit stays set.
   * - An APB write to a register the core updates in the same cycle (MODE_CTRL.REQUEST as BUSY clears,
       TBL_CMD.GO as BUSY clears)
     - The write is judged against the value in the core cycle it lands in. It is taken if BUSY is 0 then,
       and answers PSLVERR otherwise.
   * - A write to MODE_SHADOW or LINK_MASK_SHADOW while BUSY is set
     - PSLVERR, nothing changes.
   * - A write to NODE_CFG after the first one since reset
     - PSLVERR, nothing changes.
   * - A write to a TBL register while TBL_CMD.BUSY is set
     - PSLVERR, nothing changes.
   * - A counter incremented in the cycle it is read
     - The read returns either value. The increment is never lost.
   * - A register changed while the core uses it (REORDER_TIMEOUT while cells wait, a port rate)
     - The new value applies from the next cycle to everything, the cells already waiting included.
   * - A GROUPS write while the group is being replicated
     - Each packet uses the mask it read, old or new, for all of its copies.
   * - A mode-change flush of a queue that a pick holds open
     - The pick reads the rows it was granted, and what it leaves is flushed when it closes the queue,
       however long after the change that is. Until then the queue refuses new packets. Every packet is
       either sent or counted in ING:0100, never both, and no buffer stays used once the pick has ended.
       The VOQ's balance is returned after the pick's report, less the cells the pick sent.
   * - A withdrawal of a VOQ's offer and a pick of that VOQ in the same cycle
     - The pick's job report answers the withdrawal, and no release is sent.
   * - A grant and a flush for one VOQ
     - The order is free. Either the grant is applied and returned by the flush, or it is dropped and
       counted. Conservation holds both ways.
   * - Enqueue into a queue in the cycle its last job ends
     - The packet is queued and sent later, in order. Nothing is lost.
   * - Enqueue, grant and job report on one VOQ in one cycle
     - Applied in some order, one at a time. The result does not depend on the order.
   * - A restart of P while a pick toward P runs or waits
     - The pick is cut (see Picks toward a restarted peer). Its cells after the notice carry P's
       incarnation plus 2 and no sequence number, and its report carries 0 cells. A multicast copy
       finishes with its old incarnation and sequence numbers.
   * - A restart of P and a data cell from P in one cycle
     - The order is free. The cell is accepted only if it matches the incarnation in force when it is
       checked.
   * - Two control cells from one peer in one cycle, one of them a restart
     - The order is free. The older cell's messages are applied before the restart or dropped after it.
   * - Two links deliver cells of one source in one cycle
     - The order is free and the outcome the same.
   * - A reorder skip and the arrival of the missing cell
     - The cell is either stored and released, or arrives after the skip and is dropped as stale. It is
       never both.
   * - The idle limit of an open packet and the arrival of its next cell
     - Either the packet continues, or it is discarded and the cell is parsed from first_seg.
   * - A return and a lost-grant or backstop write-off of one flow
     - Applied one after the other. The outstanding never goes below 0, and the excess counts as an excess
       return.
   * - A status message and a vector entry for one flow
     - The one applied last wins. A wrong status lasts at most REFRESH_PERIOD plus one walk lap plus the
       control latency.
   * - A link going down as spray places a cell on it
     - The cell is counted once, either as dropped at link down or as having no candidate.
   * - An XOFF change in the middle of a TX cell
     - The cell finishes. XOFF applies from the next cell boundary.
   * - Core reset during an APB access to a core register
     - The access ends with PSLVERR.

Registers
---------

Registers are 32 bits wide. Fields not listed read as 0 and ignore writes. ID and BRIDGE are in the APB
domain and readable during a core reset. Every other register is in the core domain. The field names in
the last column are those of ``bcf_csr_t``. DRAIN_TIMEOUT and the control registers serve bcf_regs itself
and have no field there.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x0000
     - ID
     - RO
     - [31:16] block 0xBCF0, [15:0] version 0x0100
   * - 0x0004
     - BRIDGE
     - RO
     - [0] CORE_READY
   * - 0x0010
     - NODE_CFG
     - RW once
     - [5:0] ``node`` (0), [9:8] ``incarnation`` (0)
   * - 0x0014
     - STATUS
     - RO
     - [0] INIT_DONE, [1] CONFIGURED
   * - 0x0018
     - CTRL
     - RW
     - [0] ``enable`` (1)
   * - 0x0020
     - MODE
     - RO
     - Active values: [0] ``mode`` (0 fabric), [1] ``classes8`` (1), [3:2] ``credit`` (1, 2 KB)
   * - 0x0024
     - MODE_SHADOW
     - RW
     - Same fields as MODE, same reset values
   * - 0x0028
     - LINK_MASK
     - RO
     - Active value: [11:0] ``link_mask`` (0xFFF)
   * - 0x002C
     - LINK_MASK_SHADOW
     - RW
     - [11:0] (0xFFF)
   * - 0x0030
     - MODE_CTRL
     - mixed
     - [0] REQUEST (W1S, reads 0), [8] BUSY (RO), [9] FLUSHED (RO, last change flushed)
   * - 0x0034
     - DRAIN_TIMEOUT
     - RW
     - [31:0] cycles (262,144)
   * - 0x0040
     - REORDER_TIMEOUT
     - RW
     - [15:0] ``reorder_timeout``, cycles (2,048)
   * - 0x0044
     - KEEPALIVE_INTERVAL
     - RW
     - [15:0] ``keepalive_interval``, cycles (64)
   * - 0x0048
     - LINK_UP_WORDS
     - RW
     - [7:0] ``link_up_words`` (3)
   * - 0x004C
     - GATHER_WAIT
     - RW
     - [11:0] ``gather_wait``, cycles (64)
   * - 0x0050
     - REFRESH_PERIOD
     - RW
     - [15:0] ``refresh_period``, cycles (16,384)
   * - 0x0054
     - SLOW_THRESHOLD
     - RW
     - [8:0] ``slow_threshold``, cells (16)
   * - 0x0058
     - AGE_LIMIT
     - RW
     - [19:0] ``age_limit``, cycles (65,536)
   * - 0x005C
     - WRITEOFF_LIMIT
     - RW
     - [19:0] ``writeoff_limit``, cycles (524,288)
   * - 0x0060
     - CONTROL_BOUND
     - RW
     - [15:0] ``control_bound``, cycles (5,120)
   * - 0x0064
     - FLOW_LIMIT
     - RW
     - [9:0] ``flow_limit``, cells (1,023)
   * - 0x0068
     - IDLE_LIMIT
     - RW
     - [19:0] ``idle_limit``, cycles (131,072)
   * - 0x006C
     - VOQ_CAP
     - RW
     - [14:0] ``voq_cap``, buffers (8,192)
   * - 0x0080 + 4c
     - GUARANTEED[c]
     - RW
     - [14:0] ``guaranteed[c]``, buffers (256)
   * - 0x00A0 + 16c + 4dp
     - SHARED_THRESHOLD[c][dp]
     - RW
     - [14:0] ``shared_threshold[c][dp]``, buffers (dp 0 to 3: 24,576, 20,480, 16,384, 12,288)
   * - 0x0120 + 4p
     - PORT_RATE[p]
     - RW
     - [15:0] ``port_rate[p]``, rate units (0xFFFF)
   * - 0x0160 + 4p
     - PORT_SHARE[p]
     - RW
     - [12:0] ``port_share[p]``, store cells (2,048)
   * - 0x01A0 + 4c
     - CLASS_WEIGHT[c]
     - RW
     - [7:0] ``class_weight[c]`` (1)
   * - 0x01C0
     - CLASS_STRICT
     - RW
     - [7:0] ``class_strict``, one bit per class (0)
   * - 0x01C4
     - MCAST_SHARE
     - RW
     - [12:0] ``mcast_share``, store cells (1,024)
   * - 0x01E0 + 4c
     - MCAST_RATE[c]
     - RW
     - [15:0] ``mcast_rate[c]``, rate units (4,096)
   * - 0x0200
     - IRQ_CAUSE
     - W1C
     - [8:0] one bit per cause (0)
   * - 0x0204
     - IRQ_ENABLE
     - RW
     - [8:0] (0)
   * - 0x0208
     - IRQ_STATUS
     - RO
     - [8:0] IRQ_CAUSE and IRQ_ENABLE
   * - 0x0210
     - LINK_UP
     - RO
     - [11:0] link is up
   * - 0x0214
     - LINK_XOFF
     - RO
     - [11:0] peer sent XOFF for data, [27:16] peer sent XOFF for control
   * - 0x0218
     - READY_LO
     - RO
     - ``ready_vec[31:0]``
   * - 0x021C
     - READY_HI
     - RO
     - ``ready_vec[63:32]``
   * - 0x0300
     - TBL_ID
     - RW
     - [7:0] table id (0)
   * - 0x0304
     - TBL_INDEX
     - RW
     - [15:0] entry index (0)
   * - 0x0308
     - TBL_DATA_LO
     - RW
     - Entry bits [31:0]
   * - 0x030C
     - TBL_DATA_HI
     - RW
     - Entry bits [63:32]
   * - 0x0310
     - TBL_CMD
     - mixed
     - [0] GO (W1S, reads 0), [1] WRITE (RW), [8] BUSY (RO), [9] ERROR (RO)

Here c is a class (0 to 7), dp a drop precedence (0 to 3) and p a port (0 to 15). A rate unit is 1/65,536
of one 128-byte beat per cycle, about 7.03 Mb/s, so 14,222 is 100 Gb/s and 56,889 is 400 Gb/s. Buckets
keep fractions of this unit. The mode field encodings are those of ``bcf_mode_e`` and ``bcf_credit_e``,
and credit value 3 is read back as written but acts as 2 KB.

With the reset values a node runs 8 classes in fabric mode over all 12 links with 2 KB credit, unpaced
ports and a 2,048-cell share per port. The first write to NODE_CFG sets the node and incarnation, sets
STATUS.CONFIGURED and starts the links. Node and incarnation cannot change again until the next core reset.
Clearing ENABLE pauses the node. TREADY falls at a packet boundary, no data or control cell is started,
link-control words continue and received cells are counted and dropped. Setting it again resumes with the
state kept.

Interrupts
~~~~~~~~~~

A cause bit is set by its event and cleared by writing 1 to it. ``irq`` is high while any bit of
IRQ_STATUS is set.

===  ==================  =========================================================================
Bit  Cause               Event
===  ==================  =========================================================================
0    IRQ_LINK_DOWN       A link went down
1    IRQ_LINK_UP         A link came up
2    IRQ_MODE_DONE       A mode change finished
3    IRQ_CRC_ERROR       A CRC error, cut-short cell or framing error on a link
4    IRQ_DROP            A counted drop not covered by another cause
5    IRQ_REORDER_SKIP    A reorder window entry was skipped
6    IRQ_REASM_DISCARD   A partial packet was discarded
7    IRQ_PEER_RESTART    A peer restarted
8    IRQ_CREDIT_LOST     Credit was written off as lost or by the backstop, or a late cell or an
                         excess return arrived
===  ==================  =========================================================================

Table access
~~~~~~~~~~~~

Counters and tables are read through one indirect port. Software writes TBL_ID and TBL_INDEX (and
TBL_DATA_LO and TBL_DATA_HI for a write) and then TBL_CMD with GO set and WRITE chosen. BUSY stays set until
the owning unit answers, within 16 core cycles plus the crossing. A read leaves the 64-bit entry in
TBL_DATA_LO and TBL_DATA_HI, captured in one core cycle, so a 32-bit counter never tears. ERROR is set when
the table id or index does not exist, when the entry is read-only and WRITE was set, or when no answer came
within 64 cycles. The data then reads 0.

The five credit values of a port must be read at one instant to check conservation. A write of any value
to index 0xFFFF of PORT_CREDIT copies all of them, for all ports, into a snapshot in one cycle. Reads with
index bit 15 set return the snapshot.

Tables and counters
-------------------

Counters are 32 bits, wrap, sit in bits [31:0] of the entry and cannot be written. Gauges are current
values. The owning unit of each index range is named so that bcf_regs can route the request.

ING (0x01)
~~~~~~~~~~

=======  ==============  ==================================================================
Index    Owner           Content
=======  ==============  ==================================================================
0x0000   bcf_ing_seg     Packets accepted at the first beat, also those dropped later
0x0001   bcf_ing_seg     Bytes of the packets in 0x0000
0x0002   bcf_ing_seg     Dropped: bad destination
0x0003   bcf_ing_seg     Dropped: bad class
0x0004   bcf_ing_seg     Dropped: unready destination
0x0005   bcf_ing_seg     Dropped: closed
0x0006   bcf_ing_seg     Dropped: bad keep
0x0007   bcf_ing_seg     Dropped: bad length
0x0008   bcf_ing_seg     Dropped: admission refused
0x0009   bcf_ing_seg     Dropped: buffer cut
0x0030   bcf_ing_sched   Data cells sent, unicast and multicast
0x0031   bcf_ing_sched   VOQ picks
0x0032   bcf_ing_sched   Dequeue jobs started
0x0033   bcf_ing_sched   Jobs stopped early: destination unready or restarted
0x0034   bcf_ing_sched   Picks dropped before their first job: destination unready or restarted
0x0035   bcf_ing_sched   Job reports sent to bcf_voq_ctl
0x0100   bcf_ing_buf     Packets flushed by a mode change
0x0101   bcf_ing_buf     Gauge: free buffers in [15:0], used buffers in [47:32], same cycle
0x0200   bcf_voq_ctl     Grant cells accepted
0x0201   bcf_voq_ctl     Grants dropped: VOQ flushed or disabled
0x0202   bcf_voq_ctl     Cells returned
0x0203   bcf_voq_ctl     Balance cells cleared at peer restarts
0x0204   bcf_voq_ctl     Status messages sent
0x0205   bcf_voq_ctl     Vector messages sent
0x0206   bcf_voq_ctl     Grants dropped: not a grant, or VOQ outside the build
0x0207   bcf_voq_ctl     Events dropped: queue outside the build, or a bank's event queue full
0x0208   bcf_voq_ctl     Events that would take a balance below 0 (balance held at 0)
0x0209   bcf_voq_ctl     Events that would take a backlog below 0 (backlog held at 0)
0x020A   bcf_voq_ctl     Status messages deferred to the resend queue
0x020B   bcf_voq_ctl     Eligibility events deferred to the retry queue
0x020C   bcf_voq_ctl     Eligibility events sent to bcf_ing_sched
0x020D   bcf_voq_ctl     Messages discarded: node not reachable
0x020E   bcf_voq_ctl     Return cells discarded: node not reachable
0x020F   bcf_voq_ctl     Messages discarded: read before the peer's restart step
0x0300   bcf_ing_sched   Unicast data cells sent
0x0301   bcf_ing_sched   Multicast data cells sent
0x0302   bcf_ing_sched   Multicast copies dropped: node unready or not yet known
0x0303   bcf_ing_sched   Multicast packets with an empty group
=======  ==============  ==================================================================

Used plus free buffers always equal the buffer count, a buffer being freed in the background counting as
used.

VOQ_STATE (0x02)
~~~~~~~~~~~~~~~~

Read-only, owned by bcf_voq_ctl, indexed by queue number (multicast queues at 0x2000 + class).

=========  ==================================================================
Bits       Content
=========  ==================================================================
[23:0]     Backlog in bytes, 4 per packet included
[33:24]    Balance in cells
[35:34]    Status
[45:36]    Received count
[46]       Over VOQ_CAP
[47]       Closed or disabled
[62:48]    Buffers held
=========  ==================================================================

Buffers held is bcf_ing_buf's count for the queue, one per beat of each packet queued, which admission
compares with VOQ_CAP. Bit 46 is set while that count is above VOQ_CAP, and the field saturates at
32,767. The buffers that a pick reads count until the pick has ended.

GROUPS (0x03)
~~~~~~~~~~~~~

Read and write, owned by bcf_ing_sched, indexed by group (0 to 4,095). Bit n of the 64-bit entry puts node n
in the group. Every group is empty after a core reset. The table is cleared in the first 4,096 cycles after
the reset, and an access during the clear answers ERROR. The clear ends before STATUS.INIT_DONE rises.

LINK (0x04)
~~~~~~~~~~~

The index is link x 256 + k for links 0 to 11, owned by that bcf_link, and 0x0C00 + k for bcf_spray.

=======  ================================================================================
k        Content
=======  ================================================================================
0x00     Data cells sent
0x01     Control cells sent
0x02     Link-control words sent
0x03     Good data cells received
0x04     Good control cells received
0x05     Good link-control words received
0x06     Cell CRC errors
0x07     Link-control word CRC errors
0x08     Cut-short cells
0x09     Framing errors
0x0A     Cells dropped: RX FIFO full
0x0B     Link-down events
0x0C     Link-up events
0x0D     Keepalive intervals without a good link-control word
0x0E     Control cells dropped: not taken within 64 cycles of their commit
0x80     Gauge: reachability, bit n for node n
0x81     Gauge: [0] up, [1] XOFF data received, [2] XOFF control received, [3] XOFF data sent,
         [4] XOFF control sent
=======  ================================================================================

bcf_spray keeps the TX queues, so it counts their drops:

=======  ================================================================================
k        Content
=======  ================================================================================
0x00     Data cells dropped: no candidate
0x01     Control cells dropped: no candidate
0x0C     Data cells dropped from the queues of a link that went down
0x0D     Control cells dropped from the queues of a link that went down
0x0E     Cells flushed from link queues by a mode change
0x0F     Control cells dropped: waited 96 cycles in a link's control queue
=======  ================================================================================

CTL (0x05)
~~~~~~~~~~

=================  ===========================================================================
Index              Content
=================  ===========================================================================
0x0000             Control cells sent
0x0001             Messages sent
0x0002             Control cells received
0x0003             Grants received
0x0004             Returns received
0x0005             Status messages received
0x0006             Vector messages received
0x0007             Cells dropped: stale incarnation
0x0008             Cells whose messages were dropped: wrong dst_inc
0x0009             Cells dropped: for another node
0x000A             Cells dropped: bad length
0x000B             Messages dropped: malformed
0x000C             Messages dropped: gather buffer full (unreachable, or 64 cycles waited)
0x000D             Peer restarts
0x000E             Messages discarded at peer restarts, both those waiting to be sent to the peer and
                   those received from its older incarnation and not yet handed on
0x000F             Control cells dropped while ENABLE is 0
0x0010             Messages dropped: unsent after 512 cycles
0x0011             Received messages dropped: both lanes of their kind full
0x0012             Received messages dropped: not handed on within 32 cycles of their cell's take
0x0100 + node      Gauge: [1:0] incarnation held for the node, [2] known, [3] announcing, [4] answering
=================  ===========================================================================

EGR (0x06)
~~~~~~~~~~

=================  ===============  ==========================================================
Index              Owner            Content
=================  ===============  ==========================================================
0x0000             bcf_egr_reord    Data cells received
0x0001             bcf_egr_reord    Dropped: wrong incarnation or unknown source
0x0002             bcf_egr_reord    Dropped: for another node
0x0003             bcf_egr_reord    Dropped: source out of range
0x0004             bcf_egr_reord    Dropped: stale
0x0005             bcf_egr_reord    Dropped: duplicate
0x0006             bcf_egr_reord    Dropped while ENABLE is 0
0x0007             bcf_egr_reord    Entries skipped on timeout
0x0008             bcf_egr_reord    Entries skipped by a cell beyond the window
0x0009             bcf_egr_reord    Empty entries: multicast share full
0x000A             bcf_egr_reord    Empty entries: store full
0x000B             bcf_egr_reord    Cells freed at peer restarts
0x000C             bcf_egr_reord    Gauge: free store cells in [15:0], used in [47:32]
0x0100             bcf_egr_reasm    Packets sent
0x0101             bcf_egr_reasm    Bytes sent
0x0102             bcf_egr_reasm    Multicast packets sent
0x0103             bcf_egr_reasm    Discarded: gap
0x0104             bcf_egr_reasm    Discarded: bad segment header
0x0105             bcf_egr_reasm    Discarded: idle
0x0106             bcf_egr_reasm    Discarded: peer restart
0x0110 + port      bcf_egr_reasm    Packets sent on the port
0x0120 + port      bcf_egr_reasm    Bytes sent on the port
0x0200             bcf_egr_credit   Grant messages issued
0x0201             bcf_egr_credit   Lost-grant write-offs (events)
0x0202             bcf_egr_credit   Backstop write-offs (events)
0x0203             bcf_egr_credit   Extra grants after the reorder timeout
0x0204             bcf_egr_credit   Excess returned cells
0x0205             bcf_egr_credit   Restart write-offs (events)
0x0206             bcf_egr_credit   Resynchronized grant counts (events)
0x0207             bcf_egr_credit   Stale returns ignored
=================  ===============  ==========================================================

PORT_CREDIT (0x07)
~~~~~~~~~~~~~~~~~~

Owned by bcf_egr_credit. The index is port x 8 + k, with bit 15 set to read the snapshot.

===  ================================================================
k    Content
===  ================================================================
0    Cells issued
1    Cells consumed
2    Cells returned
3    Cells written off
4    Gauge: cells outstanding
5    Late cells
6    Gauge: store cells used
7    Gauge: reserve cells not drawn
===  ================================================================

FLOW_STATE (0x08)
~~~~~~~~~~~~~~~~~

Read-only, owned by bcf_egr_credit, indexed by flow number.

=========  ==================================================================
Bits       Content
=========  ==================================================================
[1:0]      Status
[2]        Backlog known
[11:3]     Backlog in cells
[21:12]    Grant count
[31:22]    Outstanding cells
[32]       Open packet
=========  ==================================================================

Test plan
---------

The top-level tests run on the C++ harness with the reference model. Every run checks each cell CRC with
zlib, per-port conservation from PORT_CREDIT snapshots, free plus used buffers and store cells, and that
every packet of a source, port and class flow is delivered once and in order, any loss being tied to a
counted fault.

Resets, registers and streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - Core reset alone, mid-traffic
     - TREADY, TX and irq go low at once, RX is ignored, core registers answer PSLVERR while CORE_READY is
       0, registers return to reset values, links come back and traffic resumes after NODE_CFG.
   * - APB reset alone, mid-traffic
     - PREADY stays low, traffic and counters continue undisturbed, an in-flight write takes effect.
   * - Access in the first cycle after each reset
     - PSLVERR after the core reset, a normal answer after the APB reset, and the first access after
       CORE_READY works.
   * - Defaults
     - A node started by a single NODE_CFG write carries uniform traffic with every other register at reset.
   * - Register map
     - Reset values, read and write masks, PSTRB, W1C and W1S fields, PSLVERR on unmapped addresses and
       on the writes listed under Concurrent events.
   * - Table access
     - Every table id and index range, ERROR on bad ids, bad indexes and writes to read-only entries, the
       PORT_CREDIT snapshot.
   * - Ingress rules
     - Each drop reason with its counter and precedence, lengths 63, 64, 9,216 and 9,217, TKEEP holes on a
       middle and a last beat, TUSER changing after the first beat, ENABLE cleared mid-packet.
   * - Egress rules
     - TKEEP, TDEST and TUSER per packet, random TREADY backpressure, port pacing and class priority.

Protocol and recovery
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - Formats
     - Every cell length from 2 to 16 words, first_seg 0xFF, a packet ending exactly at a cell boundary
       next to a 9,216-byte packet that spans 39 cells, fewer than 4 bytes left after a packet.
   * - Sequence wrap while a cell is missing
     - The skip and release are correct across 4,095 to 0.
   * - Reorder window
     - Beyond-window cells force the skip, stale cells are dropped and counted, a full multicast share
       gives empty entries.
   * - All 8,192 VOQs turn on at once
     - Every VOQ is served, and conservation and the store gate hold.
   * - Link cut mid-cell
     - Missing word, early ``rx_start`` and ``rx_pcs_ok`` low each give a cut-short count, and only packets
       with a cell on that link are lost.
   * - Keepalive and reachability
     - Down after three missed words, up after LINK_UP_WORDS, bitmaps in fabric mode, peer grouping in
       mesh mode.
   * - XOFF
     - Lossless RX within the stated round trip, control cells pass while data is XOFF.
   * - Mode changes
     - Each change of the table in Mode changes, with and without a flush, and a credit arriving for a
       flushed VOQ is dropped and counted and later written off as lost.
   * - A flush of VOQs whose picks stay open while ENABLE is 0
     - Nothing a pick holds is returned before its report, the egress counts no excess return and no late
       cell, and each VOQ returns what its pick left unused.
   * - A link leaving the mask while it is held under XOFF with cells queued
     - The drain waits for the queued cells, which leave once XOFF ends, and no cell starts on the link
       after the change. A queued cell whose successor left on another link before the XOFF reached the
       node is skipped once REORDER_TIMEOUT passes, so its packet is lost and counted as a gap.
   * - Lost returns
     - Control cells carrying returns are lost each way. The next return or the repeat with the next vector
       repairs them, so nothing is outstanding after the drain and PORT_CREDIT stays conserved.
   * - Status incast
     - Every remote adapter turns its 128 VOQs toward one node on at once, or one node turns on all of its
       8,192 VOQs, beside 128-byte traffic. Messages may be dropped by age and counted, and no accepted
       packet is lost and every VOQ empties.
   * - Status vectors beside data
     - A peer sends a status vector every 400 cycles, ten times, alone, beside data cells into the node,
       beside the node's traffic to itself, and beside both. No received message is dropped (CTL:0011 and
       CTL:0012 stay at 0).
   * - Messages of classes 4 to 7 after a change to 4 classes
     - A status of class 5 for one of the node's ports is applied and answered with a grant, and a grant
       of class 6 for a disabled VOQ is counted once in ING:0201. CTL:000B stays at 0.
   * - Multicast
     - Group replication, copies to unready nodes dropped, class rates, one packet per copy.
   * - Restart (``--system=4 --reset-at``)
     - Restart actions at every peer, conservation across the restart, traffic among the others stays at
       99% or more.
   * - Cells dequeued when a destination's links go XOFF
     - None of them is dropped.
   * - XOFF for 20,000 cycles on the only link toward one node, other nodes at full rate
     - No cell is lost, and the other nodes' cells leave at the rate they have without the XOFF.
   * - Packets opened late in a grant
     - A packet whose first cell is the last cell of a grant counts as open and the port share does not
       deadlock.
   * - Data cell lost on a cut link
     - A slow VOQ resumes within REORDER_TIMEOUT plus 1,000 cycles through the extra grant.
   * - Reordered grants
     - Grants delayed and reordered within CONTROL_BOUND are never written off.
   * - Delayed cell from before a peer's restart
     - It is dropped as stale incarnation and declares no restart.
   * - Messages of a peer's older incarnation still in the receive lanes at its restart
     - None is handed on after the restart notice, and each is counted in CTL:000E.
   * - A peer's restart while a vector pass reads its rows and their messages wait in the lanes
     - Every message to the peer after the notice carries the cleared received counts and totals, and
       the discarded ones are counted in ING:020F.
   * - A peer's restart while bcf_ctl reads a cell toward it
     - The cell does not leave with the peer's new dst_inc, and its messages are counted in CTL:000E.
   * - Grants toward other peers during a peer's restart
     - None waits for the restart beyond the notice cycle, so none is dropped by age in bcf_ctl. No grant
       toward the restarting peer is taken from its notice until ``restart_done_valid``.
   * - A peer's restart while we hold offers toward it and while a long pick toward it waits on spray
     - No cell reaches the new incarnation beyond what it granted, events with the old allowances set
       nothing, and the cut pick reports 0 cells.
   * - A peer's restart while control cells of other peers walk into the receive lanes
     - bcf_egr_credit stops taking messages for at most two cycles in a row, and none is dropped by age.
       The peer's new statuses that arrive while its flows are cleared are applied after the clearing.
   * - Grants to a peer waiting for bcf_ctl at the peer's restart
     - None of them is handed to bcf_ctl after the notice cycle, and conservation holds.
   * - Messages of classes 4 to 7 received while classes8 is 0
     - They are handed on like those of other classes. A grant for a disabled VOQ is counted in ING:0201.
   * - Restarts of a peer that we never saw
     - A peer that comes back two or three incarnations on, or four (back at the value we hold), is taken
       as one restart. Its repeated announcing cells while our answer is lost are no further restart.
   * - Announcing cells overtaken by the sender's first cell without announce
     - Their messages are taken as those of late cells, and no grant is written off at either end
       (EGR:0201 and EGR:0202 stay 0 and IRQ_CREDIT_LOST stays clear).
   * - A peer that goes quiet once its announcing ends and then restarts four times
     - It sends every node a cell without announce before its first reset, and every peer takes its
       restart once. A node sends another node at most one filler after each core reset, never in a cell
       with announce set.
   * - Strict-priority class at full load
     - A lower class's partial packet waiting for credit does not reach its idle limit.
   * - Error counters
     - Malformed packets and cells, link errors, window and reassembly errors and lost credit are each
       made at the top, and each counter must read the count they give. For example, 9,207 cells that wait
       behind missing sequence numbers fill the store and leave exactly 1,015 empty entries in EGR:000A.
       ING:0002 and EGR:0003 can count only in the reduced build.

Design review cases
~~~~~~~~~~~~~~~~~~~

The Design Review keeps these cases with their fixes. Each has a test.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Case
     - Test
   * - DR-1
     - One port with a 512-cell share, 1 KB credit and 16 flows of 9,216-byte packets finishes every
       packet, with no idle discard.
   * - DR-2
     - Enqueue, grant and job report on one VOQ in the same and in adjacent cycles never send a cell
       without credit.
   * - DR-3
     - Ingress writes and dequeue reads meet every bank pattern at full rate with no bank conflict.
   * - DR-4
     - 128-byte uniform traffic over all VOQs with 12 and with 10 links, figures reported.
   * - DR-5
     - The linked lists keep every buffer when a packet is queued in the cycle the queue's last job ends.
   * - DR-6
     - When one of four adapters resets, traffic among the other three stays at 99% or more and cells
       without a link are counted.
   * - DR-7
     - Credit granted before a node's reset is never spent after it, and the store never overruns.
   * - DR-8
     - Two lost cells of one source cost one reorder timeout.
   * - DR-9
     - Data held under XOFF past AGE_LIMIT arrives without breaking conservation.
   * - DR-10
     - 128-byte uniform traffic keeps peak reservations within the store, peak reported.
   * - DR-11
     - The isolation run with 128-byte packets on the other ports keeps up with store reads.
   * - DR-12
     - Over a long 9,216-byte run, buffer reads equal buffer writes for unicast.
   * - DR-13
     - After a link cut at full load, every VOQ resumes within REORDER_TIMEOUT plus 1,000 cycles.
   * - DR-14
     - Status messages delivered out of order are corrected within one refresh period.
   * - DR-15
     - A single VOQ reaches 400 Gb/s.
   * - DR-16
     - No buffer is parked, so free plus used buffers stay at the total throughout.
   * - DR-17
     - A receiver after its own reset accepts the first cells of every source from sequence 0.
   * - DR-18
     - A link that rejoins takes neither more nor fewer cells than its share.
   * - DR-19
     - The egress limit for 64-byte and 129-byte packets is measured and matches Reassembly and transmit.
   * - DR-20
     - Spray choices balance bytes over the candidates at one cell per cycle.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Pass condition
   * - Uniform 64 to 9,216 bytes to 64 nodes at 95% load, with all links and with any 2 links down
     - Ingress takes one beat per cycle, and delivery is at least 99% of offered load over 200,000 cycles
       after warm-up.
   * - Isolation, 8 sources oversubscribe one 100 Gb/s port 4:1 with equal weights, other ports at full load
     - Each source gets within 3% of one eighth in every 50,000-cycle window, taken as a relative error
       (a share between 0.97/8 and 1.03/8 of the port's delivered bytes). Other ports lose nothing and run
       at 99% or more.
   * - Fabric delay random between 200 and 1,200 cycles
     - Every packet leaves in order, and the 99.9th-percentile reorder wait is at most 1,064 cycles. A
       cell's reorder wait runs from its arrival at the egress to its in-order release from the window.
   * - Link cut at full load
     - Only packets with a cell on the cut link are lost, and every VOQ resumes within REORDER_TIMEOUT plus
       1,000 cycles. The time is measured from the cut to the first delivery after the last gap of every
       source and destination pair that was sending, so link-down detection (up to three keepalive
       intervals) is part of the budget. The reset value of the keepalive interval (64 cycles) keeps detection
       short. A 1,280-cycle reorder timeout would fit the budget better, but the fabric's own queueing
       pushes some cells past 1,280 cycles at 95% load, which would lose them, so the reset value is
       2,048.

Coverage and mutants
~~~~~~~~~~~~~~~~~~~~

Every simulation build carries Verilator's line and user coverage (``--coverage-line --coverage-user``),
and every run of ``make test`` writes its own data file under ``build/coverage``. ``make coverage`` merges
them with ``verilator_coverage``, folds the points of a module from every build and instance into
one, and fails when a run's file is missing, when a test plan cover point was never hit, or when the RTL's
line or branch figure is under 90%. The report gives both figures per module.

We count Verilator's points, not source lines. A line point is a statement block, and the arms of a
case statement or of an ``else if`` chain are blocks of their own. A branch point is one arm of an
``if`` or of a ``?:``, so every ``if`` gives two branch points whether it has an ``else`` or not. The
code between ```ifndef SYNTHESIS`` and ```endif`` holds assertions and cover points only and is left out.
Every other exclusion sits in ``dv/coverage/exclusions.tsv`` with its reason.

The cover points of this test plan are listed in ``dv/coverage/plan.tsv``. The corner cases of the
requirements are immediate covers in the unit testbenches, placed after the checks of their case. The
mode changes are ``cover property`` statements in bcf_regs, and the error counters of the Errors table
are read from the RTL top at the end of every harness run and written into the coverage data by the
harness, so they count top-level runs only. A cover point that no input can reach at the RTL top is listed in
``dv/coverage/exclusions.tsv`` with its reason instead.

The mutants of ``dv/mutants/mutants.tsv`` are deliberate test bugs. ``make mutants`` applies each one to
its own copy of the tree and runs the row's test there (or its shorter ``-mutant`` variant where the
unit has one), and the product is never changed. A mutant is killed when the test fails with its own
verdict, which includes a testbench cycle watchdog. A wall-clock time-out, a build error or a row whose
text is no longer found in its file gives no verdict and fails the run.

Design review
=============

The plan was reviewed before design work started, and a second review of the plan came later. Each row
below is a fault that a reviewer showed with a concrete case, the fix that went into the plan or the
specification, and the test or run that covers it. "Not run yet" means the covering test is in the test
plan of the specification but does not exist in the repository today.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One slow port with a 512-cell share and 1 KB credit feeds 16 flows of 9,216-byte packets. After eight
       DRR rounds every flow holds 32 cells, the share is full and no packet can complete.
     - Serious
     - Flows with an open packet are credited first. A flow without one is credited only while the share
       still holds a maximum-size packet after the open packets' needs.
     - ``make test-egr_credit`` (80 packets of 39 cells on a 512-cell share, none discarded)
   * - DR-2
     - A job report and an enqueue for one VOQ in the same cycle each read the other's stale fields, so the
       VOQ turns eligible with credit it no longer has.
     - Serious
     - One row per VOQ in a banked pipeline, events ordered per VOQ, and the picker ignores a VOQ's events
       while its job is in flight.
     - ``make test-voq_ctl`` (same-cycle and adjacent-cycle events), ``make model``
   * - DR-3
     - The writer picked its next buffer before the dequeue engine knew its next read bank, so one cycle in
       four hit one single-port bank twice.
     - Serious
     - The read address is fixed a cycle ahead and link entries are written one beat late.
     - ``make test-ing_buf`` (bank-conflict assertion, every bank pattern)
   * - DR-4
     - 64 to 128-byte packets spread over all VOQs make one packet per job and per cell, which overloaded a
       single VOQ state port and left ten links barely enough.
     - Serious
     - Banked per-queue pipelines, grants sized to need, and the ten-link small-packet figure stated as a
       limit.
     - Not run yet (128-byte uniform runs with 12 and 10 links)
   * - DR-5
     - Head and tail in one RAM needed two reads and two writes a cycle, and a reaped parked buffer made
       enqueue write the head.
     - Serious
     - Head and tail in one row of a banked pointer pipeline. The tail buffer is freed at job end.
     - ``make test-ing_buf`` (enqueue in the cycle the last job ends)
   * - DR-6
     - A VOQ toward a node with no usable link is picked and its cell blocks the spray path.
     - Serious
     - A per-destination ready vector masks picks and control gathering, and spray drops and counts a cell
       with no candidate.
     - ``make test-spray``, ``make test-ing_sched``, ``make tb-system-reset`` (``make tb-system-reset-rtl``
       has not run on the current RTL)
   * - DR-7
     - Credit granted before a node's reset is spent after it and breaks conservation at the new egress.
     - Serious
     - Incarnation fields in grants and data cells, stale cells dropped without consuming credit, sequence
       and balance restart toward a node whose incarnation changed.
     - ``make model`` (restart in the credit model), ``make tb-system-reset``,
       ``make tb-system-restarts-rtl``
   * - DR-8
     - With two cells of one source lost, the second waits a full timeout after the first is skipped.
     - Serious
     - Each window entry keeps an arrival time, and a missing head is skipped once the oldest waiting cell
       behind it has waited the timeout.
     - ``make test-egr_reord``
   * - DR-9
     - Data held under XOFF arrives after the egress has aged out its credit, so consumed exceeds issued.
     - Serious
     - Unused credit is returned in messages. The silent write-off is a backstop far above data latency, and
       a late cell is counted and stored.
     - ``make model``, XOFF hold run not run yet
   * - DR-10
     - Fixed 8-cell grants to one-packet VOQs reserve 15,000 to 30,000 cells of an 8,192-cell store.
     - Serious
     - A slow flow gets one grant at a time of its uncovered backlog, capped at the credit size.
     - ``make model``, ``make test-egr_credit`` (one-cell grants to 128 one-packet VOQs, peak live credit
       127 cells), 128-byte uniform run on the RTL not run yet
   * - DR-11
     - Packed cells are read about 2.7 times each, so store reads need 1.3 per cycle against 1.
     - Serious
     - Four store banks with two reads and one write per cycle.
     - ``make test-egr_reord`` and ``make test-egr_reasm`` (two reads per cycle), isolation run not run yet
   * - DR-12
     - A job ending inside a row made the next job read the row again.
     - Serious
     - A job ends at a row or packet boundary.
     - ``make test-ing_buf`` (every unicast row read exactly once)
   * - DR-13
     - A status or grant lost on a cut link stalls a slow flow past the recovery bound.
     - Serious
     - Vectors to every node on a local link-down, lost-grant detection from the received count, and a
       reorder timeout default that leaves room for it.
     - ``make model``, ``make tb-hotspot`` (with ``TB_DUT=rtl`` a known issue, recovery)
   * - DR-14
     - Status messages can overtake each other and leave a wrong status until the next vector.
     - Minor
     - No status generation is kept. The specification bounds the error by one refresh period.
     - ``make model``
   * - DR-15
     - One VOQ could not reach 400 Gb/s with 16-cell jobs and a 10-cycle report loop.
     - Minor
     - A pick takes the whole allowance and jobs run back to back.
     - ``make test-ing_sched`` (single VOQ throughput), ``make tb-single-voq TB_DUT=rtl``
   * - DR-16
     - Parked buffers held up to 19% of the pool.
     - Minor
     - Removed with DR-5.
     - As DR-5
   * - DR-17
     - A receiver after its own reset dropped early cells by taking its window start from the first arrival.
     - Minor
     - Removed with DR-7, since windows restart at 0.
     - ``make test-egr_reord`` (restart)
   * - DR-18
     - A rejoining link had the lowest deficit and took every cell.
     - Minor
     - A rejoining link starts at the current minimum.
     - ``make test-spray`` (a link that rejoins after another ran 200 cells ahead takes 2 of the next 24
       cells over 12 links)
   * - DR-19
     - The egress stream cannot carry 400 Gb/s of 64 or 129-byte packets at one beat per cycle.
     - Minor
     - Port token buckets charge whole beats, and the specification states the limit.
     - Not run yet
   * - DR-20
     - The spray choice is a one-cycle recurrence.
     - Minor
     - All-pair comparisons of the 12 deficits, kept as a one-cycle loop.
     - ``make synth`` (loop check)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - The ready vector was checked only at the pick, so cells of a 16-cell allowance already being read
       found every candidate link under XOFF and were dropped.
     - Serious
     - The scheduler checks ready before every cell and ends the job early. Ready asks for room for the
       cells that can still be on their way, and such cells may enter a queue whose link is under XOFF.
     - ``make test-ing_sched`` (job ended when ready falls), ``make test-spray`` (17 cells of one job toward a
       node whose only link is under XOFF, none dropped)
   * - SR-2
     - Packets opened after the first cell of a grant had no reservation, so 21 large packets could hold a
       512-cell share with none able to complete.
     - Serious
     - Each port keeps a reserve of one maximum-size packet that one chosen open packet draws on, refilled
       first from freed cells.
     - ``make test-egr_credit`` (144 packets on a 512-cell share, no deadlock)
   * - SR-3
     - A slow flow's only grant is lost with its data cell on a cut link, and nothing but the backstop
       write-off frees the flow.
     - Serious
     - A slow flow whose grant is older than the reorder timeout may get one more grant from free cells.
     - ``make model``, ``make test-egr_credit`` (the replacement grant came 1,521 cycles after the lost one)
   * - SR-4
     - A 2-bit last-received grant sequence cannot tell a lost grant from a late one, and is too short for
       ten grants in flight.
     - Serious
     - Grants carry no sequence. Each VOQ reports a 10-bit running count of grant cells received, compared
       with the count issued one control latency bound earlier.
     - ``make model``, ``make test-egr_credit`` (reordered grants never written off, lost ones found)
   * - SR-5
     - A cell delayed across its source's restart carries the old incarnation and triggers a false restart at
       the destination.
     - Serious
     - Only control cells declare a restart. A restart is not taken within CONTROL_BOUND cycles of the
       last one, and a cell that falls there is dropped and counted. IR-1 gives the rule that takes a
       restart.
     - ``make model``, ``make test-ctl`` (incarnation rules, restart cases), ``make test-egr_reord`` (wrong
       incarnation)
   * - SR-6
     - A strict-priority class takes every grant of a port, and a lower class's partial packet passes its
       idle limit and is discarded with no fault.
     - Serious
     - Idle time counts only while the flow has credit outstanding or its VOQ reports off.
     - ``make test-egr_credit`` (strict idle, flow_waiting stays low over 150,000 starved cycles), the
       discard itself in bcf_egr_reasm not run yet

Credit scheduler
----------------

Reading bcf_egr_credit against the credit protocol, and measuring it in its testbench, turned up these
cases. Each is settled in the specification and covered as shown.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-1
     - Eight sources oversubscribe a 100 Gb/s port with a 2,048-cell share. A grant bucket charged when
       cells arrive stays positive for a round trip, the share fills in one burst, the bucket then needs
       17,700 cycles to recover while the store drains, and the port idles for a round trip each time.
     - Serious
     - The bucket is charged 240 bytes per cell at issue. The pick is charged its full size and the part
       that its bank does not issue is given back.
     - ``make test-egr_credit`` (isolation, every source 0.984 to 1.012 of one eighth of the port rate in
       every 50,000-cycle window)
   * - CS-2
     - Open packets were served first whenever one was waiting, so in the isolation case a source whose
       cells ended on packet boundaries fell behind the others.
     - Serious
     - All requesting flows of a port and class share one round robin while the gate takes flows without
       an open packet. Open packets are served alone only when it refuses them.
     - ``make test-egr_credit`` (isolation)
   * - CS-3
     - In the same isolation case a flow whose state row was busy with one of its own events at its turn
       was passed over and never paid back, so a source's grants in one 50,000-cycle window ranged from
       0.94 to 1.04 of an eighth.
     - Serious
     - The pick waits up to three tries for the flow at the head of the round robin instead of passing it
       over.
     - ``make test-egr_credit`` (isolation)
   * - CS-4
     - The store gate counted an open packet's whole need on top of the outstanding credit of its flow, so
       every grant to an open packet took room from the flows without one. Held at its share by a slow
       egress, a port then granted only open packets.
     - Serious
     - A flow claims what its open packet still needs beyond its outstanding credit, or a maximum-size
       packet less its outstanding credit while room is set aside for it. The port's waiting flow claims a
       maximum-size packet against the other grants until it is granted.
     - ``make test-egr_credit-held`` (port held at its share by a slower egress), a known issue (see
       CS-11)
   * - CS-5
     - A normal flow was granted up to FLOW_LIMIT whatever backlog it reported, which ties up store space
       for credit that comes back unused. A normal status from a vector has no backlog at all.
     - Minor
     - Grants stop once the cells in flight since the latest report cover its backlog, and SLOW_THRESHOLD
       stands in for an unknown backlog.
     - ``make test-egr_credit`` (basic, 130 cells granted)
   * - CS-6
     - The packet events from bcf_egr_reasm carry no length, so the egress cannot count an open packet's
       need from its remaining bytes.
     - Minor
     - Every open packet is counted as a maximum-size one, 72 cells at opening less its arrived cells.
     - ``make test-egr_credit`` (DR-1, SR-2, room)
   * - CS-7
     - A grant that draws on the reserve could not be both the credit size and within the packet's need.
     - Minor
     - The grant is cut to the free room plus what the packet still needs, and can be smaller than the
       credit size.
     - ``make test-egr_credit`` accepts a smaller grant only while the port is in its reserve. No case
       makes one, because claims count beyond outstanding credit (0 in the DR-1 case).
   * - CS-8
     - A flow at full rate loses a grant. With 512 cells or more granted since the copy the 10-bit count is
       ambiguous, and below that the report already counts grants issued after the copy, so the loss is
       not found while the flow runs and holds part of its FLOW_LIMIT.
     - Serious
     - A saturating count of the cells granted since each copy keeps a busy flow from wrong write-offs.
       Finding the loss while the flow runs is not solved. The specification shows that no rule on the
       counts can do it without writing off slow grants, so it needs a change of the report format.
     - ``make test-egr_credit`` (busy loss: found by the rule once the flow is quiet, no late cell);
       ``make test-egr_credit-fullrate``, a known issue (a flow under a 64-cell FLOW_LIMIT keeps its lost
       grant while it runs)
   * - CS-9
     - A grant waits in bcf_ctl for a node that is not ready and arrives after CONTROL_BOUND. The egress has
       written it off, and its cells then arrive as late cells.
     - Serious
     - A stated delivery bound of CONTROL_BOUND / 2 per message, split between the adapters and the fabric,
       and the CONTROL_BOUND that a fabric delay needs. bcf_ctl drops and counts a message that it could not
       send in time.
     - The age drop is tested by ``make test-ctl`` with the fabric units. The bound end to end is not run
       yet.
   * - CS-10
     - A slow flow whose data cell was lost keeps that cell outstanding and gets one grant per
       REORDER_TIMEOUT while it keeps asking. Its own grants keep it active, so the backstop does not clear
       the cell until the flow has been quiet for WRITEOFF_LIMIT.
     - Minor
     - None. The specification states the behaviour.
     - ``make test-egr_credit`` (SR-3 shows the first extra grant, not the throttling)
   * - CS-11
     - Eight sources on a 100 Gb/s port held at its 2,048-cell share by a slower egress (one cell every 12
       cycles). The share's free part stays near 64 cells, below a maximum-size packet, so the waiting flow
       is never granted. One flow keeps an open packet because each of its packets opens in the cell that
       closes the last, and it draws every freed cell from the reserve. It took 17,271 of the 21,753 cells
       the port stored in 250,000 cycles, while three sources got under 300 each.
     - Serious
     - The reserve passes on when its packet completes, even if the flow's next packet opens in the same
       cell. While no packet holds the reserve, the port's waiting flow takes it for the packet it will open,
       ahead of open packets.
     - ``make test-egr_credit-held``, a known issue. Every source gets 0.969 to 1.030 of an eighth
       over 250,000 cycles, but 0.775 to 1.257 in single 50,000-cycle windows, because the reserve changes
       hands once per packet
   * - CS-12
     - The waiting flow claimed a flat 73 cells, although its outstanding cells already count against the
       share, so the other flows of its port lost that much room twice.
     - Minor
     - The claim is 73 cells less the waiting flow's outstanding, taken from the row each time the flow's
       state is written. It starts at 73 until the first write.
     - ``make test-egr_credit-held``
   * - CS-13
     - Flows of a port and class shared one plain round robin, so grants made to flows served alone (HR-2)
       were never paid back.
     - Minor
     - Each flow row keeps a debt. A grant made while served alone adds its cells, and each later turn in
       the round robin pays off one credit size instead of granting. A flow that stops asking starts again
       without debt.
     - ``make test-egr_credit`` (isolation, 0.984 to 1.013 of one eighth per window)
   * - CS-14
     - A flow became the port's waiting flow from the scheduler's copy of its state in the cycle its row
       was written back. If that write said it no longer asked for credit, it kept its 73-cell claim until it
       asked again.
     - Minor
     - A flow whose row is written back in that cycle is left for the next try.
     - Found by reading, no test
   * - CS-15
     - At 512 VOQs the waiting flags were indexed by a flow number cut to the table size, which needed a
       lint waiver for the unused upper source bits.
     - Minor
     - The flags are kept per port and class and source like the other scheduler bits.
     - ``make lint-top-pnr`` (no warning from bcf_egr_credit_sched)
   * - CS-16
     - Three stale returns of one flow meet in its bank's event queue behind the events of other flows.
       The entry carried a 2-bit stale count that saturated at 3, which an assertion forbids, so the
       design stopped, and a fourth stale return would have gone uncounted in EGR:0207.
     - Moderate
     - The queue counts a stale return in the cycle it is combined, and the entry carries no count.
       The specification states that every stale return not combined with a newer one is counted.
     - ``make test-egr_credit`` (stale queue case: five stale returns of one flow in one entry, 5
       counted)

Harness runs
------------

The top-level runs of the reference model in the harness found these faults in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR-1
     - Eight sources oversubscribe a 100 Gb/s port. The port sits at its share, so only flows with an open
       packet are granted, and each opens its next packet in the cell that ends the last one. A source whose
       grant ended on a packet boundary got nothing for 150,000 cycles.
     - Serious
     - A flow refused at the head of its class becomes the port's waiting flow and claims a maximum-size
       packet against the other grants until it is granted.
     - ``make tb-isolation`` (every source delivers in every window)
   * - HR-2
     - In the same run, grants made to flows served alone bypass the flows' deficits. Over 150,000 cycles
       the eight sources received between 0.95 and 1.07 of their eighth, and up to 11% off in a
       50,000-cycle window.
     - Minor
     - A grant made while served alone is taken off the flow's deficit, which may go below zero.
     - ``make tb-isolation`` (between 0.982 and 1.007 over the 200,000-cycle window with HR-3, worst
       50,000-cycle window 6.7% off, which misses the 3% target)
   * - HR-3
     - At first contact a source's first status message carries dst_inc 0 and is dropped. The vector that
       follows makes the flow normal with its backlog unknown, the egress grants SLOW_THRESHOLD cells, and
       the source waits for grants covering the 36 cells it had reported. Two of the eight sources got
       nothing for 12,000 cycles, until the next refresh.
     - Serious
     - A vector entry that reports a VOQ as normal counts as a status message with a backlog of
       SLOW_THRESHOLD, and the grant table states that value for a normal flow known only from a vector.
     - ``make tb-isolation``
   * - HR-4
     - Control messages were gated by the ready bit, which falls whenever every link toward a node holds
       three data cells, and a node got a status vector at every rise of it. In the uniform run at 95% load
       the DUT dropped 23 million messages unsent and delivered 5% of its offered load.
     - Serious
     - Control messages, the status vectors included, follow a separate reach bit (a usable link reaches
       the node). The ready bit still gates admission, jobs and multicast copies.
     - ``make tb-uniform``

Model counterexamples
---------------------

Writing the rumur models turned up five cases that the plan got wrong. Each is fixed in the specification
and in the model that found it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 30 24

   * - Case
     - Failing case
     - Fix
     - Covered by
   * - CM-1
     - A stale status with received count 0 arrives after a grant reached the source, and the egress writes
       the grant off although its cell is on the way.
     - The old grant count is at least one control round trip old (CONTROL_BOUND).
     - ``make model``
   * - CM-2
     - A grant addressed to a source's old incarnation is taken after the source restarted, and its cell
       arrives uncredited.
     - Control cells are checked against the receiver's own incarnation.
     - ``make model``, ``make test-ctl``
   * - CM-3
     - A return sent before an egress restart is taken off the new outstanding.
     - As CM-2.
     - ``make model``, ``make test-ctl``
   * - CM-4
     - Grant, enqueue and grant on consecutive cycles lose an update when forwarding covers only the stages
       still in flight.
     - bcf_voq_ctl forwards from the write stage and from the row written in the previous cycle.
     - ``make model``, ``make test-voq_ctl`` (events on one VOQ at every spacing)
   * - CM-5
     - An aging return and a job take the same cell of balance, which goes negative.
     - The offer is withdrawn and any job in flight reports before an aging return.
     - ``make model``, ``make test-voq_ctl`` (aging)

Fabric units
------------

Faults found in bcf_spray, bcf_link and bcf_ctl.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FU-1
     - bcf_ctl sent control cells with first_seg 0xFF, while the header rules and the control cell example
       in Cell length and CRC give 0 for every field a control cell does not use.
     - Minor
     - Control cells carry zero in seq, port, tc, vcount and first_seg, as the specification says. The
       first_seg row of the header table says that 0xFF applies to data cells.
     - ``make test-ctl`` (every unused header field of every sent control cell is zero, and random values
       in received cells are ignored)
   * - FU-2
     - A 17-cell job reaches a node whose only link is under XOFF. The 6-cell data queue fills and spray
       holds the next cell at its input, so every other node's cells wait behind it until the XOFF ends.
     - Serious
     - Data queues of 31 cells, sized from the scheduler's bounds (6 cells ahead of a checked cell, 17 late
       cells after a fall, 3 not yet counted). Ready needs a link with at most 2 cells, cells of ready
       destinations stop at a fill line of 11, and a queue under XOFF takes cells only when no other link
       has room. Spray never holds a cell, and an assertion checks that every data cell finds room.
     - ``make test-spray`` (XOFF for 20,000 cycles on node 9's only link: no cell lost, 13,750 cells to the
       other nodes with and without the XOFF)
   * - FU-3
     - After a run of cells to a node reached by link 0 alone, link 5 rejoins at the deficit of the last
       choice, two cells above the other links, and gets none of the next 24 cells.
     - Minor
     - A link that is down or out of the mask follows the smallest deficit among the active links.
     - ``make test-spray`` (rejoin case, link 5 takes 2 of 24 cells)
   * - FU-4
     - The specification said control cells do not touch the deficits, while bcf_spray adds their bytes, so
       the byte balance of the specification and of the unit test disagreed.
     - Minor
     - The specification counts control bytes in the deficits, so the links are level in bytes of both
       kinds.
     - ``make test-spray`` (balance of data and control bytes within two cells)
   * - FU-5
     - With XOFF holding cells in spray's queues, software clears CTRL.ENABLE and then XOFF ends. bcf_link
       starts the waiting cells although a paused node must start no cell.
     - Minor
     - bcf_link starts a cell only while ENABLE is 1 and the link is up. Link-control words go on, and a
       cell in progress finishes.
     - ``make test-link`` (ENABLE cleared under traffic for three keepalive intervals)
   * - FU-6
     - A grant waits in bcf_ctl for a node whose only link is down, and is sent 6,000 cycles later. The
       egress has written it off as lost meanwhile, and the source's cells arrive as late cells.
     - Serious
     - bcf_ctl drops and counts a node's waiting messages once the oldest has waited 512 cycles unsent, so
       a message is sent within its share of the control delivery bound or not at all.
     - ``make test-ctl`` (nodes unreachable for 2,000 cycles at a time, every message sent within 712 cycles of
       being taken or counted as dropped, the oldest after 523)
   * - FU-7
     - Mesh mode with two peers of six links each and uneven load. Every choice for one peer pulled the
       other group's deficits to its own level, so neither group stayed level (up to 5,200 bytes apart
       within a group of four links).
     - Serious
     - In mesh mode the floor, the ceiling and the rejoin level apply within the group of the last choice
       only, and a link that moves to another group starts at that group's smallest deficit. Deficits
       that drift apart cannot leave a cell without a link, because the lowest candidate takes
       it when no candidate beats all others.
     - ``make test-spray`` (two peers of six links and three of four, each group within two cells, links
       coming and going and peers moving in mesh mode without loss)
   * - FU-8
     - A mode change kept each link's reachability until its next link-control word, although the
       specification clears it, so spray could place cells by the old mode's reachability.
     - Minor
     - bcf_link clears reachability when the mode changes, while XOFF keeps following every word.
     - ``make test-link`` (reachability is 0 right after the change to mesh mode, then the peer's node;
       words from a fabric element give none in mesh mode)
   * - FU-9
     - Before NODE_CFG is written, bcf_link kept its keepalive schedule, counted 3,351 link-control words as
       sent on link 0 and took in the element's words, although the link must send nothing and ignore what
       it receives until then.
     - Minor
     - bcf_link sends no link-control word, ignores received words and holds its keepalive timer until
       NODE_CFG has been written.
     - ``make test-link`` (1,700 cycles before NODE_CFG with the element sending: no word sent, link down,
       every counter at 0)
   * - FU-10
     - 64 adapters start together and send their refresh vectors at once. Their control rotations are in
       step, so about 66 control cells for node 1 take link 1, hold a data cell for 1,000 cycles and force a
       reorder skip.
     - Minor
     - Spray starts its control rotation at link (node number modulo 12) after reset.
     - ``make test-spray`` (node 17 places its first control cell on link 5), and
       ``make tb-refresh-incast``, a known issue
   * - FU-11
     - A node that sends only control cells after reset (the egress side of a single heavy flow, or a
       source still waiting for grants) stops the top-level run on spray's spread_bounded assertion. The
       floor and ceiling of the deficits applied only once a data cell had been placed, so the control
       bytes carried every count away from the last choice without limit. With uneven reach the counts
       could drift more than half the modulus apart and be compared the wrong way.
     - Minor
     - In fabric mode the floor and ceiling hold for every link from reset on, around zero until the
       first data cell.
     - ``make test-spray`` (6,000 cycles of control cells alone from reset, with a third of the links
       reaching every node and the others half of them)
   * - FU-12
     - The 12 data queues of 31 cells of 2,048 bits fell below the register file's 32 rows, so the RAM
       wrapper kept them as packed flops, about 764 Kbit, and Yosys took over 30 minutes to elaborate
       bcf_spray.
     - Serious
     - The data queues are 129 cells deep, so 128 of them sit in the RAM wrapper, which tiles each queue
       from 33 fakeregfile_128x64 macros. The head register still gives one cell to the link per cycle.
     - ``make elab-bcf_spray`` (40 s), ``make test-spray``
   * - FU-13
     - Four nodes are reached by link 5 alone, and link 5 goes under XOFF while all four are ready. Their
       bits fall in the same cycle and each sends its 17 late cells, 68 in all, into a queue with room for
       17 past the fill line. Cells are dropped and spray's placement assertion fires.
     - Serious
     - The queues are sized from the late cells of all destinations that fall together, at most 71 by the
       issue stage's limits, so a link holds at most 85 cells. A data cell that has a link in the mask and
       up is never dropped, which an assertion checks with no exemption after link changes.
     - ``make test-spray`` (four nodes on one link under XOFF, 70 cells queued, none lost, link 5 under XOFF
       through ten falls of a node that it shares with link 6)
   * - FU-14
     - A mode change removes link 3 from the mask while its peer holds it under XOFF. The drain times out,
       but spray had no way to empty the link's TX queues, so LINK:0C0E stayed 0 and the queued cells left
       late on a link outside the mask.
     - Serious
     - bcf_spray takes a flush request per link. The link leaves the candidates, its offered cells are
       withdrawn and both queues are emptied one cell per class and cycle, counted in LINK:0C0E. bcf_link
       accepts a withdrawn offer but still checks that an offered cell never changes.
     - ``make test-spray`` (41 cells held under XOFF on link 5 flushed in 42 cycles, every one counted and
       none sent, and the link used again afterwards)
   * - FU-15
     - Two adapters joined in mesh mode. By the specification a link stopped starting cells up to 32
       cycles after an XOFF word arrived, while the receiver promised no loss only for cells started within
       24 cycles of its XOFF word leaving, with 64 words of room. Two adapters back to back could thus
       overflow each other's RX FIFO with no wire delay at all, and a harness could not size its peer
       model's delay.
     - Minor
     - The specification gives what bcf_link does: a reaction within 4 cycles and 96 words of room,
       enough for cells started up to 60 cycles after the XOFF word left, or 28 cycles of latency each way
       between two adapters. Mesh mode lists what a peer model must do.
     - ``make test-link`` (a peer reacting within 4 cycles behind 28 cycles each way, and the DUT starting
       no cell of a class 4 cycles after an XOFF word reaches it)
   * - FU-16
     - Mesh mode with two peers of six links each. One job sends a peer about one cell every two cycles
       while its six links drain one cell each per 16 cycles, so every link of the group holds three cells
       within tens of cycles, the peer's ready bit falls and packets for it are dropped at the ingress
       (1.3% of packets in the harness's mesh run on the model).
     - Serious
     - In mesh mode a link counts toward ready up to 16 queued cells, with the fill line at 25. The
       sizing checks in bcf_spray cover both modes.
     - ``make test-spray`` (a peer of six links stays ready through 300 cycles of full cells at 0.53 cells
       per cycle)
   * - FU-17
     - 128-byte packets at 95% load over all VOQs. Every packet is its own job, so the node must send about
       2.2 control messages per cycle (grants, turn-on statuses and vectors), while bcf_ctl takes one per
       cycle. Messages back up, grants arrive after the egress has written them off and flows stall.
     - Serious
     - Settled in part by FU-18 and VR-13, which take and hand on two messages of each kind per cycle. The
       throughput at 128-byte packets stays below the target.
     - ``make tb-small-rtl``, a known issue
   * - FU-18
     - The first part of FU-17. bcf_ctl took one outgoing message per cycle, grants and statuses in turn,
       so a grant waited behind statuses even where the two together came to less than two per cycle.
     - Serious
     - A grant and a message of bcf_voq_ctl are taken in the same cycle, each into its own gathering ring
       with its own lane RAMs, and a cell carries the node's grants first. On receive, up to two other
       messages per cycle enter a queue of 8 in front of bcf_egr_credit. The full small-packet mix still
       needs 1.2 messages per cycle from bcf_voq_ctl and into bcf_egr_credit, which each take one per
       cycle, so it stays a known issue.
     - ``make test-ctl`` (0.95 grants and 0.95 other messages per cycle to 63 nodes for 100,000 cycles,
       every message delivered in order per input, and received cells with pairs of other messages
       queued in one cycle), ``make test-ctl-rate`` (2.2 per cycle, a known issue)
   * - FU-19
     - Control bytes at the small-packet message rate. With GATHER_WAIT 64 and 1.9 messages per cycle
       spread over 63 nodes, bcf_ctl's control cells take 12.2 bytes per cycle, 6.3% of the 192 bytes
       per cycle of 12 links, against the 5% of the requirements. The messages alone are 4% of that at
       1.9 per cycle and 4.6% at 2.2, so headers and padding must shrink as well.
     - Moderate
     - None. A longer GATHER_WAIT fills cells further but adds to the control delivery time. A known
       issue.
     - ``make test-ctl`` prints the share (unit level, bcf_ctl's own cells, not measured on the links)
   * - FU-20
     - A peer's refresh vector is still in bcf_ctl's receive lanes when the peer's restart cell is taken.
       bcf_egr_credit holds its ready low from the notice until its sweep of the peer's flows ends, and
       the entry waiting in a lane output register, which no longer ages, is applied to a cleared flow
       afterwards. Its received count of 21 runs ahead of the grant count of 0, EGR:0206 counts a
       resynchronization and the egress counts from 21 while the peer counts from 0. Grants of the older
       incarnation reach bcf_voq_ctl the same way.
     - Serious
     - Every lane message carries the count of its peer's restarts taken when its cell arrived (not the
       incarnation, which can come back at the same value). One of an older incarnation is dropped as
       it leaves its queue, or taken back from the output register in the cycle of the restart notice,
       and counted in CTL:000E. The lane handshake allows valid to fall in that cycle.
     - ``make test-ctl`` (the restart_lanes case, and the restarts of the random phase)
   * - FU-21
     - Mesh mode with two peers on six links each and control cells for both in random order. Spray kept
       one round-robin pointer over all 12 links, so each pick for one peer moved it past the other
       group and the next cell for a peer wrapped to the lowest link of its group. One group's links took
       149, 73, 36, 19, 7 and 3 control cells, and with a link moved to the other group the data and
       control bytes of that group spread over 528 bytes, against 512.
     - Moderate
     - The turn is kept per link. A cell takes its first candidate that has not had a control cell since
       its candidates last all had one, so groups that share no link rotate on their own.
     - ``make test-spray`` (mesh control cells to two peers beside data, then with link 5 moved, at most
       one control cell apart per group and each group within 512 bytes)

Review of bcf_voq_ctl
---------------------

A review of bcf_voq_ctl worked small-packet load and absent nodes through the unit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VR-1
     - Uniform one-packet jobs over all 8,192 VOQs need one offer to the picker per cycle. Every job cost
       an offer and a separate settle event on the single elig port, and an offer that found its bank's
       FIFO full waited for the next walk lap, so the picker got 0.769 offers per cycle.
     - Serious
     - The settle owed after a job report rides on the VOQ's next offer, since the picker holds nothing for
       that VOQ meanwhile. An offer or return that finds its FIFO full puts the row in a retry queue of its
       bank, and a status a resend queue. Each holds a row at most once and is served between events.
     - ``make test-voq_ctl`` (small packets, 0.993 offers per cycle over 100,000 cycles, at least 0.98
       required)
   * - VR-2
     - Under the same load, status messages that found the bank's status FIFO full waited for the next walk
       lap, and the walk's own repairs could be turned away again, so no delay bound held.
     - Serious
     - The resend queue above. A resend is issued only when the status FIFO has room for it and for every
       op ahead of it, and while statuses wait for a resend, new ones queue behind them. Statuses take every
       other message. The specification states a bound of 16,640 cycles.
     - ``make test-voq_ctl`` (small packets: at 45% load the longest status delay is 51 cycles, at full
       load 1,285 cycles, both checked against the bound)
   * - VR-3
     - The unit had no ready vector. Refresh vectors and statuses went to absent nodes, whose gather
       buffers in bcf_ctl filled and dropped messages.
     - Serious
     - bcf_voq_ctl takes the per-node reach vector from spray (HR-4). Vectors, statuses and returns are built only for reachable nodes, messages that were waiting
       when a node fell unreachable are discarded and counted, and a known peer whose reach bit rises gets
       a status vector.
     - ``make test-voq_ctl`` (unreachable nodes: 24 absent nodes get nothing, a node back from an
       unreachable spell gets its vector and the egress view matches the model)
   * - VR-4
     - bcf_voq_ctl.sv held the walk, the peer sequencer, the intake and the table port in over 700 lines of
       logic, past the split the RTL rules ask for.
     - Minor
     - The walk is in bcf_voq_walk and the peer sequencer in bcf_voq_restart. The bank's event queue and
       its retry queues moved to bcf_voq_queue and bcf_voq_retry, which keeps bcf_voq_bank near 600 lines
       of logic as it grew.
     - ``make lint-bcf_voq_ctl``, ``make elab-bcf_voq_ctl``, ``make test-voq_ctl``
   * - VR-5
     - A one-packet job makes its VOQ send two status messages (on at the enqueue, off at the grant), and
       bcf_ctl takes one message per cycle, shared with the egress grants. One such job per cycle therefore
       needs more control messages than the path carries. In the small-packet test at full load, where
       the test's stand-in egress grants each packet 600 cycles after its enqueue, 97% of the turn-on
       messages have not reached the egress when the grant arrives.
     - Serious
     - A slow flow whose grant equals its reported backlog is covered at the egress and turns off when its
       outstanding falls to 0, so the source may leave out the off message (Status at the source and
       Status at the egress). bcf_egr_credit applies the rule, and bcf_voq_ctl leaves the off message
       out (VR-10).
     - ``make test-voq_ctl`` (normal reports: a covering grant leaves the off message out, a later
       grant brings it back)
   * - VR-6
     - A single VOQ toward a model adapter stays normal. bcf_voq_ctl sent a status only when the status
       changed or a slow backlog changed, so once the grants covered the backlog of the last report (or
       SLOW_THRESHOLD cells after a vector reported the VOQ normal) the egress stopped granting and the VOQ
       waited for the next refresh vector. The single-VOQ run on the RTL top delivered 0.9 Gb/s.
     - Serious
     - Each row counts the grants of a normal VOQ down from the backlog it last reported, starting from
       SLOW_THRESHOLD after a vector, and the VOQ sends a status when the count reaches zero and it is
       still normal, as the specification states under Status at the source.
     - ``make test-voq_ctl`` (normal reports: a report after grants of 16 and 14 cells cover 30, none
       after 16, one after SLOW_THRESHOLD cells following a vector and none a cell earlier, and at every
       checkpoint no normal VOQ whose grants cover its last report), ``make tb-single-voq TB_DUT=rtl``
       (427.6 Gb/s), ``make tb-cell-boundary TB_DUT=rtl`` (all 81 packets delivered)
   * - VR-7
     - The control delivery bound asked for a CONTROL_BOUND of at least 2 x (1,360 + 1,200) = 5,120 cycles
       with the fabric delay of the targets, but the register reset to 4,096. The bound also counted a
       report's time from its handover to bcf_ctl, while its received count is taken when bcf_voq_ctl
       builds it, up to 260 cycles earlier under full message load. With the harness at reset values and
       grants reaching bcf_voq_ctl 3,500 to 5,300 cycles after issue, the egress wrote off 248 grants that had arrived, and flows whose reports then ran ahead of their grant counts
       were never granted again.
     - Serious
     - A report's delivery time counts from the cycle its received count is taken. The bound is the
       longest grant delivery plus the longest report delivery, 2,980 cycles plus twice the fabric delay
       bound, that is 5,380 for fabric delays of up to 1,200 cycles, and CONTROL_BOUND resets to 5,632.
     - ``make test-top`` (reset value of 0x0060), ``make tb-uniform TB_DUT=rtl`` (EGR:0201 lost-grant
       write-offs stay 0)
   * - VR-8
     - 128-byte packets over all VOQs at 95% load on the RTL top delivered 0.430 of the offered load into the
       DUT and 0.684 out of it with 12 links (0.442 and 0.685 with links 10 and 11 off), and 64-byte packets
       0.536 and 0.714 (0.564 and 0.713). Between 62,000 and 93,000 packets were never delivered. Each
       packet is a one-packet job, so the DUT's bcf_ctl must take about 3.1 messages per cycle (0.95 grants,
       0.95 turn-on and 0.95 turn-off statuses, 0.25 vector messages) and takes one, which it did for the
       whole run. Grants and reports then outlast CONTROL_BOUND, the egresses write off grants that had
       arrived (2,018 in the DUT, 125,061 in the remote adapters), and a flow whose report then runs ahead
       of its grant count is never granted again.
     - Serious
     - Settled in part. The covering rule of VR-5 removes the off message (about 2.15 messages per
       cycle), VR-7 sizes the bound, VR-10 and VR-13 carry two messages per cycle each way, and a report
       ahead of the grant count resynchronizes it (EG-4). The throughput stays below the target.
     - ``make tb-small-rtl`` and ``obj/bcf_tb --dut=rtl --traffic=uniform,load=0.95,len=64-64 --seed=11``,
       a known issue. The runs with ``--links=0x3ff`` have not run on the RTL.
   * - VR-9
     - Traffic starts once the links are up, before every peer has learned our incarnation. The first status
       of a VOQ then carries dst_inc 0 and is dropped at the egress, and bcf_voq_ctl, which had no input
       for first contact, sent no vector when it learned the peer's incarnation. The VOQ stayed normal
       with nothing reported until the next refresh vector. In the single-VOQ run on the RTL top the first
       packet took 15,445 cycles against 4,513 on the model, and the VOQ reached its cap during warm-up
       (200 packets refused at the ingress against 9).
     - Minor
     - bcf_voq_ctl takes the known-peer vector from bcf_ctl, and a reachable node that becomes known gets a
       status vector, as the specification states under Status at the source.
     - ``make test-voq_ctl`` (first contact: one vector to the new peer, none before and none to an
       unreachable node), not yet run on the RTL top
   * - VR-10
     - 128-byte packets over all VOQs need about 0.95 turn-on statuses and 0.3 vector messages per cycle
       from bcf_voq_ctl and bring about 0.95 grants per cycle back, while bcf_voq_ctl handed over one
       message and applied one grant per cycle, and still sent the off message that VR-5 made optional.
     - Serious
     - Two message lanes and two grant lanes. The merge picks up to two messages per cycle (two statuses
       from two banks, two vector words, or one of each), with statuses taking one of the two or every
       other message of a single lane. Both grants enter the event slots, where grants for one VOQ are
       added together and grants for one bank both enter its queue. A grant of exactly the reported slow
       backlog is taken as an off report, so the off message is left out. Four vector steps may be in
       flight, which keeps a vector pass at one message per cycle. The status delay bound is 8,320
       cycles of both lanes taking and the report handover 130 cycles.
     - ``make test-voq_ctl`` (2.000 messages per cycle offered two, 1.981 grants applied per cycle offered
       two with 40% of second grants on the first grant's VOQ or bank, status delay at most 27 cycles),
       ``obj/bcf_tb --dut=rtl --traffic=uniform,load=0.95,len=128-128 --seed=11``
   * - VR-11
     - Returned totals are 10 bits and a return carries up to 511 cells. A return lost at the egress
       followed by returns that add up to 512 cells or more before the next vector moves the total by
       more than 511, so the egress takes it and the repeat for old returns and ignores them. In the
       unit test with 10% of returns lost and balances up to 1,000 cells, 1 VOQ of 512 hit this.
     - Minor
     - None in the protocol. The specification states the limit under Returns, write-off and late cells,
       and the backstop writes the cells off. A wider total or a repeat sent after every return of 256
       cells or more would close it.
     - ``make test-voq_ctl`` (refresh case, counted and printed)
   * - VR-13
     - The control delivery bound summed stage times that held only while the message rate stayed low and
       no peer held the control class under XOFF. At 2.2 messages per cycle (128-byte packets over all
       VOQs) bcf_ctl's emitter needed three cycles of overhead per cell, messages waited near the 512-cycle
       limit, and the receive side raised XOFF on control when bcf_ctl fell behind, so grants and reports
       arrived later than CONTROL_BOUND and the remote adapters wrote off about 47,000 grants, many of
       which had arrived.
     - Serious
     - Every queue of the control path has an age limit, and a message or control cell that reaches it is
       dropped and counted. The receiver never raises XOFF on control. The bound is the sum of those
       limits, 2,010 cycles plus twice the fabric delay bound (4,410 at 1,200 cycles), and CONTROL_BOUND
       resets to 5,120, the reference model's default. bcf_ctl sends cells back to back and takes and
       hands on two messages of each kind per cycle.
     - ``make test-ctl`` (receive age and full drops counted exactly), ``make test-ctl-rate`` (2.2
       messages per cycle both ways), ``make test-link`` (control cells dropped at 64 cycles),
       ``make test-spray`` (control cells dropped at 96 cycles), the 128-byte run above
   * - VR-12
     - A bank took grants only while its event queue held 4 of its 12 entries or fewer, because 8 are
       kept for the items that can still arrive. Retries are served ahead of events while the queue
       holds fewer than 4, so under enqueues and job reports a bank often sat at the limit and stopped
       both grant lanes. Grants in bursts of two a cycle, 0.30 per cycle on average, then waited 54
       lane-cycles in 20,000 cycles, which bcf_ctl's 32-cycle age limit turns into lost grants.
     - Moderate
     - The event queue has 16 entries with the same 8 kept back, so a bank takes grants while it holds
       up to 8.
     - ``make test-voq_ctl`` (grant bursts beside enqueues and job reports, no lane waits)

Registers and resets
--------------------

Bringing up the register and reset testbench of the top showed four places where the specification
gave no outcome, was ambiguous or gave a bound that could not hold.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - bcf_ing_sched counts picks, jobs, early stops, cancelled picks and reports, and its unit test reads
       them, but the ING table had no index for them, so they answered where the specification says
       ERROR.
     - Minor
     - They are listed at ING 0x0030 to 0x0035. The four counters of 0x0300 to 0x0303 are kept apart.
     - ``make test-ing_sched``, ``make test-top`` (ING 0x0300, ERROR at 0x0304)
   * - RR-2
     - A GROUPS write in the first 4,096 cycles after a core reset meets the clear of the table, which owns
       its write port. Either the write is lost or the clear is broken.
     - Minor
     - An access during the clear answers ERROR, and the clear ends before STATUS.INIT_DONE rises.
     - ``make test-top`` (GROUPS after power-up and after the core reset)
   * - RR-3
     - The first access after an APB reset was bounded by 16 ``clk`` cycles of extra wait. With ``pclk``
       slower than ``clk``, the dropped access's acknowledge and the fall of its request take two more
       crossings at ``pclk`` before the next request can start.
     - Minor
     - The bound is 16 ``clk`` plus 8 ``pclk`` cycles.
     - ``make test-top`` (first access after each APB reset)
   * - RR-4
     - Outputs were low after a core reset "until the block is ready again". Before NODE_CFG the status
       refresh fills the control gather buffers of absent nodes, IRQ_DROP is set, and with IRQ_ENABLE
       written ``irq`` rose on a node that was not yet configured.
     - Minor
     - The outputs, ``irq`` included, stay low until NODE_CFG is written. Causes are still recorded and
       show on ``irq`` once it is written.
     - ``make test-top`` (outputs checked every cycle before NODE_CFG)
   * - RR-5
     - A class-count change closes classes 4 to 7 with packets queued in them. The specification dropped
       every grant for a closed VOQ, so a VOQ whose balance did not cover its backlog could not drain,
       and every such change ran into DRAIN_TIMEOUT and a flush.
     - Serious
     - Closed VOQs take grants during the drain, as bcf_voq_ctl already did. Only grants for flushed
       VOQs (until their next enqueue) and for disabled classes are dropped, and they are left out of
       the received count, so the egress writes them off and its conservation holds.
     - Not run (a drain that ends without a flush needs the class occupancy of bcf_ing_buf)
   * - RR-6
     - bcf_voq_ctl answers ING 0x0206 to 0x020C, which the ING table did not list, so software saw seven
       undocumented counters where the specification promised ERROR. The register header also lacked
       ING 0x020D, 0x020E and CTL 0x0010.
     - Minor
     - The ING table lists the seven counters, and the header has every index of the tables.
     - Not run (found by reading each unit's table port against the tables)
   * - RR-7
     - The mode sequencer flushed bcf_voq_ctl while the multicast engine could still hand a copy job of a
       flushed class to bcf_ing_buf. Freeing the multicast queue at the same time would let that job read
       freed buffers.
     - Serious
     - The flushes of bcf_voq_ctl and of the multicast engine go out together, and bcf_ing_buf is flushed
       only after both have reported done. A multicast packet admitted before the close and enqueued
       after the engine's flush is not handed to the engine, and the flush of bcf_ing_buf frees it.
       Admission stays closed through the apply cycle, so a disabled class never reopens for a cycle.
     - ``make test-top`` (a class-count change that cannot drain is flushed, ING:0100 counts the packets
       and the node runs on afterwards), the multicast side not run yet
   * - RR-8
     - A link leaves the mask while its peer holds XOFF for longer than DRAIN_TIMEOUT. The sequencer
       applied the new mask with the link's cells still queued, and they left late on a link outside the
       mask, past the reorder timeout of their destination.
     - Minor
     - At the timeout the sequencer pulses a flush for the affected links (``link_flush``), which spray
       answers by emptying their queues into LINK:0C0E (FU-14).
     - ``make test-top-mode-link-mask``, ``make tb-flush-rtl``
   * - RR-9
     - Both resets assert asynchronously, and each cleared flops whose outputs the other reset domain
       of the crossing sampled. A ``presetn`` fall in the setup and hold window of the edge that ends
       the setup phase of a core write cleared the launch while the request and its fields took it,
       so the core could run a write made of the new access's request and the previous access's
       address or data (a write of MODE_SHADOW turned into one of CTRL). A ``rst_n`` fall at the edge
       where a read answer was taken cleared the synchronized acknowledge and the answer fields, so
       PRDATA could mix read data and zeros with PSLVERR low.
     - Serious
     - Each reset reaches the other domain's flops through a synchronizer, two ``pclk`` edges after it
       falls, and the request fields follow the bus until the launch. The answer fields in the core
       have no reset, and the core takes a request only once it has seen the request low after its
       own reset. PREADY, PRDATA and PSLVERR still clear at once with ``presetn``.
     - ``make test-top-reset`` (each reset falls between ``pclk`` edges in the setup phase of a write,
       while an access waits and while an answer is taken, and must not change the launch, the
       synchronized acknowledge or CORE_READY, or an answer being taken, before the next edge). A
       zero-delay simulation cannot show the metastable outcome itself.
   * - RR-10
     - With the fix of RR-9 the bridge reset reaches the request flop four ``pclk`` edges after
       ``rst_n`` rises, while the core raises CORE_READY three ``clk`` edges after it and the APB side
       sees it two ``pclk`` edges later. With ``pclk`` at 100 MHz and a core access in its setup
       phase in that gap, the slave launched a request that the flop, still in reset, did not take.
       It then waited for an acknowledge that never came, and so did every later core access until the
       next core reset.
     - Serious
     - The APB side reads CORE_READY as 0 until the bridge reset has been released, so an access in
       the gap answers PSLVERR. CORE_READY still rises within 4 ``pclk`` plus 4 ``clk`` cycles.
     - ``make test-top-reset`` (five short core resets released at each ``clk`` phase of a 100 MHz
       ``pclk`` while STATUS is polled back to back) and ``make tb-system-restarts-rtl``

Multicast
---------

Building the replication engine showed where the Multicast rules left the engine, the dequeue engine
and the packer without an outcome.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MC-1
     - The group and the port of a multicast packet stop at bcf_ing_seg. Once the packet is queued nothing
       tells which nodes get copies or which port they leave on.
     - Serious
     - bcf_ing_buf hands them over with the enqueue (``bcf_mcast_enq_t``). The engine keeps a descriptor
       per queued packet, 512 per class, and a class holding 496 refuses new multicast packets at
       admission. Copies leave on the packet's TUSER port.
     - ``make test-ing_mcast`` (fill line, port of every copy), admission side not run yet
   * - MC-2
     - A group {3, 9} with node 9 ready when the copy to node 3 is issued: that copy keeps the buffers.
       Node 9 then turns unready, its copy is dropped, and no job frees the packet.
     - Serious
     - A release job (no rows, frees the packet) follows whenever no copy was left to free it, and an
       empty mask gets one too. Exactly one job per packet frees.
     - ``make test-ing_mcast`` (ready bits flipping during packets, frees counted per packet)
   * - MC-3
     - A copy cut short when its node turns unready leaves a partial packet open at the egress. The next
       copy on that stream starts with first_seg 0 but not where the partial packet ends, so the bad
       segment header rule discards it too.
     - Moderate
     - The stream's vcount moves on by the whole copy when it is issued, so the egress sees a gap and
       resynchronizes on the next copy's first_seg.
     - ``make test-ing_mcast`` (vcount of every copy), ``make test-egr_reasm`` (a copy stopped after 5 of
       its 13 cells and the next copy on its stream)
   * - MC-4
     - A copy to the adapter's own node had no stated outcome at the egress.
     - Minor
     - It is sent like any other copy and accepted under the incarnation rules, which the status vectors
       a node sends to itself satisfy. In mesh mode the own node is never ready and the copy is dropped.
     - ``make test-ing_mcast`` (copy to the own node issued), the egress side not run yet
   * - MC-5
     - One class with a full bucket and 6,009-byte packets to three nodes at MCAST_RATE 2,333. The engine
       reads four packets ahead while the bucket is not negative and charges each copy only when it is
       issued, so several packets are chosen against one level and their copies leave in bursts, up to
       72,093 bytes beyond a full bucket, the rate and one packet's copies.
     - Moderate
     - A class is not chosen again until every copy of its previous packet has been charged. The packets
       read ahead are then of different classes.
     - ``make test-ing_mcast`` (burst bound at MCAST_RATE 2,333 with 6,009-byte packets and at 7,072 with
       958-byte packets, three nodes each)
   * - MC-6
     - One class alone at MCAST_RATE 6,174 to 8,214 (12.1 to 16.0 bytes per cycle), always holding
       64-byte packets for a group of one ready node. With the fix of MC-5 the class was taken again only
       after the last copy of its previous packet was charged, five cycles after the packet was chosen,
       so it got one copy of 68 bytes in six cycles (11.3 bytes per cycle) whatever its rate.
     - Moderate
     - Every class reads up to four of its own packets and masks ahead without looking at its bucket,
       and the bucket is checked when a packet is taken in hand. At that point every earlier copy of the
       class is charged or is one of the two still on their way (the copy in the charge stage and the
       last copy of the packet in hand), and those two are counted against the bucket. The bound of
       MC-5 still holds and a class alone can take a packet every cycle.
     - ``make test-ing_mcast`` (one class alone at MCAST_RATE 6,174, 7,168 and 8,214 over 30,000 cycles,
       within a full bucket and two copies of its rate and within the bound of MC-5 at every copy, and
       at least 0.99 copies per cycle for one class at full rate, besides the cases of MC-5)
   * - MC-7
     - One class alone at MCAST_RATE 8,192 (16 bytes per cycle) on the top, kept holding 47 or more
       64-byte packets for a group of the own node, carried 11.0 copy bytes per cycle over 30,000 cycles.
       The engine was not the limit. Under the fix of IB-7 the dequeue engine took the first job of a
       packet only after the job that freed the packet ahead had sent its close, and that open then went
       round the pointer bank, so one packet of a class left in about six cycles.
     - Moderate
     - A first job that comes while a free job of its class is outstanding is chained to it and opens
       nothing. That free job's close reopens the queue at the next packet, and the chained job starts
       from the link entry of the last buffer (or from the pointer bank's answer when the packet ahead
       ended at the tail seen at the open). One-copy packets of one row leave one every two cycles
       for one class, and copies of one packet one per cycle, as Multicast jobs states.
     - ``make test-ing_buf`` (200 one-copy 64-byte packets of one class at 0.500 per cycle),
       ``make test-top-mcast-class-rate`` (16.114 copy bytes per cycle at a configured 16.000)

Ingress buffer
--------------

Finishing the mode-change flush and the multicast hand-over in bcf_ing_buf turned up these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IB-1
     - At 512 VOQs and 2,048 buffers the link RAM and the cap flags are addressed by fewer bits than a
       buffer number or a pointer row carries, so the reduced build leaves the upper bits unread and its
       lint fails.
     - Minor
     - The cap flag port and its write row take the width of the bank's own rows. The link RAM addresses
       keep the full buffer number and are asserted to lie inside the buffer count.
     - ``make lint-top-pnr``, ``make test-ing_buf`` (both sizes)
   * - IB-2
     - ENABLE is cleared with packets queued in classes 4 to 7, then classes8 goes from 1 to 0. After
       DRAIN_TIMEOUT the VOQ balances are returned, but the packets stay linked in their queues, ING:0100
       stays 0, and once the classes come back the old packets leave behind new ones on new credit.
     - Serious
     - bcf_ing_buf takes the sequencer's flush request. A walk through the pointer pipeline empties every
       queue of the flushed classes, counts its packets in ING:0100 and parks its chain, and a later pass
       hands the chains to the dequeue engine to be freed.
     - ``make test-ing_buf`` (flush phases, every buffer freed once, counts against the model),
       ``make test-top-mode-flush``
   * - IB-3
     - A flush that waited for the dequeue engine to free each chain, or for every open pick to close,
       hangs with ENABLE at 0: the packer cannot send, the pick in progress cannot end, and the chains
       queue up behind it.
     - Serious
     - Chains are parked in their pointer rows and handed out after ``flush_done``. A queue held open by a
       pick is tried in at most three passes and is otherwise flushed when the pick closes it (IB-10).
     - ``make test-ing_buf`` (a pick stalled through the whole flush, and one released after the first
       pass)
   * - IB-4
     - A change of class count always waits the whole DRAIN_TIMEOUT, because no unit reports that a
       class holds nothing.
     - Minor
     - bcf_ing_buf reports ``classes_empty`` per class: no buffer held and no admitted packet on its
       way in.
     - ``make test-ing_buf`` (classes holding packets read not empty, flushed classes read empty)
   * - IB-5
     - Admission did not close for a mode change, so packets of a class being drained kept arriving and
       the closed counter ING:0005 stayed 0.
     - Moderate
     - bcf_ing_seg takes two close masks per class, for the VOQs and for the multicast queues, and drops
       a packet of a closed queue as reason 4.
     - ``make test-ing_buf`` (closed packets counted in the flush phases)
   * - IB-6
     - A flush of the queues of classes while packets of those classes are still being written would
       pass their queues before their enqueue and leave them queued.
     - Moderate
     - bcf_ing_buf counts the admitted packets of each class until their last beat and starts the walk
       only when none of the flushed classes is on its way in.
     - ``make test-ing_buf`` (flush requested right after the close, with traffic)
   * - IB-7
     - The next packet's first multicast job opens its queue as soon as it is accepted, while the job
       that frees the packet before it is still walking. The open reaches the pointer row ahead of that
       job's close and returns the old head, so the next copy reads buffers that are being freed.
     - Serious
     - The dequeue engine takes a first multicast job only once every freeing multicast job has sent
       its close, which the pointer bank serves ahead of a later open.
     - ``make test-ing_buf`` (multicast jobs, every buffer read only while it holds its packet)
   * - IB-8
     - Two copies of one packet share a queue index. A stop meant for the first copy, raised after its
       walk has ended, lands on the second copy, which then ends early without a stop of its own.
     - Moderate
     - Rows of a copy carry a tag index that alternates from multicast job to multicast job, and a stop
       ends a walk only when the oldest row on its way carries the walk's own tag.
     - ``make test-ing_buf`` (stops during copies), found by reasoning
   * - IB-9
     - The packer would need a ready on its copy port, and bcf_ing_sched instantiates the packer, so the
       two units could not land in either order without a port left open.
     - Minor
     - The copy is taken with the job's first row, the only multicast row with ``pkt_first`` set, so
       bcf_ing_sched pops the engine's copy queue from the row handshake and the packer's copy inputs
       default to no copy.
     - ``make test-ing_sched`` (copies through a second packer, every cell checked)
   * - IB-10
     - With ENABLE at 0, picks hold VOQs of classes 4 to 7 open through a change of classes8 to 0. The
       flush passes over those queues three times and leaves them, while bcf_voq_ctl has cleared their
       backlogs and drops their grants. Once ENABLE is set again the picks send their cells, and the
       packets behind them are never sent or counted, and their buffers stay used for good.
     - Serious
     - A queue that a pick holds open is marked as owed. Its close flushes what the pick left, counts it
       in ING:0100 and frees its buffers, and until then the queue refuses new packets.
     - ``make test-ing_buf`` (a pick stalled through the whole flush, a packet for its queue refused,
       the rest counted and freed at its close)
   * - IB-11
     - With ENABLE at 0, a pick holds a VOQ of class 7 that was granted 24 cells, 3 of which have left,
       through a change of classes8 to 0. The flush clears the backlog and withdraws the offer, and the
       fence on the offer lifts after two walk visits although the pick has not reported. The VOQ then
       returns all 24 cells. Once ENABLE is set again the pick sends more cells with no credit behind
       them, the egress counts part of the return as excess and the cells as late, and the store takes
       cells that no grant reserved. An aging return has the same hole while a pick cannot send.
     - Serious
     - The picker answers every withdrawal once, with a release when no pick holds the VOQ and
       otherwise with the pick's job report. The fence on a withdrawn offer lifts only on that answer, so
       the balance is returned after the pick has taken its cells off it.
     - ``make test-voq_ctl`` (a pick open through a flush and through aging, 4 laps each)

Egress
------

Measuring bcf_egr_reord at a link cut and following multicast copies through bcf_egr_reasm turned up
these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - EG-1
     - A link cut at full load: 32 sources at 0.8 cells per cycle lose every cell they spray on link 3 from
       those in flight at the cut until 400 cycles after it. The release is then busy with the waiting
       cells of every source, and a skip decided by the window waited behind up to four full rows of
       other sources' cells. Five skips left 65 to 74 cycles after the oldest waiting cell had waited
       the timeout, against the 64 allowed.
     - Moderate
     - The window engine also stops while entries wait in the release queue (the limit is given in EG-6),
       so few entries wait ahead of a skip. The specification says that the bound holds while the
       release is busy.
     - ``make test-egr_reord`` (link cut, also checks that the last source resumes within 80 cycles of
       the rule replayed on the same arrivals)
   * - EG-2
     - The specification did not say on which ports of the egress a multicast packet leaves, nor how a
       copy stopped at its source or emptied by a full multicast share ends at the egress.
     - Minor
     - A multicast packet is followed in its own context {source, class} and leaves once, on the port its
       cells carry (the TUSER port at the source), with no packet event and with its store cells freed as
       multicast. A stopped or emptied copy is discarded as a gap and the next copy starts clean.
     - ``make test-egr_reasm`` (multicast: whole, stopped, idle and emptied copies beside unicast packets
       of the same source, every free checked for its multicast mark)
   * - EG-3
     - A node that only receives multicast from us hears nothing from us until its first refresh vector
       (up to REFRESH_PERIOD after reset). Every copy meanwhile is dropped there as from an unknown source,
       and our sequence numbers toward it move on by thousands, so once it knows us it drops or skips up
       to half of the sequence space more.
     - Serious
     - A copy goes only to a node that is ready and whose incarnation the source knows. Any other copy is
       dropped at the source and counted in ING:0302, and takes no sequence number.
     - ``make tb-mcast-one`` (reference model), ``make test-ing_mcast`` (copies only to ready nodes whose
       incarnation is known)
   * - EG-4
     - A resynchronization that takes any report with (r - grant count) modulo 1,024 from 1 to 511 as
       running ahead. A flow with FLOW_LIMIT 1,023 can hold more than 512 cells in flight, so a
       report 600 cells behind its grant count reads as 424 ahead, and the grant count would lose 600 cells
       of grants still on their way.
     - Moderate
     - A report counts as ahead only while the difference plus the flow's outstanding is below 1,024,
       since a report is never further behind than the outstanding grants. The specification states it
       with an example.
     - ``make test-egr_credit`` (resync: a grant held past the control bound, written off, then arriving,
       with conservation checked every 500 cycles), the guard itself is not reached by a test
   * - EG-5
     - A class whose requesting flows all have their rows busy in the bank pipelines keeps its port's
       DRR turn without being charged, because no pick fires. A flow that takes a data cell every cycle
       keeps its row busy, so the other classes of the port wait until it goes quiet. Found by the
       credit-latency proof of bcf_egr_credit_sched with busy rows.
     - Moderate
     - A try that finds every eligible flow of the class busy ends the class's turn, and the class
       keeps its deficit for its next turn.
     - ``make formal-egr_credit_sched_busy``, a known issue (fails), and ``make test-egr_credit`` (classes
       and isolation shares)
   * - EG-6
     - With the EG-1 fix alone, the same link cut built with the coverage options, or run at other seeds,
       left skips 66 to 86 cycles after the oldest waiting cell had waited
       the timeout. The 12-entry limit was checked before the two rows in flight arrived, so up to 27
       entries could wait ahead of a skip. A due source was also picked at skip priority for every row
       of its backlog, and each of those runs put up to 8 cells ahead of the skips of other sources.
       The threshold was one time unit longer than rounding needs.
     - Moderate
     - The release counts every cycle in which it gave room as a full row for the next two cycles, and
       stops at 20 entries, so at most 19 entries wait ahead of a skip. A run that skips ends at its last
       skip, and the cells behind it go in a later run. The threshold is the timeout in whole time units
       rounded up, plus one unit.
     - ``make test-egr_reord`` (link cut, built with the coverage options)
   * - EG-7
     - A remote adapter sends a status vector (control cells of 60 and 4 messages) every 400 cycles while
       data cells reach our egress. bcf_egr_credit took messages only while every bank's event queue held
       at most 2 of its 16 events, since 14 more could arrive before the stop took effect. Consumed cells
       and packet events put some bank past that often, and a cell of 60 messages needs 30 of its 32 cycles
       of lane age at two messages a cycle, so bcf_ctl dropped the tail of the cell (CTL:0012).
     - Serious
     - The bank event queues hold 32 events, so both lanes stop only above 18. More returns of a flow
       meet in a queue and are combined, and the specification states that a stale return combined
       with a newer one is not counted.
     - ``make test-egr_credit`` (lane age: control cells beside about one consumed cell a cycle, no
       message taken 32 cycles after its cell)

Control-path rules
------------------

Checking the control-path rules (returns with a total and a repeat, resynchronization on a report ahead
of the grant count, no late message, counts cleared at an incarnation change) in the credit exchange
model of the Protocol models turned up these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CP-1
     - A flushed VOQ returns 1 cell, and the return and its repeat with the next vector are both lost, so
       the backstop writes the cell off while the source's total still counts it. The egress's returned
       count then lags the source's total for good. A later return takes the dead cell off credit granted
       after the write-off, and a data cell of that credit arrives late, outside the store gate. Once the
       lag and a new return reach 512 cells the return is ignored as stale instead (model case CM-6).
     - Serious
     - After a backstop write-off the flow's returned count is unknown. The next return that the egress
       accepts takes only its own cells off the outstanding and sets the count to its total.
     - ``make model``, bcf_egr_credit unit test not written yet
   * - CP-2
     - A return stays in flight while later returns of its flow that add up to 512 to 1,023 cells arrive
       first. Its distance from the returned count is then 1 to 511, so it is taken as a new return and
       takes live credit off the outstanding (model case CM-7).
     - Moderate
     - None. The specification states the limit. Closing it needs the source to hold a VOQ's next
       return while its returned count is 512 or more cells ahead of a return it sent within CONTROL_BOUND,
       or a sequence number in returns. The model assumes the limit holds.
     - ``make model`` (under that assumption)
   * - CP-3
     - A flow toward our port 3 is granted at full rate with about 470 cells outstanding. One of its
       status messages is overtaken by a later one, and when it arrives it is 528 cells behind the grant
       count, because the cells of the grants issued since it was built have been consumed meanwhile.
       (r - grant count) modulo 1,024 is 496, and 496 plus the outstanding is below 1,024, so the egress
       took it for a report ahead of its count and set the count back by 528 cells.
     - Serious
     - A report is taken as ahead only when fewer than 512 cells were granted to the flow since the old
       copy, the same limit as for a loss. Without loss a report is then behind by less than 512.
     - ``make test-egr_credit`` (behind_busy case), ``make tb-seq-wrap-rtl``

Incarnation rule
----------------

These cases concern the rule that takes a peer's restart. The rule is checked with the restart model of
the Protocol models.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IR-1
     - A peer is reset twice or three times before any cell of the incarnations in between reaches us, and
       comes back two or three ahead of the value we hold. Every control cell of it is dropped as stale, its
       VOQs toward us keep their data without credit, and it drops our messages as wrong dst_inc, until
       our own core reset. After four such resets it is back at our value and is taken as no restart, with
       sequence numbers and windows out of step.
     - Serious
     - A restarted node marks its control cells with announce until it takes an answer from the peer. Any
       other src_inc, or announce while we do not answer the peer, is a restart, except within
       CONTROL_BOUND cycles of the last restart, first contact or end of our answer, which keeps a cell
       delayed across a restart from declaring one. A restart back to the value the peer still answers
       stays open and is a known issue.
     - ``make model`` (bcf_restart), ``make test-ctl`` (restart cases: two ahead, three ahead, four
       restarts, an overtaken announcing cell and cells of earlier incarnations in the hold)
   * - IR-2
     - A peer is reset four times and comes back at the value we hold. We take its restart by its announce,
       but it still takes the control messages and data cells that we sent to its earlier incarnation,
       because their dst_inc matches again. Its egress adopts our old received counts and its reorder
       window our old sequence numbers, and our VOQs toward it keep data without credit.
     - Serious
     - While a node announces toward a peer, it drops the messages of the peer's control cells that lack
       answer and counts them as wrong incarnation. It keeps announcing for CONTROL_BOUND cycles after the
       first answer, which an older cell without answer can overtake. The peer's data cells are dropped
       until that first answer, because grants can follow it at once. At first contact the status vectors
       sent before the handshake are dropped too, and the vector that each end sends on learning the
       other's incarnation carries answer and repairs them. A data cell of the earlier incarnation that
       arrives after the first answer stays open and is a known issue.
     - ``make model`` (bcf_restart), ``make test-ctl`` (unanswered case: cells without answer before and
       after the first answer, and past its hold)
   * - RS-1
     - P announces until CONTROL_BOUND after it takes N's first answer. An announcing cell that P builds
       near the end, carrying grants, is held 500 to 800 cycles longer in the fabric than the cells behind
       it, so P's first cell without announce clears N's answering and starts N's hold before it arrives.
       N then drops it as announce while not answering, in the hold, with all its grants, and P writes
       them off. The same happens at first contact after power-up, and to a node's own cells to itself.
     - Serious
     - A cell with the recorded src_inc and announce set that arrives in the hold while we do not answer
       is a late cell of the incarnation we hold. Its messages are taken, answering stays clear and the
       hold goes on. Only a cell with another src_inc is dropped in the hold. A restart of the peer back
       to the same value whose cells arrive in that hold is taken with its first announcing cell after
       the hold.
     - ``make model`` (bcf_restart), ``make test-ctl`` (late_announce case)
   * - RS-2
     - P's handshake with N ends, and P sends nothing more, so N, which last took an announcing cell of
       P, answers P with no end in time. P is reset four times about 2,300 cycles later, comes back at
       the value N holds and announces. N takes its cells as repeats, no restart is taken, and N's 10
       packets for P are never delivered. The bound on the open case assumed that answering ends about
       one round trip after the first cell.
     - Serious
     - When a node's announcing toward a peer ends and no message for the peer waits, bcf_ctl places a
       filler message for the peer in its gather rings. Its cell lacks announce and ends the peer's
       answering within GATHER_WAIT plus the delivery time. The open case is bounded from that, and
       from the peer's next status vector when the filler's cell is lost.
     - ``make model`` (bcf_restart), ``make test-ctl`` (quiet_end case)
   * - IR-3
     - Node N takes peer P's restart while a vector pass of N's walk is at P's rows. The restart steps
       clear P's rows from a few cycles after the notice, one row every two cycles, but entries that the
       pass read before a row's step, and messages of P's VOQs already waiting in bcf_voq_ctl, reach
       bcf_ctl after its gather buffer was discarded and leave with P's new incarnation. P's egress
       restarted with a grant count of 0 and takes an old received count of 2 as a report running ahead,
       so N's later reports look 2 cells short and live credit is written off once that much is
       outstanding.
     - Serious
     - bcf_voq_ctl counts each peer's restarts modulo 4, and a restart step stamps its row with the count.
       Statuses, returns and vector messages carry their row's stamp and are discarded and counted in
       ING:020F when it differs from the peer's count as they move on to a lane. Messages already in a
       lane toward the peer are marked at the notice and dropped at the lane's output, and one at the
       output is withdrawn in the notice cycle. The lanes keep their depth of two, their latency and two
       messages per cycle. The two-bit count relies on the restart hold, as the specification states.
     - ``make test-voq_ctl`` (restart in a vector pass)
   * - IR-4
     - bcf_ctl starts a 60-message cell toward P and takes P's restart notice while it reads the cell's
       15 rows. The header is built as the last row is read, with P's new incarnation, so the messages
       gathered for P's old incarnation leave under the new one.
     - Serious
     - A cell whose node's restart notice arrives between its start and its push is dropped, and its
       messages are counted in CTL:000E.
     - ``make test-ctl`` (restart during a cell)
   * - VR-14
     - The filler budget counted one filler per peer after a core reset, 63 in all. A node also announces
       toward itself, because its own cells follow the restart rule, and it places a filler for itself
       when that announcing ends. The reference model with two nodes sends two fillers from node 0, one
       to node 1 and one to itself.
     - Minor
     - Incarnations and restart and Credit protocol count the node's own filler, 64 in all. The rates are
       unchanged.
     - ``make tb-late-announce`` (fillers per sender and destination after each core reset, at most one,
       none in a cell with announce set)
   * - RS-3
     - P takes N's first answer at cycle 9,648 and announces through the hold that this starts, until
       14,768. At 14,706 N's first cell without announce reaches P, clears P's answering and starts P's
       hold again. P's announcing was tied to its hold, so it lasted until 19,826, and P, quiet by then,
       sent N no filler before it was reset at 17,399. N still answered P, took P's four restarts back to
       the same value as repeats, and no restart was taken (four-adapter run with node 1 quiet).
     - Serious
     - Announcing ends CONTROL_BOUND cycles after the take of the first answer, counted apart from the
       hold, so a later start of the hold does not move it.
     - ``make test-ctl`` (announce_end case), ``make tb-system-restart-quiet-rtl``
   * - VG-1
     - Node 3 takes node 1's restart at cycle 27,620, and bcf_voq_ctl holds both grant lanes, for every
       peer, until node 1's restart steps are done at 27,671. Two grants of node 0 for node 3's VOQ toward
       port 7, class 1 (8 cells each) wait behind them, reach bcf_ctl's receive age of 32 cycles and are
       dropped (CTL:0012). At cycle 51,025 node 3's vector reports 16 cells fewer than node 0 granted, and
       node 0 writes them off (EGR:0201) in a run without faults (four-adapter run, node 1 quiet and then
       reset four times).
     - Serious
     - bcf_voq_ctl holds only the restarting peer's grants, from its notice until its restart steps are
       done, and takes its two grant lanes independently. Before the first step it waits only for the
       grants of that peer already taken. Grants toward other peers wait at most the notice cycle.
     - ``make test-voq_ctl-restart-grants`` (longest wait of a grant toward another peer, no grant of the
       restarting peer taken before the steps are done), ``make tb-system-restart-quiet-rtl``
   * - PR-1
     - N holds offers of 12 cells for four VOQs toward node 3 while node 3 is not ready, and node 3
       restarts. bcf_voq_ctl clears the balances and takes the offers back without an eligibility event,
       but the picker has no restart input. Once node 3 is ready, VOQ 384 is picked with its old offer
       and sends 11 cells under the new incarnation, which has granted none. A pick that runs through
       the restart likewise sends its later jobs under the new incarnation, and its report takes their
       cells off the new credit.
     - Serious
     - The picker drops the peer's offers at the notice, takes events toward the peer as allowance 0
       until bcf_voq_ctl's restart is done, and cuts the picks toward the peer made up to the notice,
       whose later cells carry the peer's incarnation plus 2 and no sequence number and whose report
       carries 0 cells. The peer is not picked again until every cut pick has reported (Picks toward a
       restarted peer).
     - ``make test-ing_sched-restart``, ``make test-ing_sched`` (random restarts with the balances
       cleared)
   * - ER-1
     - Node 3 takes node 1's restart. bcf_egr_credit stops its intake from the notice until its 16
       clearing steps and a 72-cycle drain are over, about 90 cycles. Messages of nodes 0 and 2 wait at
       the heads of bcf_ctl's receive lanes, the messages behind them pass the 32-cycle receive age, and
       five are dropped (CTL:0012) in a run without faults (four-adapter run with node 1 quiet).
     - Serious
     - The clearing runs beside the intake. Messages of other peers are taken as usual, and a message of
       the restarted peer is taken in the cycle that clears its row or later, with the row's step brought
       forward for it. Only the notice cycle and a second row of the peer in the same cycle stop the
       intake, at most two cycles in a row. Picks stay off until the drain is over.
     - ``make test-egr_credit`` (restart_intake case), ``make test-egr_credit-restart-order`` (a
       known-issue check)
   * - ER-2
     - bcf_ctl takes no grant for 60 cycles while the 16 flows of node 6 are granted, so
       bcf_egr_credit's grant queue fills, and then node 6 restarts. bcf_ctl drops the grant it is
       offered in the notice cycle, but a grant of 8 cells to node 6 leaves 4 cycles after the notice,
       with node 6's new incarnation, after our egress wrote its credit off. Node 6 can spend it, and its
       cells then arrive as late cells beyond the store gate.
     - Serious
     - Each queued grant carries its peer's restart count modulo 4 and is dropped at the head when the
       count has moved on. A grant that leaves the banks while its peer's restart is under way is not
       queued. Their cells are part of the restart write-off.
     - ``make test-egr_credit`` (restart_grants case)

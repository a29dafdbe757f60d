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
     - ``make test-spray``, ``make test-ing_sched``, ``make tb-system-reset`` (model adapters only)
   * - DR-7
     - Credit granted before a node's reset is spent after it and breaks conservation at the new egress.
     - Serious
     - Incarnation fields in grants and data cells, stale cells dropped without consuming credit, sequence
       and balance restart toward a node whose incarnation changed.
     - ``make model`` (restart in the credit model), ``make tb-system-reset`` (model adapters only, the RTL
       system wrapper is not built)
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
     - ``make model``; XOFF hold run not run yet
   * - DR-10
     - Fixed 8-cell grants to one-packet VOQs reserve 15,000 to 30,000 cells of an 8,192-cell store.
     - Serious
     - A slow flow gets one grant at a time of its uncovered backlog, capped at the credit size.
          - ``make model``, ``make test-egr_credit`` (one-cell grants to 128 one-packet VOQs, peak live credit
       127 cells); 128-byte uniform run on the RTL not run yet
   * - DR-11
     - Packed cells are read about 2.7 times each, so store reads need 1.3 per cycle against 1.
     - Serious
     - Four store banks with two reads and one write per cycle.
          - ``make test-egr_reord`` and ``make test-egr_reasm`` (two reads per cycle); isolation run not run yet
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
     - ``make model``, ``make tb-hotspot`` (model DUT only)
   * - DR-14
     - Status messages can overtake each other and leave a wrong status until the next vector.
     - Minor
     - No status generation is kept. The specification bounds the error by one refresh period.
     - ``make model``
   * - DR-15
     - One VOQ could not reach 400 Gb/s with 16-cell jobs and a 10-cycle report loop.
     - Minor
     - A pick takes the whole allowance and jobs run back to back.
     - ``make test-ing_sched`` (single VOQ throughput), ``make tb-single-voq`` (model DUT only)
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
     - ``make synth`` not run yet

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
     - Each node accepts only the newest incarnation of a peer or its successor. Only control cells declare
       a restart, and anything else is dropped and counted.
          - ``make model``, ``make test-ctl`` (incarnation rules), ``make test-egr_reord`` (wrong incarnation)
   * - SR-6
     - A strict-priority class takes every grant of a port, and a lower class's partial packet passes its
       idle limit and is discarded with no fault.
     - Serious
     - Idle time counts only while the flow has credit outstanding or its VOQ reports off.
     - Not run yet (bcf_egr_reasm test)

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
       50,000-cycle window 6.7% off, so the 3% target is still missed)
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

Faults found in bcf_spray, bcf_link and bcf_ctl after their first landing.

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
       first_seg row of the header table now says that 0xFF applies to data cells.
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
     - The specification now counts control bytes in the deficits, so the links are level in bytes of both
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
     - ``make test-ctl`` (nodes unready for 2,000 cycles at a time, every message sent within 712 cycles of
       being taken or counted as dropped, the oldest after 523)

Review of bcf_voq_ctl
---------------------

A later review of bcf_voq_ctl worked small-packet load and absent nodes through the unit. The failing cases
are reproduced by ``make test-voq_ctl`` on the design as it was.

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
     - bcf_voq_ctl takes the ready vector. Vectors, statuses and returns are built only for ready nodes,
       messages that were waiting when a node fell unready are discarded and counted, and a node whose
       ready bit rises gets a status vector.
     - ``make test-voq_ctl`` (unready nodes: 24 absent nodes get nothing, a node back from an unready spell
       gets its vector and the egress view matches the model)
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
     - None in bcf_voq_ctl. Granting slow flows only while the grants since their report do not cover the
       reported backlog, as for normal flows, would make the off message unnecessary.
     - Not run at the top level (found by reasoning and by the small-packet unit test)

Registers and resets
--------------------

Bringing up the register and reset testbench of the top showed two places where the specification
gave no outcome.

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
   * - FU-7
     - Mesh mode with two peers of six links each and uneven load. Every choice for one peer pulled the
       other group's deficits to its own level, so neither group stayed level (up to 5,200 bytes apart
       within a group of four links).
     - Serious
     - In mesh mode the floor, the ceiling and the rejoin level apply within the group of the last choice
       only, and a link that moves to another group starts at that group's smallest deficit. Deficits
       that drifted apart can no longer leave a cell without a link, because the lowest candidate takes
       it when no candidate beats all others.
     - ``make test-spray`` (two peers of six links and three of four, each group within 256 bytes; links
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

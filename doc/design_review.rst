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
     - ``make test-spray``, ``make test-ing_sched``
   * - DR-7
     - Credit granted before a node's reset is spent after it and breaks conservation at the new egress.
     - Serious
     - Incarnation fields in grants and data cells, stale cells dropped without consuming credit, sequence
       and balance restart toward a node whose incarnation changed.
     - ``make model`` (restart in the credit model); four-adapter reset run not run yet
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
     - ``make model``; link-cut run not run yet
   * - DR-14
     - Status messages can overtake each other and leave a wrong status until the next vector.
     - Minor
     - No status generation is kept. The specification bounds the error by one refresh period.
     - ``make model``
   * - DR-15
     - One VOQ could not reach 400 Gb/s with 16-cell jobs and a 10-cycle report loop.
     - Minor
     - A pick takes the whole allowance and jobs run back to back.
     - ``make test-ing_sched`` (single VOQ throughput)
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
          - ``make test-spray`` (a rejoining link starts at the deficit of the link chosen last, a known issue)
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
     - ``make test-egr_credit`` (strict idle, flow_waiting stays low over 150,000 starved cycles); the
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
     - ``make test-egr_credit-held`` (port held at its share by a slower egress), a known issue: the
       sources still get between 0 and 8 eighths in one window
   * - CS-5
     - A normal flow was granted up to FLOW_LIMIT whatever backlog it reported, which ties up store space
       for credit that comes back unused. A normal status from a vector has no backlog at all.
     - Minor
     - Grants stop once the cells in flight since the latest report cover its backlog, and SLOW_THRESHOLD
       stands in for an unknown backlog.
     - ``make test-egr_credit`` (basic, 130 cells granted where 720 were before)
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
       makes one since claims count beyond outstanding credit (DR-1 showed 38 before, 0 now).
   * - CS-8
     - A flow at full rate loses a grant. With 512 cells or more granted since the copy the 10-bit count is
       ambiguous, and below that the report already counts grants issued after the copy, so the loss is
       not found while the flow runs and holds part of its FLOW_LIMIT.
     - Serious
     - A saturating count of the cells granted since each copy keeps a busy flow from wrong write-offs.
       Finding the loss while the flow runs is not solved, and the specification states the limit.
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
     - None yet. The specification states the behaviour.
     - ``make test-egr_credit`` (SR-3 shows the first extra grant, not the throttling)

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

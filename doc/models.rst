Protocol models
===============

The credit protocol runs over control cells that can be lost or overtaken, and part of its state is read
and written back later by a pipeline. We check both with two small Murphi models at the smallest sizes at
which their events collide. model/bcf_credit.m follows the messages between a source VOQ and the egress
flow that credits it. model/bcf_voq_pipe.m follows one bank of the bcf_voq_ctl pipeline cycle by cycle. In
both models a message or event that the receiving state does not expect is an error, and every
counterexample found while writing them is listed at the end as a directed test.

Running the models
------------------

``make model`` turns each model into C with rumur (Debian package ``rumur``), compiles it with
``cc -O2 -mcx16`` into build/model/ and runs the checker. The target fails when rumur or the compiler is
missing, when rumur rejects a model, and when a checker reports an error, a cover that is never hit
included. Each checker leaves its log in build/model/ under the model's name. The target is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 34

   * - Checker
     - States
     - Search (invariants, assertions, covers)
     - Liveness pass
   * - bcf_credit_restart
     - about 8.82 million
     - 1,337 s, no error, every cover hit
     - not finished
   * - bcf_credit_flush
     - about 3.44 million
     - 927 s, no error, every cover hit
     - not finished: 4,408,773 constraints, about 470 proved per second
   * - bcf_credit_late
     - over 23.7 million
     - stopped unfinished after 38 minutes, no error up to then
     - not reached
   * - bcf_voq_pipe
     - 1,217,352
     - 131 s with its liveness pass
     - proved
   * - bcf_restart
     - 3,549,162
     - no error, every cover hit
     - proved, 508 s in all

The credit checkers ran side by side from build/model/ (the ``make model`` recipe, not the target end to
end) on the 8-core build machine while other jobs kept its load average between 50 and 65, each with
eight threads. The restart and flush runs finished their search, in 22 and 15 minutes. None is within five
minutes there, and the liveness pass, which proves each state's constraints one at a time, did not
finish, so the two liveness properties of the credit model are not checked. The model needs a further
cut before they are. The candidates are the late-grant run, whose larger balances
make it the biggest, and the request path, which could carry a vector and its repeated return as one
message. The flush and late-grant figures come from checkers that still held the cover "source drops
stale cell", which changes nothing in their runs. bcf_restart was run with
``make model RUMUR_MODELS=bcf_restart`` on the same shared machine beside Verilator builds, at a load
average of about 22, and the whole target took 8 minutes 47 seconds with the rumur and cc steps. That is
past the five-minute limit, and the model has not been run on a quiet machine. The credit model keeps its
single restart, which the present incarnation rules take the same way.

Credit exchange model
---------------------

bcf_credit.m holds one source node with one VOQ and one egress node with that VOQ's flow at one port. It
follows the control-path rules of the Interface Specification: returns carry the VOQ's returned count as a
total and are repeated with the next vector, a report ahead of the egress's grant count resynchronizes it,
messages are delivered within their bound or dropped, and an incarnation change clears the counts at both
ends. Three paths join the two nodes:

* the grant path, which carries grants and the egress node's own status vectors,
* the request path, which carries status messages, status vector entries and returns,
* the data path.

Any cell on a path can be delivered next or lost, so paths both reorder and lose. A message sent into a
full path is lost like any other, and a repeated return is a message of its own, so it can be lost apart
from its vector. The source keeps the VOQ's backlog, balance, received count, returned count, whether it
has returned credit since its last vector, and the incarnation it holds for the egress node. The egress
keeps the flow's status, outstanding credit, grant count, old count, returned count, the received count of
the latest report, and the incarnation it holds for the source, plus the port's used store cells. Both
sides follow the Interface Specification, sections Credit protocol and Incarnations and restart, except
where the decisions below say otherwise.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - Model
     - Full size
   * - Port store share
     - 2 cells
     - PORT_SHARE
   * - Credit size (normal grant)
     - 2 cells
     - 4, 8 or 16 cells
   * - VOQ backlog
     - 0 to 2 cells
     - buffer limits
   * - Slow threshold
     - 2, so a slow VOQ lacks one cell
     - SLOW_THRESHOLD
   * - Received, grant and returned counts
     - modulo 6
     - modulo 1,024
   * - Messages in flight on the grant path
     - 1
     - no limit
   * - Messages in flight on the request path
     - 2 (a vector and its repeated return)
     - no limit
   * - Data cells in flight
     - 1
     - no limit
   * - Restarts, flushes and late grants
     - one restart of either node, one flush, or one grant delivered late
     - any, and no late message

The model checks these properties:

* Port conservation. Issued equals consumed plus returned plus written off plus outstanding. The model keeps
  the four counters as their difference, because the counters themselves grow without bound.
* The store is never overcommitted. Used cells plus outstanding credit stay within the share, no data cell
  is taken without outstanding credit, no return exceeds the outstanding, and no grant lifts a balance above
  the share.
* Credit is never created or lost unseen. The outstanding covers all live credit (grants in flight, the VOQ's
  balance, and data cells and returns in flight that the egress will still take) plus the grant cells that
  were lost and not yet written off. The lost-grant rule never writes off more than was lost.
* Returns are never taken twice. The cells the source returned that the egress has not taken yet, less
  those a backstop wrote off, stay below half the modulus and are part of the live credit above. A
  return never takes off more than the outstanding, so no excess is seen without a late grant.
* No resynchronization without a late grant. A report ahead of the grant count is an error in every run
  but the one that delivers a grant late.
* No permanent credit leak. From every state a state with no outstanding credit can be reached.
* No VOQ is left holding data without credit. From every state a state with the VOQ empty can be reached.
  In the run with a late grant this is what shows that a resynchronization never stops the egress
  granting a flow that asks for credit.

A restart, a flush or a late grant could otherwise lead the model out of a trap. Each run has a budget of
one, and the liveness properties must also hold in the states reached after it is spent. The late grant
is the only case in which a message outlives its bound. It stands for a fault the age limits are meant to
rule out, so in that run the checks on store share, data without credit and the ghost counts are off, and
only conservation and the two liveness properties are checked. ``make model`` builds one checker per run
(restart, flush, late grant) from the same file by setting FIRST_RUN and LAST_RUN.

Time is not modelled, so each timer becomes a condition on what is still in flight:

* The old count is taken whenever no grant and no report of the flow is in flight. Every grant it covers
  has then reached the source or been lost, and every report still to come was sent after that. This is
  the youngest old count that CONTROL_BOUND allows, so it is the one most likely to write off a grant that
  is merely slow.
* Grants wait while half the modulus has been granted since the old count, which stands for a copy age
  that is short next to the grant rate. The rule that skips busy flows is therefore not exercised.
* A further slow grant may follow the newest one at any time, which covers every REORDER_TIMEOUT.
* Refresh vectors leave only while the request path is empty, and the egress node's own vectors are
  modelled only while the source does not know its current incarnation.
* The backstop fires only on a silent flow: nothing of it in flight, no balance at the source, its lost
  grants written off and its latest return repeated. This stands for a WRITEOFF_LIMIT above AGE_LIMIT,
  REFRESH_PERIOD, the data latency and the time the lost-grant rule needs.
* A return is never overtaken by half the modulus of later returns of its flow (decision 14).
* The rule on grant cells in flight in the normal rows is kept only in the run with a late grant, the one
  run where it can go wrong, to keep the other runs small.

Only differences of counts matter, and both ends clear their counts when an incarnation changes. While
the VOQ and the flow agree on both incarnations, the model therefore shifts every count of that pair
(the messages in flight included) so that the egress's grant count and returned count are 0. This merges
states that differ only in where the counts stand and changes no outcome.

With one grant in flight, grants are never reordered among themselves. The request path holds two
messages under the control-path rules, and with two grants in flight as well the runs do not end within
five minutes.

The model leaves out the second source, because a run with two flows had not finished after 8 million
states and five minutes (the model still takes FLOWS = 2). It also leaves out any two of a restart, a flush and a late
grant in one run, a second restart (so the 2-bit incarnation never wraps), a late status or return,
data sequence numbers and the reorder window, the scheduler's choice among flows, the two lanes of each
path (a path already reorders freely) and the rate limits of the control path, whose overload the model
sees only as loss. With a slow backlog of one cell, the one-cell grant for a flow known only from a
vector is the same as any slow grant.

Pipeline model
--------------

bcf_voq_pipe.m holds the RAM row of one VOQ (occupancy, balance, last status sent, received count), the
bank's merge queue, the pipeline stages, the row written in the previous cycle, the register that carries
eligibility events to the picker, and the picker's state for the VOQ (eligible, allowance, job in flight,
report sent). It checks the two-stage pipeline (read, then modify and write) and the three-stage pipeline
(read, modify, write) in one run, from two start states.

Every cycle the model chooses its inputs: an enqueue of one cell, a grant of up to two cells, an aging scan,
a pick, the job report of the dequeue engine, and whether another row takes the bank's read port. A read and
a write of the same address in one cycle return the old row, which is the case that forwarding must cover.
Occupancy and balance stay within 3 cells and the received count is kept modulo 4. Because the model has a
single row, every event merges and the merge queue holds one entry.

The model checks that the balance and occupancy never go negative in a read-modify-write, and that a pick
never takes more cells than were granted and not yet sent, or more than are queued. When the bank and
picker are idle (nothing queued or in the pipeline, no eligibility event on its way and no job in flight),
the row must equal the counts of what went in and out, its status must match its occupancy and balance and
equal the last status message sent, and the picker must mark the VOQ eligible exactly when it holds data
and balance, with the smaller of the two as allowance. From every state a state with the VOQ empty and no
job in flight can be reached. If the picker ended a job when the dequeue engine finished it, instead of at
the report's own eligibility event, the model finds a cell sent without credit within a few cycles, which
confirms the rule of DR-2 in the Design review.

The model leaves out the other rows of the bank except as cycles in which the read port is taken, status
refresh scans, flush and the data path behind the picker.

Restart model
-------------

model/bcf_restart.m checks the incarnation rules of the Interface Specification (Incarnations and
restart) on their own. Two nodes exchange control cells that carry src_inc, dst_inc, announce and answer,
and each node keeps the recorded incarnation of the other, the two flags and the hold. Either node can
restart at any time, four times in all, which is enough to come back to the incarnation its peer holds.
Cells can be lost and are delivered in any order within the delay bound. Time moves in ticks, a cell is
delivered or lost within one tick of being sent, and the hold lasts two ticks, so that it covers a cell
sent just before a restart that is taken just after the tick. Up to two cells can be in flight in each
direction. The two nodes are a symmetric type, so a state and its mirror image are explored once.

Each life of a node is numbered in the model, and its incarnation is that number modulo 4. Cells carry
the life of their sender and answers the life they answer, which the hardware cannot see. Announcing
ends two ticks after the answer that ends it is taken, on a count of its own, so a hold that starts again
meanwhile does not move the end. A node sends a cell without announce in the tick its announcing ends,
which stands for the filler or for the messages already waiting for the peer. Like any cell it can be lost, and a cell sent into a full path is lost. The
model checks four properties:

* A restart is taken only from a cell of a newer life than the one recorded. No old cell declares a
  restart, and no cell of the current life declares a second one.
* Every cell of the life that the receiver records is accepted, so no message of it is lost to the
  handshake. This covers a late announcing cell in the hold.
* Announcing ends only on an answer to the current life.
* From every state the pair can come to agree (liveness): each node holds the other's current life and
  neither announces nor answers. A quiet pair, with nothing in flight and neither flag set, always agrees.

The specification leaves one case open, a restart back to the incarnation that the peer still answers
while the life it answers has not ended its announcing or has lost a cell without announce since, or
while an answer to it or one of the node's own cells with it is still in flight. A ghost flag per life
records that its announcing ended and nothing without announce was lost since. The model takes no restart
that would enter the case, and checks the properties above on every other run. Answering that outlasts
the end of the answered life's announcing with nothing lost and nothing in flight is not part of the
case, so a peer that goes quiet and then restarts four times is checked. The covers show that a restart back to the same incarnation, a restart two and
three ahead, a restart taken from a cell without announce, repeats while the answer is lost, late
announcing cells kept in the hold (of the recorded life, and of a newer life whose restart is taken after
the hold), and old cells dropped in the hold all occur.

The model leaves out messages and everything a restart does to them, other peers, the gather wait, age
limits and timing of status vectors (a node may send at any time), and whether a late cell of a newer
life changes the earlier life's credit state before its restart is taken. Core reset and the NODE_CFG
write are one step.

Decisions for the specification
-------------------------------

The models needed these decisions. The Interface Specification states all of them except item 7, where it
takes the course that the item gives as the alternative. Items 11 to 13 are rules of the bcf_voq_ctl
pipeline. Items 14 to 16 come from the control-path rules, and items 17 and 18 from the restart model.

1. CONTROL_BOUND covers a round trip. The old count must be older than the time from the issue of a grant
   until a report that the source sent after the grant arrived reaches the egress. A count only one control
   latency old writes off grants that are merely slow (CM-1).
2. A loss d found by the received count is written off only if d is 1 to 511, d is not more than the
   outstanding, and fewer than 512 cells were granted since the old count was taken. The 10-bit grant count
   cannot tell 0 cells from 1,024, so the egress needs a count of cells granted since the old count that
   saturates at 512. A flow at 400 Gb/s is granted about 0.46 cells per cycle and reaches 512 cells in about
   1,100 cycles, which is less than one round trip, so a flow at full rate has its lost grants found only
   once it slows down.
3. Control cells carry the receiver's incarnation as dst_inc, and their messages are dropped when it is
   wrong. The src_inc of such a cell is still recorded, and a restart it shows still takes effect (CM-2,
   CM-3).
4. Data cells never record or change a peer's incarnation. A data cell from a peer not yet known is dropped.
5. At a restart of either node, the source's received count and the egress's grant count and old count for
   that flow return to 0, and a node sends a vector to a peer as soon as it learns the peer's incarnation,
   at first contact as well as at a restart.
6. A grant for a flushed VOQ is dropped and not added to the received count, so the egress finds it lost
   and writes it off. The balance that a flush discards goes back in a return message. A lost return is
   repaired by the repeat with the next vector, and left to the backstop only when the repeat is lost too.
7. A return never includes credit that a pick may still spend (CM-5). In the pipeline model the aging
   scan returns only the balance above the occupancy, because the picker may hold an allowance of up to
   the occupancy that the row does not show yet. A VOQ held back for longer than WRITEOFF_LIMIT would then
   have its credit written off and its cells would arrive late. The alternative returns the whole balance
   after the offer has been withdrawn and the picker has answered, which is what the Interface
   Specification does (Returns, write-off and late cells). The pipeline model does not include the
   withdrawal or the answer.
8. WRITEOFF_LIMIT must be above AGE_LIMIT plus the data latency plus the time the lost-grant rule needs
   (REFRESH_PERIOD plus 2 x CONTROL_BOUND), so that the backstop meets only dead credit (lost data cells and
   lost returns).
9. A slow flow may be granted again each time its newest grant is older than REORDER_TIMEOUT. The model
   allows the next grant at any time and finds no harm, so any timeout is safe.
10. Status messages can overtake one another, and the egress takes whichever arrives last. The liveness
    checks pass with this, because the next vector repairs the status (DR-14).
11. bcf_voq_ctl forwards to the modify stage the row in the write stage (three stages only) if it is the
    same row, and otherwise the row written in the previous cycle, when the read was issued. The result of
    the RAM for a read and a write of one address in one cycle is never used (CM-4).
12. The picker ends a job only on the eligibility event that carries its job report, and a merged event
    keeps the report's mark. A pick uses the picker state of the start of the cycle, so an eligibility
    event that arrives in the cycle of the pick is ignored. A merge queue entry holds at most one job
    report.
13. The status message of a VOQ is decided in the same read-modify-write, against the last status in the
    row, and leaves in the order of the eligibility events.
14. A return's total tells an old return from a new one only while a return in flight is overtaken by
    fewer than half the modulus of later returns of its flow (CM-7). The model assumes it.
15. After a backstop write-off the egress's returned count of the flow is unknown, and the next return
    it accepts takes off only its own cells and sets the count to its total (CM-6).
16. A resynchronization takes the report's received count as the grant count and as the old count, and
    clears the count of cells granted since the old count. The search finds no resynchronization without a
    late grant. That a resynchronized flow keeps being granted until its VOQ is empty is the liveness
    property of the late-grant run, whose pass did not finish (see Running the models).
17. An announcing cell with the recorded incarnation that arrives in the hold while the receiver does not
    answer is a late cell. Its messages are taken and answering stays clear (RM-3).
18. A node sends its peer a cell without announce when its announcing toward the peer ends, a filler
    when nothing else waits, so that the peer's answering ends without waiting for traffic (RM-4).

Counterexamples
---------------

Each case below is a failure that a model finds without its fix, and the models pass with the fix. Each
case is meant as a directed test of the unit named, and the last column says which exist.

.. list-table::
   :header-rows: 1
   :widths: 6 30 20 24 20

   * - Case
     - Stimulus
     - Expected
     - Seen without the fix
     - Fix and test
   * - CM-1
     - An empty VOQ receives two one-cell packets, so a slow and then a normal status go out, both with
       received count 0. The slow status arrives and the egress grants one cell. The grant reaches the VOQ,
       which sends its cell. The normal status is delivered after that and before the data cell.
     - No write-off. The data cell consumes the cell, and the flow ends with nothing outstanding, written
       off or late.
     - With an old count one control latency old, the count already holds the grant. The late status writes
       off one cell as lost, and the data cell then finds nothing outstanding and is late.
     - Decision 1. ``make test-egr_credit`` (CM-1 case)
   * - CM-2
     - A VOQ reports slow. Its node restarts (incarnation 0 to 1), gets one packet and reports slow with
       the new incarnation. Before that report arrives, the egress grants one cell with dst_inc 0, and the
       grant reaches the restarted source.
     - The restarted source drops the grant and counts it. When the egress sees incarnation 1 it writes off
       the cell. The balance stays 0.
     - With dst_inc checked on data cells only, the source takes the grant. The egress writes the cell off
       at the restart, and the source's data cell then arrives with nothing outstanding.
     - Decision 3. bcf_ctl unit test, not written yet.
   * - CM-3
     - A VOQ with a balance above its backlog returns one cell (dst_inc 0). The egress node restarts
       (incarnation 1), and then the return arrives.
     - The return is dropped and counted. The new flow's outstanding is unchanged.
     - Without the dst_inc check on control cells, the return is taken off the new outstanding and would
       cancel credit granted by the new incarnation.
     - Decision 3. bcf_ctl unit test, not written yet.
   * - CM-4
     - On an idle bank, three events for one VOQ on three cycles in a row: a grant of one cell, an enqueue
       of one cell, a grant of one cell (two stages). With three stages: a grant of one cell, an idle
       cycle, then an enqueue and a grant of one cell together. The RAM returns the old row when read and
       written in one cycle.
     - Occupancy 1, balance 2, and the VOQ eligible with an allowance of 1.
     - With forwarding only from the stages still in flight, two stages end with occupancy 0 and balance 2,
       so a queued cell is never eligible. Three stages end with balance 1, so a granted cell is lost
       until the backstop.
     - Decision 11. bcf_voq_ctl unit test, not written yet.
   * - CM-5
     - A VOQ holds 2 cells and 1 cell of balance and is eligible with an allowance of 1. An aging scan for
       it enters the bank, and the picker picks the VOQ before the scan's read-modify-write.
     - The scan returns nothing, since the balance is not above the occupancy. The job report leaves
       occupancy 1 and balance 0.
     - When the scan returns the whole balance, one cell goes back to the egress and the job sends one cell
       on the same credit. The job report then drives the balance below 0.
     - Decision 7. bcf_voq_ctl unit test, not written yet.
   * - CM-6
     - A VOQ is granted 1 cell and flushed, so it returns the cell (total 1). The return and its repeat
       with the next vector are both lost, and the backstop writes the cell off. The flow is then granted
       2 cells, which the VOQ returns unused (total 3).
     - The egress takes the 2 cells off and ends with nothing outstanding.
     - The egress's returned count is still 0, so d = 3, which is half the modulus of the model, and the
       return is ignored as stale. With a smaller lag the dead cell is taken off the new credit instead,
       and a data cell in flight then finds nothing outstanding.
     - Decision 15. bcf_egr_credit unit test, not written yet.
   * - CM-7
     - A VOQ returns 1 cell (total 1), and that return stays in flight while the flow is granted and
       returns 4 more cells in later returns that arrive first (total 5).
     - The old return is ignored as stale.
     - d = 1 - 5 modulo 6 = 2, below half the modulus, so the old return is taken as new and takes
       live credit off the outstanding.
     - Decision 14, a limit of the design. Not covered by a test.
   * - RM-1
     - A node sends a cell with incarnation 0, restarts to 1 and sends again. Its peer takes the cell of
       incarnation 1 first, at first contact, and the cell of incarnation 0 arrives a tick later. The hold
       is one tick, shorter than the delay bound.
     - The old cell is dropped.
     - The old cell is taken as a restart back to incarnation 0, so the pair ends up apart.
     - The hold covers the delay bound. ``make test-ctl`` (restart cases: cells of incarnations 0, 1 and 2
       after a restart to 3)
   * - RM-2
     - Both nodes fresh. Node 1 sends a cell and restarts four times, back to incarnation 0, before the
       cell arrives. Node 0 takes it at first contact and answers, and node 1 takes the answer.
     - Node 0 takes node 1's current life.
     - Node 1 ends its announcing on an answer to its first life, and node 0 never takes the current one.
     - None. It is the open case of the Interface Specification, and the model leaves it out.
   * - RM-3
     - Both nodes fresh. Node 1 takes node 0's first cell and answers it. Node 0 takes the answer, sends
       an announcing cell during the hold that the answer starts, and sends a cell without announce when
       its announcing ends with the hold. Node 1 takes the second cell first.
     - The late announcing cell is accepted, since it belongs to the life that node 1 records.
     - The cell without announce cleared node 1's answering and started its hold, and node 1 then dropped
       the late cell as announce while not answering, in the hold, with all its messages.
     - A late announcing cell of the recorded incarnation is kept in the hold. ``make test-ctl``
       (late_announce case)
   * - RM-4
     - Both nodes fresh. Node 0 takes node 1's announcing cell and answers, and node 1 takes the answer.
       A later announcing cell of node 1 reaches node 0 as a repeat, and node 1's announcing ends with its
       hold. Node 1 sends nothing more while node 0 still answers it, and then restarts four times, back
       at the incarnation node 0 holds.
     - Node 0 takes the restart when the new life announces, and node 1 takes no message meant for its
       first life.
     - Node 0's next cell still answers, with the dst_inc of node 1's first life, and node 1 takes its
       messages and ends its announcing on it, so no restart is ever taken.
     - A node sends a cell without announce when its announcing ends (the filler). ``make test-ctl``
       (quiet_end case)

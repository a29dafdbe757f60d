# Bebhionn-CF

Bebhionn-CF is a fabric adapter for a 64-node cell-switched chassis, written in SystemVerilog. Packets
enter on a 1,024-bit AXI4-Stream port, wait in 8,192 virtual output queues until the destination grants
credit, and leave as cells of up to 256 bytes sprayed over 12 fabric links of 128 bits. Cells from up to
64 sources are put back in order per source, reassembled and sent on a 1,024-bit egress stream to 16
ports. The core runs at 450 MHz on the ASAP7 reference flow, and the registers sit on APB4.

## Block diagram

```
              +-------------+   +-------------+   +--------------+   +-----------+
 AXI-S in --->| bcf_ing_seg |-->| bcf_ing_buf |-->| bcf_ing_sched|-->| bcf_spray |==> 12 x bcf_link ==> links
              +-------------+   +------+------+   +------+-------+   +-----+-----+         ||
                                       | enq             ^ elig            ^ control        ||
                                +------v------+          |           +-----+-----+          ||
                                | bcf_voq_ctl |----------+           |  bcf_ctl  |<=========++ control cells
                                +------^------+  status, returns --->+-----+-----+          ||
                                       +---------- grants -----------------+ statuses       ||
                                                                           v                ||
              +---------------+   +---------------+   +----------------+                    ||
 AXI-S out <--| bcf_egr_reasm |<--| bcf_egr_reord |<==|  data cells    |<===================++
              +-------+-------+   +-------+-------+   +----------------+
                      | packets, frees    | consumption
                      v                   v
                   +----------------------------+        +----------+
                   |       bcf_egr_credit       |--------| bcf_regs |<--> APB, irq
                   +----------------------------+ grants +----------+
```

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | `bcf_pkg.sv`, units in `ing/`, `fab/`, `egr/`, `top/`, wrappers in `common/`, file lists `*.f`, lint waivers `lint.vlt` |
| `dv/` | unit testbenches, the top-level SV testbench (`dv/top`), the C++ reference model (`dv/model`), the C++ harness (`dv/tb`), proof wrappers (`dv/formal`), the coverage plan and exclusions (`dv/coverage`), the mutant scripts and table (`dv/mutants`), test inputs (`dv/tests/cases`) |
| `model/` | rumur models of the credit protocol (`make model`) |
| `doc/` | the Interface Specification, the Design review and the Protocol models |
| `include/bcf_regs.h` | C register header |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the package, on the full and the reduced build of bcf_top and on the RAM wrappers with their macros |
| `make elab` | Yosys reads the full build once with its hierarchy and the flat reduced build, and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench, the model self-test, the top-level SV tests, the harness smoke runs on the model and on the RTL top, and the directed top-level cases |
| `make coverage` | merges the line and user coverage data that every simulation run of `make test` writes, reports line and branch points per module, and fails under 90% or when a cover point of `dv/coverage/plan.tsv` is not hit |
| `make formal` | the SymbiYosys proofs that pass, two at a time (`FORMAL_JOBS`), the two long ones first (`make formal-<name>` runs one, see `dv/formal/unit.mk`) |
| `make mutants` | the rows of `dv/mutants/mutants.tsv`, deliberate one-line test bugs, each applied to a copy of the tree and run against its test, after that test has passed once on an unmutated copy (a test that fails there leaves its rows unscored and fails the run). A test's rows start as soon as its own unmutated run has passed, the tests with the most rows first, on `MUTANT_WORKERS` workers (half the cores). Under `.ci/run` a test that is also a check of its own is not run a second time unmutated, and the runner takes that check's verdict instead (`MUTANT_CI_RESULTS`) |
| `make model` | the rumur models of the credit protocol, one checker per run (outside CI) |
| `make obj/bcf_tb` | the C++ harness, with the Verilated top when `rtl/top/bcf_top.sv` is present |
| `.ci/run` | what CI runs, ending with `N passed, N failed`. The checks share a pool of three slots for every four cores (6 on 8 cores), at most two of them Verilated top builds or the mutant runner, in the order of `make -s checks`, which lists the proofs and the builds that other checks wait for first. Its latest figures are under CI time |

`obj/bcf_tb` takes the options of the requirements' command lines, including multicast traffic
(`--traffic=mcast,...` and `mcast=` beside uniform traffic), mesh mode (`--mode=mesh --peers=1|2`, links wired
end to end) and `--system=4 --reset-at=N`, with `--resets=K` for K resets of node 1 in a row. `--mode-change=KIND:VALUE@CYCLE` (links, tcs, credit, reorder or
mode) makes a mode change through the shadow registers and MODE_CTRL in mid-traffic, on the RTL top, and ties
every flushed packet to ING:0100. `--fault=retdrop:L@C` loses the next control cell carrying a return,
`--fault=xoff:L@C` holds a link under XOFF, and `--dut-links` gives the DUT its own link mask.
`--fault=announce:NODE@C` (or `announce:all@C`, with C 0 for bring-up) gives a node's control cells toward a
DUT the fabric's longest delay while they carry announce and the shortest once they do not, so the last
cells of a handshake arrive after the sender's first cell without announce. In the four-adapter system
`--traffic=uniform,...,quiet=NODE:FROM-TO` keeps a node from sending or receiving packets between two
traffic cycles. Every run
counts the control words on the DUT's links both ways and prints their share of the link bytes. With
`--dut=rtl` the four-adapter system runs four Verilated bcf_top instances in one process, joined through
the fabric model by the C++ harness.

| Command | What it runs |
| --- | --- |
| `make tb-smoke`, `make tb-smoke-rtl` | a short uniform run on the model and on the RTL top (in `make test`) |
| `make tb-link-break tb-control-loss tb-all-voqs tb-cell-boundary tb-seq-wrap tb-strict-idle` | the directed top-level cases on the model (in `make test`). `TB_DUT=rtl` runs them on the RTL top, and all but tb-all-voqs are in `make test` on the RTL top too |
| `make tb-mcast-one tb-mcast-all tb-mcast-self tb-mcast-down` | multicast groups of one node, of all 64 nodes, of nodes including the DUT, and toward a node whose links go down, on the model (in `make test`). One and self also run on the RTL top in `make test`, and `make tb-mcast-all-rtl` takes about 20 minutes and runs outside CI |
| `make tb-mesh-short` | a short mesh run with two peers, on the model and on the RTL top (in `make test`) |
| `make tb-return-loss tb-small` | returns lost on two links, repaired by later totals and repeats, and 128-byte packets over every VOQ, on the model (in `make test`). On the RTL top `make tb-return-loss-rtl` is in `make test` and `make tb-small-rtl` is a known-issue check |
| `make tb-late-announce tb-system-late-announce tb-system-restart-quiet` | the restart handshake on the model (in `make test`): late announcing cells at first contact between the DUT, one peer and the DUT itself, and after node 1's restart in the four-adapter system, where nothing may be written off (EGR:0201 and EGR:0202 stay 0 at every node, IRQ_CREDIT_LOST stays clear on the RTL) and every packet must arrive, and node 1 going quiet during its first-contact announcing and then reset four times, where node 1 must send every peer a cell without announce (its filler or a waiting message) before the first reset, every peer must take the restart once and every packet to or from node 1 offered after it is back must arrive. In all three runs each DUT's last control cell toward every node must lack announce, and every harness run fails when a DUT sends one node two fillers after a core reset or a filler in a cell with announce set. On the RTL top `make tb-late-announce-rtl` and `make tb-system-restart-quiet-rtl` are in `make test` and `make tb-system-late-announce-rtl` runs outside CI |
| `make tb-system-restarts`, `make tb-system-restart-same`, `make tb-system-restarts-rtl` | node 1 of four adapters reset three times 300 cycles apart, so that it comes back three incarnations on, or four times, back at the incarnation its peers hold, on the model (three in `make test`, four a known-issue check), and three times on the RTL top (in `make test`: 3,482 packets offered, 79 lost to the reset and each tied to it, 0 mismatches, the restart taken by 3 of 3 peers) |
| `make tb-ctl-age`, `make tb-ctl-age-rtl tb-late-class-rtl` | node 1's status vectors every 400 cycles beside data into the DUT, the DUT's traffic to itself and its traffic to node 1, with no received message dropped, on the model and on the RTL top (both in `make test`, CTL:0011 and CTL:0012 stay 0 in all five phases on the RTL), and a class 5 status and a class 6 grant from node 1 after a change to 4 classes, on the RTL top (in `make test`), where the DUT must count no malformed message (CTL:000B 0), count the grant once (ING:0201 1) and grant the class 5 flow |
| `make tb-mode-links-rtl tb-mode-tcs-rtl tb-mode-credit-rtl tb-mode-reorder-rtl tb-mode-xoff-rtl tb-mode-mesh-rtl` | mode changes in mid-traffic on the RTL top: a link leaving the mask, 8 classes to 4 and back, the credit size up and down, the reorder timeout, fabric and mesh, and a link leaving the mask while held under XOFF with cells queued (in `make test`) |
| `make tb-errors-rtl` | the error program on the RTL top (`--inject=errors`, beside light traffic from the DUT to one node): packets the ingress must drop, malformed, misdirected and wrong-incarnation control and data cells, CRC, framing and RX FIFO errors on the links, duplicate, stale and beyond-window cells, the store and the multicast share filled, a reassembly gap, a bad first_seg and an idle packet, an excess return, a lost grant, two backstop write-offs, and cells received while ENABLE is 0, with each counter checked against the count the specification gives from a base read once first contact with every node is over (in `make test`) |
| `make tb-flush-rtl` | a link leaving the mask and a change to 4 classes, both flushed after a DRAIN_TIMEOUT of 16 cycles (`--drain-timeout`), on the RTL top with both of the DUT's links (8 and 9) held under XOFF from 1,000 cycles before link 8 leaves the mask, so that cells wait in link 8's queue at the change (in `make test`) |
| `make tb-small-128 tb-small-128-2down tb-small-64 tb-small-64-2down tb-incast-remote tb-incast-dut` | 128-byte and 64-byte packets over every VOQ with 12 and 10 links, and status incasts beside 128-byte load, outside CI (`-rtl` for the RTL top where listed in `dv/tb/tb.mk`) |
| `make test-top-map test-top-reset test-top-irq` | the SV top-level tests: the register map and header, each reset alone in mid-traffic with an access in the first cycle after it, interrupts (in `make test`) |
| `make test-top-mode-flush` and the other `test-top-*` cases of `dv/top/unit.mk` | each mode change in mid-traffic at the SV level, credit for VOQs flushed by a mode change or a restart, the reorder timeout changed under traffic, fabric to mesh and back, multicast groups (in `make test`) |
| `make test-top-restart-counts test-top-flush-job-credit test-top-mcast-class-rate` | restarts of a remote adapter (node 1, played by the testbench) while our vector pass reads our VOQs toward it, ENABLE cleared while jobs run and their classes flushed, and one multicast class alone at MCAST_RATE 8,192 with 64-byte packets to our own node, against its rate and the burst bound (all three in `make test`) |
| `make test-top-malformed-status test-top-message-forms` | control messages from a settled remote adapter (node 1). The first sends kinds 4 to 7 and a status of 3 in a status message and in either entry of a vector message each counted once in CTL:000B with IRQ_DROP raised and the flow's state unchanged, a good slow status beside a bad one still taken and granted. The second sends non-zero kind 0 messages, returns with reserved bits, repeats at, ahead of and behind the flow's total, fillers between and after messages, and a class 5 status after a change to 4 classes, each against the counters the specification gives (both in `make test`, while `make test-top-grant-reserved test-top-disabled-grant` are known-issue checks) |
| `make tb-uniform tb-uniform-2down tb-hotspot tb-isolation tb-single-voq tb-mcast-uniform tb-mesh tb-system-reset` | the requirements' runs, outside CI. `TB_DUT=rtl` runs them on the RTL top, and `make tb-system-reset-rtl` runs the four-adapter reset with four RTL instances |
| `make synth`, `make synth SYN_CONFIG=pnr` | Yosys synthesis and OpenROAD timing at the slow ASAP7 corner, unit by unit, full size or the reduced build, failing on any negative slack (see Synthesis) |
| `make pnr` | the reduced netlists, then the OpenROAD flow on every unit of the reduced build at the slow and fast corners, and one table of the results, failing on any miss (see Place and route) |
| `make gate-reset`, `make gate-test` | the gate-level checks of the reduced build's netlist (`build/syn/pnr/bcf_top.v`, override with `GATE_NETLIST`), which neither target builds. gate-reset starts the netlist in Icarus with every flop unknown, holds both resets low for 32 clk cycles, releases them, polls BRIDGE.CORE_READY and STATUS.INIT_DONE over APB and fails at the first unknown control output (s_axis_tready, m_axis_tvalid, m_axis_tlast, tx_valid, tx_start, irq, pready, pslverr) from halfway through the reset to 2,048 cycles after INIT_DONE, or when INIT_DONE is not set 16,384 cycles after the release. gate-test runs `dv/top/tb_top_gate.sv` (reset values, a register written and read back, NODE_CFG, 8 packets through and the drain) with the netlist in place of the RTL in Verilator. Both replace each cell instance by the gates and UDPs of the ASAP7 models without their specify blocks (`dv/gate/strip_cells.py`, `dv/gate/inline_cells.py`), print one verdict line with the run time and peak memory, and fail when a file is missing or the build fails |

The reduced configuration `BCF_CFG_PNR` (512 VOQs, 2,048 buffers, same field widths) is selected by
defining `BCF_PNR`. The SV top-level tests run on it, and `make pnr` lays out its units.

## Features

Unicast packets cross the RTL top in fabric mode and in mesh mode, and so do multicast copies to groups of one
node and to groups that include the adapter itself. The reference model checks every packet and every copy
(`make tb-smoke-rtl`, `make tb-mesh-short-rtl`, `make tb-mcast-one-rtl`, `make tb-mcast-self-rtl`).
Copies to all 64 nodes (`make tb-mcast-all-rtl`) have not run on the current RTL.

The mode sequencer closes admission per class, ends a drain on class occupancy and on spray's link queue
counts, flushes bcf_voq_ctl, the multicast engine, bcf_ing_buf and the link queues after DRAIN_TIMEOUT,
applies the new values together and raises IRQ_MODE_DONE once. Every mode change runs in mid-traffic on
the RTL top with every packet checked by the reference model (`make tb-mode-links-rtl` and its siblings)
and at the SV level (`make test-top-mode-flush` and its siblings). In `make test-top-mode-link-mask` link 9
leaves the mask with cells in its TX queue under XOFF, and the change must flush them after DRAIN_TIMEOUT,
set FLUSHED and count them in LINK:0C0E.

Control messages move between bcf_voq_ctl, bcf_ctl and bcf_egr_credit in two lanes each way. Every queue
on the control path has an age limit past which a message or control cell is dropped and counted, and the
receiver never holds the control class under XOFF. Returns carry the VOQ's returned total and are repeated
with the next status vector, so a lost return is repaired without the backstop, and a report that runs
ahead of the egress's grant count resynchronizes it. We call these the control-path rules below. With
128-byte packets over every VOQ the RTL top delivers every accepted packet, but below the throughput target
(see Known issues), and status incasts from every remote adapter or from the DUT's own 8,192 VOQs lose
nothing. Each unit below also runs in its own testbench against a model written from the specification.

| Unit | Test | Shown there |
| --- | --- | --- |
| bcf_ing_seg, bcf_ing_buf | `make test-ing_buf` | one beat per cycle accepted at 16 sizes from 64 to 9,216 bytes, one buffer read per cycle through queue changes, every bank pattern with no conflict, every unicast row read once, the mode-change flush with every flushed packet counted in ING:0100 and every buffer freed once (a pick released after the first pass, and one stalled through the whole flush whose remaining packets are flushed when the pick closes), admission closed per class, class occupancy, multicast descriptors with `mcast_full` admission, multicast copy and release jobs beside unicast picks, with stops, one-copy multicast packets of one class at one every two cycles |
| bcf_voq_ctl | `make test-voq_ctl` | two message lanes out (2.000 messages per cycle when offered two) and two grant lanes in (2.000 grants applied per cycle), grant bursts at 0.3 per cycle never held back, the 4 bytes of each packet in the backlog, the buffers held and over-cap flag in VOQ_STATE, returned totals with a lost return repaired by its repeat, discarded returns repaired, totals cleared at a peer restart, no message read before a peer's restart step sent after the notice (a restart in a vector pass with its messages held in the lanes, counted in ING:020F), grants toward the other peers taken throughout a peer's restart and none toward the restarting peer taken before its steps are done (`make test-voq_ctl-restart-grants`, other peers' grants waiting at most 1 cycle against bcf_ctl's 32-cycle receive age), events on one VOQ in every order and spacing with per-VOQ credit conservation, 2.99 events per cycle without loss, one offer per one-packet job, status delay within the specification's bound, nothing sent to unready nodes, all 8,192 VOQs at once, a normal VOQ reporting again once its grants cover its last report or SLOW_THRESHOLD cells after a vector, a vector to a peer at first contact, a pick held open for four laps through a flush and through aging with nothing returned before its report and the rest returned after it (24 cells granted, 8 sent, 16 returned) |
| bcf_ing_sched | `make test-ing_sched`, `make test-ing_sched-restart` | cell packing checked cell by cell, 445.6 Gb/s from a single VOQ of 9,216-byte packets, jobs ended when the destination falls unready, picks toward a restarted peer cut with their later cells under its incarnation plus 2 and their reports at 0 cells, no cell under a peer's new incarnation beyond what it granted (offers held while the peer was unready and events with the old allowances after the notice set nothing, and a pick of 200 cells held up by spray is cut), counters at ING 0x0300, the group table written and read back, 400 multicast copies through the packer with every cell checked (node, sequence numbers, vcounts, copies cut by ready falls); the engine inside bcf_ing_sched is instantiated but not driven by this test |
| bcf_ing_mcast | `make test-ing_mcast` | the multicast replication engine alone: class token buckets, one group read per packet, one copy or counted drop per cycle in node order, exactly one freeing job per packet, the burst of one class within a full bucket, the rate and one packet's copies, one class alone at its rate up to one copy per cycle, multicast stream vcounts, copies only to ready nodes whose incarnation is known |
| bcf_spray | `make test-spray` | control cells dropped and counted at the 96-cycle age limit, the link queues' empty flag held low under XOFF, bytes level within two cells, the input never waits, XOFF for 20,000 cycles on one node's only link leaves the other nodes' rate unchanged, rejoin at the smallest deficit, mesh groups kept level by themselves, each mesh peer's control cells in turn over its own group (also after a link moves to the other peer), control cells alone from reset with uneven reach, 129-cell data queues in the RAM wrapper with room for the late cells of every destination that falls at once, the queue flush of a mode change, a mesh peer kept ready through one job's burst |
| bcf_link | `make test-link` | no control XOFF from the receiver, aged control cells dropped within 64 to 68 cycles and counted, back-to-back cells of every length at one word per cycle, CRC against zlib, XOFF both ways, cut cells, one framing error and one IRQ_CRC_ERROR per run of words without start, keepalive loss and return, nothing sent or taken before NODE_CFG, no cell started while ENABLE is 0 |
| bcf_ctl | `make test-ctl`, `make test-ctl-rate` | a grant and two bcf_voq_ctl messages taken per cycle and two grants and two other messages per cycle handed on at receive (2.198 taken of 2.2 offered and 2.200 handed on at receive, none lost), the age limits of the receive lanes and the 64-cycle wait for a full node dropping and counting exactly what is past them, gathering per node, parsing, incarnation rules, zero in unused header fields, messages unsent after 512 cycles dropped and counted, a grant and a bcf_voq_ctl message taken in the same cycle (1.899 messages per cycle taken of 1.9 offered to 63 nodes for 100,000 cycles, none lost or reordered), two non-grant messages per cycle on receive, messages of every class handed on with 4 classes, no message of a peer's older incarnation handed on after its restart notice (each counted in CTL:000E), restarts two, three and four incarnations ahead taken, repeated announcing cells while an answer is lost, cells of another incarnation delayed across a restart dropped in the hold, an announcing cell overtaken by the peer's first cell without announce kept in the hold with its 8 grants, a filler cell without announce sent 608 cycles after our first answer (hold 400, GATHER_WAIT 200) with no message waiting, a peer's filler neither handed on nor counted as malformed, a peer's restart four times over after a quiet spell taken, a received status of 3, in a status message or in either entry of a vector message, dropped and counted as malformed while the good messages beside it are handed on, and a cell toward a peer whose restart notice arrives while it is read dropped and counted |
| bcf_egr_reord | `make test-egr_reord` | in-order release at one cell per cycle, two losses skipped within one timeout, sequence wrap with a missing cell, segment maps of padded packets, a link cut at full load with every skip within the timeout plus 64 cycles while the release is busy |
| bcf_egr_reasm | `make test-egr_reasm` | packets rebuilt behind the real reorder unit at lengths 65, 66, 67, 1,499 and 9,215, a packet ending on a cell boundary next to a 39-cell packet, discards, one egress beat per cycle, multicast contexts beside unicast flows (whole, stopped, idle and emptied copies, the port of each copy, no packet events, frees marked multicast), cells without a segment header freed as they arrive after a lost cell, at an unsynchronized context and after an empty copy entry, with the store empty again at the reset value of IDLE_LIMIT |
| bcf_egr_credit | `make test-egr_credit` | two messages per cycle on two lanes (2.000), status vectors in control cells of 60 and 4 messages every 400 cycles beside about one consumed cell per cycle with no message reaching the 32-cycle lane age, one-cell grants to 1,024 one-packet VOQs over every source, port and class (0.992 per cycle), returned totals with a lost return repaired by its repeat, a repeat after the backstop and a stale return, five stale returns of one flow combined in its bank's event queue and each counted, a status taken in one cycle beside a return of its flow still counting as the flow's report, the resynchronization, a 600-cell-old status of a busy flow not taken as a report ahead, per-port conservation checked every 500 cycles, a class whose flows are busy giving up its turn, the DR-1 and second-review store cases, one-cell grants to one-packet VOQs, 8 sources sharing a 100 Gb/s port evenly, a lower class starved by a strict class without counting idle time, a busy flow's lost grant found, late cells, per-flow deficits with the cells of grants made while a flow was served alone paid back, the waiting flow's claim and the reserve passed on when its packet completes, a covered slow flow turned off at the egress once its credit is used, a peer's restart while other peers' control cells walk into the lanes with the intake stopped for at most two cycles in a row and no message reaching the lane age, and grants queued for a restarted peer dropped instead of reaching its new incarnation |
| bcf_regs, bcf_top | `make test-top-map`, `test-top-reset`, `test-top-irq`, `test-top-mode-*` | four small SV tops over shared drivers and monitors: reset values after power-up and after a core reset, every PSTRB lane, unmapped and read-only addresses, `include/bcf_regs.h` against the register map, table access, interrupts through IRQ_ENABLE to irq and W1C, each reset alone in mid-traffic during a core read and write, an access in the first cycle after each reset, TREADY gated by INIT_DONE, CONFIGURED and ENABLE, each mode change in mid-traffic, credit for a VOQ flushed by a mode change or a restart, the reorder timeout under traffic, multicast groups |
| wrappers | `make test-common` | FIFO against a queue model, cell CRC against zlib, the ASAP7 macro tiling of the RAM wrappers against the behavioral wrappers |
| reference model | `make test-model`, `make test-model-restart-same` | per-packet verdicts through a 12-plane fabric stand-in, a peer's messages without answer dropped while we announce to it (until CONTROL_BOUND after its first answer, at once with CONTROL_BOUND 0) and its data cells dropped until that answer, a restart held off by the answer's hold, a peer restarting two and three times before any of its cells gets out, or four times and back at the incarnation we hold, a control cell of an incarnation in between delayed past the restart and dropped in the hold, and a restarted peer announcing on while the answers to it are lost, an announcing cell of the held incarnation kept as a late cell in the hold, a filler when announcing ends, and a report far behind a busy flow not taken as ahead |
| harness | `make tb-link-break` and the other directed cases | a link cut mid-cell, lost control cells, lost returns, all 8,192 VOQs at once, cell boundaries next to 39-cell packets, sequence wrap with a lost cell, a partial packet behind a strict class, mode changes in mid-traffic, each with every loss tied to a fault |
| bcf_egr_window | `make formal` | in-order release, each cell released under its own sequence number and at most once, and skips only for a cell beyond the window or after REORDER_TIMEOUT (7 in the proofs), bounded at depth 9 with cells beyond the window (`make formal-egr_window`, 23 s) and at depth 19 with cells arriving in the first 8 cycles and within the window (`make formal-egr_window_timeout`, 323 s), where a cover reaches a timeout skip at step 18 (`make formal-egr_window_cover`); the same properties run as SVA in every simulation |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress beats accepted per cycle (unit) | 1 | 1.000 | `make test-ing_buf` |
| Buffer reads per cycle through VOQ changes (unit) | 1 | 1.000 | `make test-ing_buf` |
| Single VOQ throughput, 9,216-byte packets (unit) | 400 Gb/s | 446.6 Gb/s | `make test-ing_sched` |
| Offers to the picker per cycle, one-packet jobs (unit) | 0.98 | 1.000 | `make test-voq_ctl` |
| Messages out of bcf_voq_ctl per cycle, offered two (unit) | 1.9 | 2.000 | `make test-voq_ctl` |
| Grants applied by bcf_voq_ctl per cycle, offered two (unit) | 2 | 2.000 | `make test-voq_ctl` |
| Messages through bcf_ctl per cycle, each way (unit) | 2.2 | 2.198 taken, 2.200 handed on | `make test-ctl-rate` |
| Messages taken by bcf_egr_credit per cycle on two lanes (unit) | 2 | 2.000 | `make test-egr_credit` |
| One-cell grants to one-packet VOQs over every source, port and class (unit) | 0.98 per cycle | 0.992 | `make test-egr_credit` |
| Longest intake stop at a peer's restart, beside other peers' control cells (unit) | at most 2 cycles in a row | 1 cycle, oldest message 30 cycles after its cell | `make test-egr_credit` (restart_intake) |
| Oldest message in bcf_ctl's receive lanes, control cells beside about one consumed cell per cycle (unit) | under 32 cycles after its cell | 29 cycles | `make test-egr_credit` |
| Reorder release per cycle (unit) | 1 cell | 1.000 | `make test-egr_reord` |
| Reorder wait added by the reorder path, 99.9th percentile (unit) | at most 64 cycles | 44 cycles | `make test-egr_reord` |
| Spray byte spread over 12 links (unit) | within two cells (512 bytes) | 240 bytes | `make test-spray` |
| Control bytes on the links at 2.2 messages per cycle, GATHER_WAIT 64 (unit) | under 5% | 12.1%, missed | `make test-ctl-rate` |
| Per-source share of a 100 Gb/s port, 8 sources, every 50,000-cycle window (unit) | within 3% of one eighth | 0.988 to 1.011 | `make test-egr_credit` |
| Multicast class rate against MCAST_RATE (unit) | within 2% | within 0.13% | `make test-ing_mcast` |
| Multicast copies per cycle, 64-byte packets to one node, every class / one class (unit) | none set / at least 0.99 | 1.000 / 1.000 | `make test-ing_mcast` |
| Multicast copy bytes of one class alone over 30,000 cycles from a full bucket, 64-byte packets to one node, at MCAST_RATE 6,174 / 7,168 / 8,214 (unit) | at least the rate less a bucket and two copies | 365,772 / 423,980 / 485,248 against a rate of 361,757 / 420,000 / 481,289 | `make test-ing_mcast` |
| Multicast copy bytes of one class beyond a full bucket plus the rate (unit) | at most one packet's copies | within it by 27 bytes (6,009-byte packets to three nodes), 82 bytes (958-byte packets to three nodes) and 48 to 64 bytes (64-byte packets to one node) | `make test-ing_mcast` |
| One-copy 64-byte multicast packets of one class through bcf_ing_buf per cycle (unit) | 1 (one copy per cycle) | 0.500 (see Known issues) | `make test-ing_buf` |
| Multicast copy bytes a cycle of one class alone on the RTL top over 30,000 cycles, MCAST_RATE 8,192, 64-byte packets to our own node | 16.000, less a bucket and two copies over the span | 16.114 | `make test-top-mcast-class-rate` |
| Multicast copy bytes of that class beyond the rate from any moment on, on the RTL top | at most 5,188 (a bucket, one copy and 64 cycles of link delay at the rate) | 4,684 | `make test-top-mcast-class-rate` |
| Mutants killed, of 30 one-line test bugs | 30, at most two waived | 28 killed, m32 waived as equivalent (an elaboration check of a parameter), m17 survives and is waived as unreachable by a passing test (see the known issues) | `make mutants` |
| Reorder release in order and at most once, skips only beyond the window or after the timeout (bounded proofs) | proved | passes at depth 9, and at depth 19 with arrivals limited as above | `make formal` |
| A requesting flow of bcf_egr_credit's scheduler granted within 12 cycles (bounded proof) | proved | passes at depth 18 on bitwuzla (332 s of wall time in the latest full run) | `make formal-egr_credit_sched`, in `make formal` |

The requirements' runs on the RTL top use 64 nodes, a fabric delay of 200 to 1,200 cycles and 200,000
cycles after warm-up. Every packet's verdict comes from the reference model, and none of the runs below
had a mismatch. The first table was run on the current RTL with the harness that CI builds. The second
was run on RTL without the control-path rules and has not run on the current RTL.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered over offered into and out of the DUT, uniform 64 to 9,216 bytes at 95% load, 12 links | at least 0.99 | 1.0020 in, 1.0012 out | `make tb-uniform TB_DUT=rtl` |
| Cycles with TVALID high and TREADY low in the same run | 0 (one beat per cycle) | 0 | `make tb-uniform TB_DUT=rtl` |
| Control bytes on the DUT's links in the same run | under 5% | 2.15% into, 2.28% out of the DUT | `make tb-uniform TB_DUT=rtl` |
| Reorder wait, 99.9th percentile (replayed, see the known issues) | at most 1,064 cycles | 1,189, missed | `make tb-uniform TB_DUT=rtl` |
| Isolation, 8 sources on one 100 Gb/s port, worst source in a 50,000-cycle window | within 3% of one eighth | 34.6% off, missed | `make tb-hotspot TB_DUT=rtl` |
| Other ports during the hotspot run | at least 0.99 | 0.9950 | `make tb-hotspot TB_DUT=rtl` |
| Recovery after link 3 is cut at full load (replayed), every loss tied to a fault | within 3,048 cycles | 5,286 cycles, missed | `make tb-hotspot TB_DUT=rtl` |

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered over offered with links 4 and 9 down | at least 0.99 | 1.0068 in, 1.0021 out | `make tb-uniform-2down TB_DUT=rtl` |
| Single VOQ | 400 Gb/s | 425.2 Gb/s of 421.3 offered | `make tb-single-voq TB_DUT=rtl` |
| Unicast beside multicast of class 6 at MCAST_RATE 1,024 | at least 0.99 | 1.0264 in, 1.0039 out | `make tb-mcast-uniform TB_DUT=rtl` |
| Multicast class rate in the same run | within 2% of MCAST_RATE | 2.00 of 2.00 bytes per cycle | `make tb-mcast-uniform TB_DUT=rtl` |

Overload and small packets on the current RTL, each with no mismatch:

| Run | Expected | Measured | Make target |
| --- | --- | --- | --- |
| Every remote adapter turns its 128 VOQs toward the DUT at once, beside 128-byte load | nothing lost, every VOQ empty after the drain | 0 mismatches, every VOQ empty, 1,186 messages dropped by age at the DUT | `make tb-incast-remote-rtl` |
| The DUT turns on all 8,192 VOQs at once, beside 128-byte load | the same | 0 mismatches, every VOQ empty, 727 messages dropped by age at the DUT | `make tb-incast-dut-rtl` |
| Lost returns on two links | nothing outstanding after the drain | 0 mismatches, conservation held | `make tb-return-loss-rtl` |
| 128-byte packets over every VOQ at 95% load, 12 links | at least 0.99 delivered, no loss | 0 mismatches, 0.7117 in, 0.9953 out, control bytes 9.88% in and 8.64% out | `make tb-small-rtl` |
| 64-byte packets over every VOQ at 95% load, 12 links (same length as above) | the same | 0 mismatches, 0.8316 in, 0.9963 out | `obj/bcf_tb --dut=rtl --traffic=uniform,load=0.95,len=64-64 --seed=11 --warmup=10000 --cycles=60000 --drain=60000` |

### CI time

The latest full run of `.ci/run`, in a clean clone with an empty HOME and ccache on 8 cores, took 2,420 s
of wall time and 15,841 s of CPU, with 84 checks passed, 0 failed and the known-issue checks failing as
listed. That is past the half-hour aim (see Known issues). It ran beside synthesis jobs at a load average
of 8 to 16, and CPU time on this machine grows with the load. The current tree has not run CI on an idle
machine.

| Piece | How it runs | Latest figure | Make target |
| --- | --- | --- | --- |
| Mutants | rows of a test start once that test's own check has passed, and the runner takes the check's verdict instead of a second unmutated run | 1,964 s of wall time, 4,449 s of CPU in the latest full run | `make mutants` |
| Mutants of bcf_egr_credit alone | 2 workers, `-j 1`, unmutated copy from a warm ccache | 1,092 s and 1,849 s of CPU, of which m03 took 863 s because a package line rebuilds the whole testbench on one core | `dv/mutants/run_mutants.py egr_credit` with `MUTANT_WORKERS=2` |
| Mutants of bcf_link and bcf_spray alone | 2 workers, `-j 1` | 166 s | `dv/mutants/run_mutants.py link spray` (what `make mutants-<unit>` runs) with `MUTANT_WORKERS=2` |
| Proofs | two at a time (`FORMAL_JOBS`), the two long ones first | 1,070 s of wall time, 716 s of CPU in the latest full run | `make formal` |
| Scheduler proof | bitwuzla, with a 3,000 s timeout because its wall time swings with the load | 831 s (315 s of CPU) alone on a loaded machine, and the latest full run's figure is under Measured results | `make formal-egr_credit_sched` |
| Unit testbench builds | each split file compiled alone (`--output-groups 0`), so that a mutant's copy recompiles only the files its line changes | bcf_egr_credit: 739 s of CPU cold, and 38 s with mutant m21 from a warm ccache (65 of 66 objects from the cache) | `make build/egr_credit/Vtb_egr_credit` |
| Harness build | the group of files that holds the coverage setup at -O0 and the other cold code at -O1 (`dv/tb/cover_setup.mk`), because the 6.3 MB setup file takes 522 s at -O1 and 27 s at -O0 | 525 s of CPU and 308 s of wall time for the Verilated top with `-j 2`, plus 54 s for the harness's own files, private cold ccache. A short run takes 61.4 s of CPU, against 60.6 s with every cold file at -O1 | `make obj/bcf_tb TB_BUILD_JOBS=2`, then `obj/bcf_tb --dut=rtl --nodes=16 --traffic=uniform,load=0.5 --warmup=100 --cycles=1000 --seed=1` |

## Synthesis

`make synth` synthesizes the full-size design with Yosys for ASAP7, every RAM mapped through its wrapper
to fakeram or fakeregfile macros, and times each unit alone in OpenROAD at the slow corner at 450 MHz
(2,222 ps), the APB ports of bcf_regs at the fastest pclk (200 MHz, 5,000 ps), with the constraints of
`syn/unit.sdc`: inputs arriving and outputs due a third of the period from the clock edge, and 20 ps
minimum delays for hold. The units are synthesized in 13 groups, each holding the other units as black
boxes, the 12 links in four groups of three. The groups run side by side, one per core and per 5 GB of
free memory (`SYN_JOBS`). make synth prints one table and fails when any unit has negative setup or hold
slack after repair_design, when a loop that the design keeps in one cycle does not close, or when a
report is missing. Where two macro shapes cost about the same area (within 1%), the RAM wrappers take
the one with fewer tiles, so the 1,024-bit banks of bcf_ing_buf and of the reorder store are built from
fakeram7_256x256 rather than eight times as many fakeram7_256x32.

The figures below come from the make targets of `make synth`, with the groups started by hand side by
side on a loaded machine (`make build/syn/full/sta-<group>.done`). The whole `make synth` has not run from
start to end in one command. bcf_ctl has not been synthesized from the current RTL, and its slack is that
of older RTL.

| Unit | Cells | Area (µm²) | RAM macros | Worst setup slack (ps) | Worst hold slack (ps) |
| --- | --- | --- | --- | --- | --- |
| bcf_ing_seg | 7,807 | 2,346 | none | +172 | +6 |
| bcf_ing_buf | 542,946 | 1,689,637 | 512 fakeram7_256x256, 792 fakeregfile_128x64 | −137 | +5 |
| bcf_voq_ctl | 362,771 | 117,267 | 256 fakeregfile_128x64 | −429 | +7 |
| bcf_ing_sched | 279,248 | 92,391 | 192 fakeregfile_128x64 | −399 | +5 |
| bcf_spray | 707,361 | 221,443 | 396 fakeregfile_128x64 | +152 | +5 |
| bcf_link (12) | 235,484 to 236,795 each | 32,630 to 32,711 each | none | +5 (g_link[10]) to +199 | +5 |
| bcf_ctl | not synthesized from the current RTL | | 192 fakeregfile_128x64 | −1,234 on older RTL | +5 |
| bcf_egr_reord | 336,036 | 1,218,548 | 256 fakeram7_256x256, 1,728 fakeregfile_128x64 | −46 | +5 |
| bcf_egr_reasm | 618,712 | 414,271 | 1,232 fakeregfile_128x64 | −597 | +37 |
| bcf_egr_credit | not finished: ABC's mapping of the unit was still running after 2 hours 50 minutes at 4.3 GB, beside the other groups and a CI run | | | | |
| bcf_regs | 10,531 | 1,474 | none | +1,010 | +6 |
| bcf_top glue | 4,526 | 426 | none | not timed | |

make synth therefore fails, and the failing paths are listed under Known issues (Timing at 450 MHz).
bcf_spray and bcf_link meet timing because they register their counter increments and interrupt events,
pick links with trees rather than chains, and keep bcf_spray's late link state off its adders. The two
loops that the design keeps in one cycle close: the link RAM output feeding its own read address in
bcf_ing_buf with +752 ps, and the spray choice with +881 ps. In bcf_regs the only
clock crossings are the synchronizers and the request and acknowledge buses they qualify, which the
constraints bound with path delays of two cycles of the receiving clock.

## Place and route

`make pnr` lays out the reduced build (`BCF_PNR`, 512 VOQs and 2,048 buffers) with the stock OpenROAD flow
for ASAP7. Most units are past 40,000 cells even at the reduced size, so the design is laid out unit by
unit, each unit alone with its ports budgeted, rather than as one block. make pnr first makes the
reduced netlists (the synthesis of `make synth SYN_CONFIG=pnr`, without its timing step). It then takes
each unit's module out of its group's netlist under the plain unit name and runs the flow on it, from
floorplan to the final report, in `build/pnr/<unit>`. The 12 instances of bcf_link differ only in their
LINK_ID parameter, so the flow lays out the one of `g_link[0]`. The glue of bcf_top, which holds the
wiring and 4,526 cells between the units, is not laid out.

Every unit reads the same design config, `syn/pnr/config.mk`, and the same constraints, `syn/unit.sdc`.
clk has a period of 2,222 ps and pclk of 5,000 ps. Inputs arrive and outputs are due a third of the
period after the clock edge, with 20 ps minimum delays for hold, a BUFx2 driver on every input and 3.9 fF
on every output. The clock crossings of bcf_regs are bounded as in the constraints of bcf_top. Timing is
checked at the slow corner (SS, 0.63 V, 100 °C) and at the fast corner (FF, 0.77 V, 25 °C). The fakeram
and fakeregfile macros come with one Liberty file each, so the same file times them at both corners. The
floorplans of the units with RAM macros are set in `syn/pnr/units.mk`, and a unit of standard cells
alone is placed at 40% core utilization and 0.55 placement density. Repair aims at 20 ps of setup slack
and 15 ps of hold slack, because the extracted parasitics of the final report differ from the estimates
that repair works with.

After the runs, `syn/pnr/check.py` prints one row per unit from the final reports. A unit passes with
every signal net routed, no DRC violation left by the detailed router, and no negative setup or hold
slack at either corner. make pnr fails on any miss, and also when a flow run stops or a report is
missing or has a line it cannot parse. `make pnr PNR_UNITS="regs link"` lays out some units,
`PNR_JOBS` runs several at once and `PNR_CORES` (4) sets the threads of each run.

bcf_regs is the only unit that passes, and its row below is what `make pnr PNR_UNITS=regs` printed. The
flow on bcf_ing_seg stops in clock tree synthesis on hold (see Known issues, Port budgets against the
clock tree). Every layout used reduced netlists of older RTL, and there is no reduced netlist of bcf_link or bcf_egr_credit. The bcf_regs layout has not run again
since the floorplan settings in `syn/pnr/units.mk` last changed. Cells counts the standard cells of the final layout, tap and tie cells included and fill cells not, and
Nets counts the signal nets with two or more pins.

| Unit | Cells | Macros | Die (µm²) | Nets | Unrouted | DRC | WNS setup WC (ps) | WNS hold WC (ps) | WNS setup BC (ps) | WNS hold BC (ps) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bcf_regs | 15,782 | 0 | 4,174 | 15,264 | 0 | 0 | +700.6 | +41.5 | +1,092.2 | +20.4 | pass |
| bcf_ing_seg | | | | | | | | | | | FAIL: the flow did not finish |

The units with RAM macros have their macros placed by `syn/pnr/macro_grid.tcl` in pairs of columns,
one of each pair mirrored so that the pin edges face a channel of standard cells between them, and
`syn/pnr/clock_pin.tcl` puts the clk pin at the middle of the bottom edge. Their dies are set in
`syn/pnr/units.mk` from the macro and cell area, or from the port count where the ports need more edge
than the area gives (bcf_ctl and bcf_spray, whose die is about 1,476 µm square for 56,034 port bits).
Of these units only bcf_ing_buf has been laid out as far as its clock tree, on a die of 512 by 354 µm
and without the clock pin script. It met setup after detailed placement with an ideal clock (+2.9 ps).
After the clock tree, setup repair stopped at −996 ps with 1,114 output ports failing, and hold repair
faced 20,017 endpoints down to −1,309 ps and was stopped after 29,600 buffers. Its global placement alone
took 2 hours 4 minutes, and the flow's metrics reports another 64 minutes, on a machine loaded far past
its cores. bcf_ctl failed pin placement on a smaller die (28,972 pins for 15,458 slots) and has not run
on the die now set. The floorplans of bcf_ing_sched, bcf_voq_ctl, bcf_spray, bcf_egr_reord and
bcf_egr_reasm have not run, and bcf_link and bcf_egr_credit have not been laid out. Plain `make pnr`
therefore fails.

At the reduced size the units hold 134,641 (bcf_ing_buf) to 700,484 (bcf_spray) cells, and one bcf_link
instance about 236,000. bcf_egr_reord keeps 256 fakeram7_256x256 for its store, because the reduced build
keeps 8,192 store cells. 1,024 of bcf_egr_reasm's 1,104 fakeregfile_128x64 hold arrays of 32,768 entries,
for which the platform has no deeper macro with separate read and write ports.

After the layouts, make pnr builds the whole reduced netlist (`build/syn/pnr/bcf_top.v`) and runs the
gate-level checks `make gate-reset` and `make gate-test` on it, and a miss of either fails make pnr too.
Neither has run on the whole netlist (see Known issues).

## Known issues

| Issue | Reason |
| --- | --- |
| Small packets over every VOQ miss the throughput target (`make tb-small-rtl`, a known-issue check) | 128-byte packets at 95% load are all delivered, but only 0.7117 of the offered load enters the DUT (0.9953 leaves it) against 0.99. Remote flows into the DUT wait a mean of about 22,000 cycles for their grants, and the cause is not known. The runs with links 0x3ff (`make tb-small-128-2down tb-small-64-2down TB_DUT=rtl`) and the 200,000-cycle runs have not run on the RTL. |
| Control bytes on the links (`make test-ctl-rate`) | At 2.2 messages per cycle bcf_ctl's cells take 12.1% of the 12 links' bytes against 5%, and the 128-byte run gives about 9.9% into the DUT and 8.7% out of it (13% with the model as DUT, `make tb-small`). Cells leave as soon as they can, so they carry fewer messages than a full cell. With 63 destinations and the 512-cycle age limit, one header word per cell keeps the share above about 5.6% whatever the gather rule, so meeting 5% needs a denser cell format. At the throughput target's load the share is within the target (Measured results). |
| A return overtaken by 512 or more returned cells | The 10-bit returned total cannot tell such a return from a new one, so it takes live credit off the outstanding, and a lost return followed by 512 cells of returns before the next vector is left to the backstop. It needs a flow granted and returning over 512 unused cells within one return's delivery time. Found by the credit model (Design review, Control-path rules). |
| Four restarts of a peer in the four-adapter run (`make tb-system-restart-same`, a known-issue check) | Node 1 drops a peer's data cells only until it takes the peer's first answer, so a data cell that the peer sent to node 1's earlier incarnation and that arrives after the answer carries the same dst_inc and is taken. This is the second open case of Incarnations and restart in the Interface Specification. The cell moves node 1's window for node 2 far ahead, and node 2's new cells are then dropped as stale (EGR:0004 1,430 at node 1, with 1,008 timeout and 406 beyond-window skips). The run on the model ends with 80 mismatches, all packets from node 2 to node 1. |
| Four-adapter reset on the RTL (`make tb-system-reset-rtl`, outside CI) | The run has not been made on the current RTL. On RTL without the announce and answer rule for restarts it had no mismatch, the other three adapters kept 1.0013 of their offered load with no loss between them and saw the restart once, and the 137 lost packets were all tied to the reset. Its replayed reorder wait was 1,067 cycles against 1,064. At 0.95 load, on RTL that still held every peer's grants during a restart, nodes 0 and 3 each wrote off one grant (EGR:0201 1) and raised IRQ_CREDIT_LOST. |
| Status vectors of several adapters in step | When the adapters refresh in step, three or four vector cells of 60 messages can reach one node together. The receive side takes about 30 cycles for each, so the last can pass the control receive FIFO's 64-cycle limit, and its grants are written off in a run without faults. This was seen on the model with four adapters and a harness option that refreshes them in step, which is not in the tree (one grant at nodes 1 and 2 at seed 7, five at node 3 at seed 2). The rate table of the credit protocol counts averages and not such bursts. |
| Multicast toward a node that goes down (`make tb-mcast-down-rtl`, a known-issue check) | The last copy of the run toward the isolated node is neither delivered nor counted as dropped (1 of 2,548). The harness takes the cells that spray drops for an unreachable node as the explanation of a copy that was sent, which accounts for every other copy. |
| Isolation on the RTL (`make tb-hotspot TB_DUT=rtl`) | The worst source is 34.6% off one eighth in a 50,000-cycle window. The reserve for an open packet changes hands once per packet, and the RTL counts every open packet as needing 72 cells. `make test-egr_credit-held` (a known-issue check) gives 0.775 to 1.257 of an eighth per window, and the model as DUT (`make tb-isolation`) 6.7% off. |
| Recovery on the RTL (`make tb-hotspot TB_DUT=rtl`) | Every VOQ resumes only 5,286 cycles after the cut, against REORDER_TIMEOUT plus 1,000 (3,048). The slowest pair is node 21 to node 0, with a reorder stall of 2,140 cycles. Most of the time passes before the timeout starts, while the remote adapters keep sending on the cut link until they see the cut, plus the fabric delay. |
| Reorder wait (`make tb-uniform TB_DUT=rtl`) | The 99.9th percentile is 1,189 cycles against 1,064, from queueing at 95% load on top of the fabric's spread. With multicast beside unicast it was 1,883 on RTL without the control-path rules, because copies that reach a destination before it knows the source's incarnation are dropped there and their sequence numbers are waited for. |
| Reorder wait and recovery are replayed | The harness computes both by replaying the skip rule on the cells it delivers to the DUT, so the RTL's own reorder unit does not enter these two figures. At unit level the reorder path adds at most 44 cycles at the 99.9th percentile (`make test-egr_reord`). |
| Mesh mode at full load | On the model, `make tb-mesh` delivers 0.9957 of offered into the DUT and 0.9813 out of it, because a destination's ready bit falls during bursts and about 1% of packets are refused as unready. It has not run to its end on the RTL. |
| Multicast budget beside unicast | Every copy is read from the buffer again, so beside 95% unicast only a few percent of the buffer reads are left for copies. `make tb-mcast-uniform` uses MCAST_RATE 1,024 (2 bytes per cycle) for that reason. |
| Copies before first contact | Copies to a node whose incarnation the source does not know yet are dropped and counted (ING:0302), and copies that reach a destination before it knows the source's incarnation are dropped there. |
| One-copy multicast packets of one class (`make test-ing_buf`) | bcf_ing_buf starts the next packet of a class in the second cycle after the last row of the packet ahead, and each one-copy packet costs the class's pointer bank an enqueue and a close. One class whose packets each have one copy of one row therefore gets 0.500 copies per cycle (34 bytes a cycle with 64-byte packets, MCAST_RATE 17,408), not the one copy per cycle that the engine alone can give. Packets with several copies are not limited this way. |
| Multicast inside bcf_ing_sched's unit test | `make test-ing_sched` sends copies through the packer but does not drive the engine inside bcf_ing_sched. |
| Refresh incast (`make tb-refresh-incast`, a known-issue check) | When the 63 remote adapters refresh in step, their vectors meet on one plane and hold data cells long enough to force a reorder skip. |
| A running flow's lost grant (`make test-egr_credit-fullrate`, a known-issue check) | A loss cannot be told from a grant still in flight while the flow keeps being granted, from the grant and received counts alone. It is found once the flow pauses. |
| A port share equal to the reserve (`make test-egr_credit-share`, a known-issue check) | With PORT_SHARE at 73 cells the headroom is 0, so bcf_egr_credit offers no class of the port to its scheduler. No flow is refused, none becomes the waiting flow, and the reserve that the specification lets the waiting flow take is never used, so the port never grants. |
| Slow flow after a lost data cell | It gets one extra grant per REORDER_TIMEOUT until it goes quiet, as the specification states. |
| Reorder skip at a link cut (`make test-egr_reord-cut`, a known-issue check) | Run alone at seed 1, the link cut case of the unit test has one skip 65 cycles after the oldest waiting cell has waited REORDER_TIMEOUT, against 64. Up to 19 release entries can wait ahead of a skip, on top of the coarse arrival time and the intake, so a skip that also waits behind the skips of other sources can pass the bound. The full `make test-egr_reord` passes with a worst skip 55 cycles late. |
| Coverage (`make coverage`, a known-issue check) | In the latest run the RTL's line points were 1,277 of 1,290 (99.0%) and its branch points 1,981 of 2,008 (98.7%), against 90%, with the error program and the flush run in the data. Of the 69 plan points, 2 are excluded (ING:0002 and EGR:0003, which only the reduced build can count) and 9 are not hit, all of them error counters, listed below with the run that could make each. The RTL points not hit are in build/coverage/uncovered.txt after `make coverage`. |
| Formal | `make formal-egr_credit_sched_busy` (a requesting flow granted within a bound while rows are busy) fails, and its trace has not been read against the current bcf_egr_credit, which ends a class's turn when all its flows are busy. Skips only after the timeout are proved only for cells that arrive in the first 8 cycles and within the first two rows of the window (`make formal-egr_window_timeout`, depth 19, where the first timeout skip comes at step 18). With cells one window ahead the proof reached depth 17 in 18 minutes without finishing, and with cells arriving in any cycle it did not get past step 18 in 13 minutes, both on a loaded machine. The proof of bcf_ing_buf's lists and free list is not written, and its properties run as SVA in every simulation. |
| Restart back to an incarnation still being answered | A peer that restarts four times while we still answer its earlier incarnation of the same value, with none of the incarnations in between reaching us, is taken as no restart, as the specification states. Answering ends with the peer's filler, at most 13,366 cycles after its first cell at the reset values when nothing is lost, and at its next status vector after a loss. The restart model takes no restart into this case (Design review, IR-1, and Protocol models, RM-2). A peer that goes quiet right after its first-contact announcing and is then reset four times is taken as restarted by every peer, with nothing written off (`make tb-system-restart-quiet-rtl`). |
| Late announcing cells after a restart on the RTL (`make tb-system-late-announce-rtl`, outside CI) | No mismatch, nothing written off at any node, IRQ_CREDIT_LOST clear, and every peer takes node 1's restart once, with 56 announcing cells overtaken by a later cell without announce (39 of them with grants or returns). The other nodes keep 0.9787 of their offered load against 0.99, so the run reports a missed target. The cause is not known. |
| Two grants for one VOQ in one cycle (`make test-voq_ctl` with `+seed=3`) | bcf_voq_ctl merges same-cycle grants for one VOQ into one event. When the first alone equals a slow VOQ's reported backlog, the egress takes it as an off report, but the source sees the sum and does not report again after a later enqueue. Seen at seed 3, not at the CI seed. |
| A vector entry overtaking a status message | The walk can read a row for a vector just before an event changes the row's status, and the vector entry can then leave after that event's status message. The egress keeps the older status until the VOQ's next vector, at most REFRESH_PERIOD plus one walk lap later as the specification allows, and with REFRESH_PERIOD 0 only at the next link-down, reach or restart vector. The restart-in-a-vector-pass case of `make test-voq_ctl` meets it at seed 11 when its pass runs beside traffic, so the case sends one more pass with traffic stopped before it checks the egress view. |
| bcf_voq_ctl's aging case at other seeds | `make test-voq_ctl` with `+seed=3` stops with "aged VOQ still holds N cells". The cause is not known. |
| Mutant m17 survives, waived (`make mutants-egr_credit`) | Its fault in bcf_egr_credit's reserve draw differs only when a port's headroom is exactly 0 while an open packet draws on the reserve, and no passing test reaches that state. It is not equivalent, and the case written for it (`make test-egr_credit-share`) fails on the unmutated RTL. |
| bcf_egr_credit's testbench source | A vector entry that reports a VOQ normal does not reset the testbench source's accepted count to a report of SLOW_THRESHOLD, as the specification says the source does. The lane-age case runs refresh vectors while it drains to get round this. |
| `make tb-mode-reorder-rtl` can report a packet as never delivered | With REORDER_TIMEOUT at 1,024 and fabric delay of 200 to 1,200 cycles plus queueing, a cell can reach the DUT more than 1,024 cycles after the oldest waiting cell of its source. The specified timeout skip then loses its packet (counted in EGR:0007, EGR:0004 and EGR:0103), but the harness does not expect that loss, and its replay of the skip rule keeps the reset timeout of 2,048 after the change. The run passes with the current model and RTL. |
| A packet lost at the end of `make tb-mode-xoff-rtl` is not explained | With another version of the reference model, a packet from the DUT offered in the last cycles of the window (one link left, 95% load) did not leave the DUT within the drain. The run passes with the current model and RTL, and the cause is not known. |
| The rumur models (`make model`) | The liveness pass of the credit model does not finish, so the absence of a permanent leak, of a VOQ left holding data and of a stop after a resynchronization is not checked, and no credit checker finishes within five minutes. The pipeline model does not include bcf_voq_ctl's deferred settle, its two lanes, or the withdrawal and the picker's answer that come before an aging return. The restart model passes with its liveness pass, but the whole target took 8 minutes 47 seconds on a loaded machine, past the five-minute limit (`make model RUMUR_MODELS=bcf_restart`). The figures of each checker are in Protocol models, Running the models. |
| Restart count in bcf_voq_ctl | Messages and rows of a peer carry its restart count modulo 4, so a message read before the peer's restart step would pass again after four more restarts of that peer while it waits in bcf_voq_ctl. The restart hold keeps restarts of a peer CONTROL_BOUND apart, and nothing bounds it with CONTROL_BOUND 0. Found by reasoning, and no test covers it. |
| A restarted peer's statuses during its clearing (`make test-egr_credit-restart-order`, a known-issue check) | Node 5 restarts and its 16 new statuses (one per port, 20 cells each) reach bcf_egr_credit in pairs right behind the notice, so each pair waits one cycle while the first row's clearing step is brought forward (longest hold 1 cycle). Some of node 5's flows then end with 4 packets queued, nothing outstanding and a normal status, and are not granted again, so the case stops with "traffic did not finish" at cycle 405,498. Whether the DUT or the testbench source is at fault is not known. |
| Two peers restarting within 16 cycles | bcf_egr_credit clears one restarted peer at a time. A message of a peer whose restart notice arrives while another peer's flows are being cleared waits at the head of its lane until that clearing ends, up to 16 cycles, and both lanes stop meanwhile. With three or more such restarts the messages behind it in bcf_ctl's receive lanes can pass the 32-cycle age and be dropped (CTL:0012). Found by reasoning, and no test covers it. |
| A grant with a reserved bit set (`make test-top-grant-reserved`, a known-issue check) | The specification ignores reserved fields on receive, and the reference model takes such a grant. bcf_ctl counts it as malformed in CTL:000B instead, raises IRQ_DROP and drops it, so the VOQ's received count stays 0 (seen with bit 0 and with bit 16 set). Returns with reserved bits set are taken, as specified. |
| A grant for a disabled VOQ (`make test-top-disabled-grant`, a known-issue check) | A class 6 grant after a change to 4 classes is counted once in ING:0201, as the errors table gives, but IRQ_DROP stays clear 400 cycles later, where the table gives IRQ_DROP. |
| Messages from a node outside the reduced build | Status, return and vector messages from nodes 4 and up reach bcf_egr_credit, whose table has no flow for them, and are dropped with no count and no interrupt (the reference model drops them alike). The specification gives no row for them. Found by reading the RTL, and no test sends them. |
| A grant for a VOQ outside the build, in the reference model | The RTL counts it in ING:0206, as the register map gives, and the reference model counts it in ING:0201. Found by reading, and no run compares the two. |
| Register bridge inputs | The APB inputs are taken as synchronous to pclk. A master that changes paddr or pwdata between edges as its own presetn falls can still be captured mid-change. Found by reading the RTL, and no test covers it. |
| `make synth` has not run in one command (failing) | The groups of `make synth` have been run through its make targets by hand, side by side, and one command from start to end has not run. A full-size synthesis of bcf_egr_credit was stopped by the kernel at 5.6 GB when the machine ran out of memory, so each group waits for 5 GB of free memory. No reduced netlist (`make synth SYN_CONFIG=pnr`) has been made from the current RTL. |
| Timing at 450 MHz (`make synth`, failing) | bcf_egr_reasm misses by 597 ps on `flow_waiting` to the counters, the action ring and irq_event, the queue pick through the link RAM into the head and bucket state, the beat shifter and the walk's read pointer to the free ring. bcf_voq_ctl misses by 429 ps, mostly on reach_vec from the port into every bank's status and return decisions and on a bank's event queue adding up to four items into an entry in a chain. bcf_ing_sched misses by 399 ps on 26 endpoints, its 32-bit counters behind the late ready_vec port. bcf_egr_reord misses by 46 ps on two paths from the rx_data_valid inputs to the rx_data_ready outputs, and bcf_ing_buf by 137 ps on one, from the mcast_job input to the mcast_job_ready output, both through the unit with a third of the period each side. On older RTL bcf_ctl missed by 1,234 ps on the status inputs through the node selection and the discard flags to the 32-bit counters, on rx_ctl_valid through the link choice, on the ready outputs rx_ctl_ready and status_msg_ready, and on the aged-node pick as a chain. bcf_egr_credit has no figure (Synthesis). |
| Code structure | bcf_voq_bank (about 850 lines), bcf_top and bcf_egr_window are past the 600-line guide. bcf_voq_ctl uses the shared `bcf_event_queue` while bcf_egr_credit keeps its own `bcf_egr_credit_queue`, the macro-area helper is repeated in bcf_ram_pkg, and bcf_voq_ctl keeps its flushed flags in 8,192 flops. |
| CI time | The latest full run took 2,420 s of wall time and 15,841 s of CPU, past both the half-hour aim and about three core-hours. It ran beside synthesis jobs at a load average of 8 to 16, and the current tree has not run CI on an idle machine. The largest parts are `make mutants` and `make formal` (CI time). |
| Gate-level checks not run on the whole netlist | `make gate-reset` and `make gate-test` have not run on the reduced netlist, of which no complete version exists. The groups that were synthesized already hold 2,303,566 cells without bcf_link and bcf_egr_credit. On bcf_ing_buf's netlist alone (134,641 cells, 2,000 cycles after reset) Icarus took 0.85 GB to compile with the cells inlined and ran in 38 s and 0.26 GB, against 1.36 GB, 108 s and 0.51 GB with the stripped models as cell instances and 1.45 GB to compile with the stock models. Scaled linearly to the groups done, gate-reset would take about 15 GB to compile and 5 GB and half an hour to run, which does not fit on the 24 GB machine beside other jobs. Icarus had not finished compiling bcf_spray's netlist alone (700,088 cells, inlined) after 35 minutes at 3.3 GB, so the compile grows faster than the cell count and these figures are a lower bound. Verilator built bcf_ing_buf's netlist from a Yosys translation of the cells' Liberty functions in 579 s and 3.1 GB, and on the cell models it was still running after 12 minutes at 3.7 GB when the machine ran out of memory, so gate-test is not expected to build the whole netlist here either. The inlined form was checked against the cell models in both simulators on a small counter only. What was run is the failure paths and a stand-in. A missing netlist and a netlist with only the misc group fail both targets, and a behavioral stand-in for bcf_top passes gate-reset, fails it when it drives tx_valid[3] unknown or never sets INIT_DONE, and fails gate-test at its first check, as expected of a stand-in without the design. `dv/top/tb_top_gate.sv` passes on the RTL (`make build/top/gate/Vtb_top`, then the binary with the runs' options: 80 packets delivered, about 8,500 core cycles, 4 s). |
| Layout of most units (`make pnr`, failing) | Only bcf_regs passes. bcf_ing_seg stops in clock tree synthesis on hold and bcf_ing_buf misses setup by 996 ps and hold by 1,309 ps after its clock tree (next row), bcf_ctl failed pin placement on a smaller die, and bcf_ing_sched, bcf_voq_ctl, bcf_spray, bcf_egr_reord, bcf_egr_reasm, bcf_link and bcf_egr_credit have not run. Every layout used reduced netlists of older RTL. Run time is the other obstacle, with global placement of bcf_ing_buf alone taking over 2 hours (Place and route). |
| Port budgets against the clock tree (bcf_ing_seg hold, bcf_ing_buf setup and hold) | After clock tree synthesis the clock reaches the registers of bcf_ing_seg 168 to 319 ps after the clk port at the slow corner, over five levels of BUFx24, while an input may change 20 ps after the clock edge at the port (the minimum delay of the unit constraints). The worst path, s_axis_tuser[7] through its input buffer to in_user[7], misses hold by 289.4 ps before repair, and 1,678 endpoints miss. Timed on the same clock tree before detailed placement, it misses by 290.3 ps at the slow corner and 197.2 ps at the fast one. Repair stops with RSZ-0060 at its buffer limit after 2,586 hold buffers, at −237.1 ps, so the flow ends in clock tree synthesis (`make pnr PNR_UNITS=ing_seg`). bcf_ing_buf shows the same on a larger die, with register clock latency of 1.40 to 1.50 ns and macro latency of 0.61 to 0.65 ns at the slow corner, so paths to the output ports lose the latency on setup and paths from the input ports gain it as a hold miss. bcf_regs meets hold because its die is 65 µm wide and its clock tree shallow. The unit budgets in `syn/unit.sdc` refer to an ideal clock at the port, so every unit laid out alone meets this. How the budgets should account for the clock tree that the top would share with its neighbours is not settled, and no flow setting beyond those in `syn/pnr/config.mk` has been tried. |

These error counters are counted by no run in the coverage data. The runs named here were not tried for
this, so each entry says what the run would have to produce.

| Counter | What it takes | Run that could make it |
| --- | --- | --- |
| ING:0009 (buffer cut) | a packet admitted at its first beat that finds no free buffer for a later beat | the error program, with GUARANTEED and SHARED_THRESHOLD raised past the free buffers while ENABLE at 0 holds the queues, and a 9,216-byte packet offered last |
| ING:0203 (balance cleared at a peer restart) | our VOQs toward the restarted peer holding unspent credit when we take the restart | `make tb-system-reset-rtl` (outside CI, full load), where `make tb-system-restarts-rtl` at half load counted none |
| CTL:0007 (stale control cell in the hold) | a control cell of an incarnation other than the recorded one arriving in the hold after a restart (announcing cells of the held incarnation are kept as late cells and not counted here) | `make tb-system-restarts-rtl` with a control cell of node 1 held in the fabric past its reset |
| LINK:0C01 (no spray candidate) | data or control cells on their way to spray when the last link toward their destination falls | `make tb-mcast-down-rtl` (a known-issue check), or the error program cutting off node 1 while the DUT sends to it |
| LINK:0C0C, LINK:0C0D (TX queues dropped at link down) | cells waiting in a link's queues when it goes down | `make tb-hotspot TB_DUT=rtl` (outside CI), which cuts link 3 at full load, where `make tb-link-break-rtl` at half load counted none |
| CTL:000C (gather buffer full) | more than 60 messages for one node waiting in bcf_ctl, for example toward an unreachable node | the error program with node 15's normal report raised so that more than 60 grants follow it once the node is cut off (the program gives it 13, which age out as CTL:0010) |
| CTL:000E (messages discarded at a peer restart) | messages for the peer waiting in bcf_ctl, or received from it and not yet handed on, at the restart | `make tb-system-reset-rtl` (outside CI, full load) |
| EGR:000B (cells freed at a peer restart) | cells of the peer waiting in our reorder window behind a missing cell at the restart | `make tb-system-restarts-rtl` with a cell of node 1 toward the DUT dropped just before the first reset (a `seqdrop` fault) |

## Tools

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices and bitwuzla for `make formal`, ccache, g++ with
zlib, Python 3 and, for `make model`, rumur from Debian's packages. `.ci/run` installs what Debian provides
and fails lint plainly when slang is missing, and `make formal` fails plainly when sby is missing.

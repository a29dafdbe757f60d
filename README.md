# Bebhionn-CF

Bebhionn-CF is a fabric adapter for a 64-node cell-switched chassis, written in SystemVerilog. Packets
enter on a 1,024-bit AXI4-Stream port, wait in 8,192 virtual output queues until the destination grants
credit, and leave as cells of up to 256 bytes sprayed over 12 fabric links of 128 bits. Cells from up to
64 sources are put back in order per source, reassembled and sent on a 1,024-bit egress stream to 16
ports. The core runs at 450 MHz on the ASAP7 reference flow, and the registers sit on APB4.

The specification is `doc/interface.rst`, the design review is `doc/design_review.rst` and the credit
protocol models are described in `doc/models.rst`.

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
| `dv/` | unit testbenches, the C++ reference model (`dv/model`), the C++ harness (`dv/tb`), the mutant scripts and table (`dv/mutants`), test inputs (`dv/tests/cases`) |
| `model/` | rumur models of the credit protocol (`make model`) |
| `doc/` | specification, design review, model notes |
| `include/bcf_regs.h` | C register header |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the package, on the full and the reduced build of bcf_top and on the RAM wrappers with their macros |
| `make elab` | Yosys reads the full build once with its hierarchy and the flat reduced build, and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench, the model self-test, the harness smoke runs on the model and on the RTL top, and the directed top-level cases |
| `make model` | the two rumur models (outside CI) |
| `make obj/bcf_tb` | the C++ harness, with the Verilated top when `rtl/top/bcf_top.sv` is present |
| `.ci/run` | what CI runs; it ends with `N passed, N failed` |

`obj/bcf_tb` takes the options of the requirements' command lines, including multicast traffic
(`--traffic=mcast,...` and `mcast=` beside uniform traffic), mesh mode (`--mode=mesh --peers=1|2`, links wired
end to end) and `--system=4 --reset-at=N`. With `--dut=rtl` the four-adapter system runs four Verilated
bcf_top instances in one process, joined through the fabric model by the C++ harness.

| Command | What it runs |
| --- | --- |
| `make tb-smoke`, `make tb-smoke-rtl` | a short uniform run on the model and on the RTL top (in `make test`) |
| `make tb-link-break tb-control-loss tb-all-voqs tb-cell-boundary tb-seq-wrap tb-strict-idle` | the directed top-level cases on the model (in `make test`); `TB_DUT=rtl` runs them on the RTL top, and all but tb-all-voqs are in `make test` on the RTL top too |
| `make tb-mcast-one tb-mcast-all tb-mcast-self tb-mcast-down` | multicast groups of one node, of all 64 nodes, of nodes including the DUT, and toward a node whose links go down, on the model (in `make test`); one and self also run on the RTL top in `make test`, and `make tb-mcast-all-rtl` passes on the RTL top outside CI (about 20 minutes) |
| `make tb-mesh-short` | a short mesh run with two peers, on the model and on the RTL top (in `make test`) |
| `make tb-uniform tb-uniform-2down tb-hotspot tb-isolation tb-single-voq tb-mcast-uniform tb-mesh tb-system-reset` | the requirements' runs, outside CI; `TB_DUT=rtl` runs them on the RTL top, and `make tb-system-reset-rtl` runs the four-adapter reset with four RTL instances |
| `make synth`, `make synth SYN_CONFIG=pnr` | Yosys synthesis and OpenROAD timing at the slow ASAP7 corner, unit by unit, full size or the reduced build |

The reduced configuration `BCF_CFG_PNR` (512 VOQs, 2,048 buffers, same field widths) is selected by
defining `BCF_PNR`. It is meant for `make pnr`, which does not exist yet.

## Features that work today

Unicast packets cross the RTL top in fabric mode and in mesh mode, and multicast copies to groups of one
node, of all 64 nodes and of nodes that include the adapter itself, with every packet and every copy checked against the
reference model (`make tb-smoke-rtl`, `make tb-mesh-short-rtl`, `make tb-mcast-one-rtl`,
`make tb-mcast-all-rtl`, `make tb-mcast-self-rtl`). The mode sequencer closes admission per class, ends a drain on class occupancy,
flushes bcf_voq_ctl, the multicast engine, bcf_ing_buf and the link queues after DRAIN_TIMEOUT, applies the
new values together and raises IRQ_MODE_DONE once. Its parts are tested in the unit testbenches below, and
at the top level only by the cases of `make test-top` (see the known issues). Each unit below also runs in
its own testbench against a model written from the specification.

| Unit | Test | Shown there |
| --- | --- | --- |
| bcf_ing_seg, bcf_ing_buf | `make test-ing_buf` | one beat per cycle accepted at 16 sizes from 64 to 9,216 bytes, one buffer read per cycle through queue changes, every bank pattern with no conflict, every unicast row read once, the mode-change flush with every flushed packet counted in ING:0100 and every buffer freed once (a pick released after the first pass and one stalled through the whole flush), admission closed per class, class occupancy, multicast descriptors with `mcast_full` admission, multicast copy and release jobs beside unicast picks, with stops |
| bcf_voq_ctl | `make test-voq_ctl` | events on one VOQ in every order and spacing with per-VOQ credit conservation, 2.99 events per cycle without loss, one offer per one-packet job, status delay within the specification's bound, nothing sent to unready nodes, all 8,192 VOQs at once, a normal VOQ reporting again once its grants cover its last report or SLOW_THRESHOLD cells after a vector, a vector to a peer at first contact |
| bcf_ing_sched | `make test-ing_sched` | cell packing checked cell by cell, 446.6 Gb/s from a single VOQ of 9,216-byte packets, jobs ended when the destination falls unready, counters at ING 0x0300, the group table written and read back, 400 multicast copies through the packer with every cell checked (node, sequence numbers, vcounts, copies cut by ready falls); the engine inside bcf_ing_sched is instantiated but not driven by this test |
| bcf_ing_mcast | `make test-ing_mcast` | the multicast replication engine alone: class token buckets, one group read per packet, one copy or counted drop per cycle in node order, exactly one freeing job per packet, multicast stream vcounts, copies only to ready nodes whose incarnation is known |
| bcf_spray | `make test-spray` | bytes level within two cells, the input never waits, XOFF for 20,000 cycles on one node's only link leaves the other nodes' rate unchanged, rejoin at the smallest deficit, mesh groups kept level by themselves, control cells alone from reset with uneven reach, 129-cell data queues in the RAM wrapper with room for the late cells of every destination that falls at once, the queue flush of a mode change, a mesh peer kept ready through one job's burst |
| bcf_link | `make test-link` | back-to-back cells of every length at one word per cycle, CRC against zlib, XOFF both ways, cut cells, keepalive loss and return, nothing sent or taken before NODE_CFG, no cell started while ENABLE is 0 |
| bcf_ctl | `make test-ctl` | gathering per node, parsing, incarnation rules, zero in unused header fields, messages unsent after 512 cycles dropped and counted, a grant and a bcf_voq_ctl message taken in the same cycle (1.901 messages per cycle taken of 1.9 offered to 63 nodes for 100,000 cycles, none lost or reordered), two non-grant messages per cycle on receive |
| bcf_egr_reord | `make test-egr_reord` | in-order release at one cell per cycle, two losses skipped within one timeout, sequence wrap with a missing cell, segment maps of padded packets, a link cut at full load with every skip within the timeout plus 64 cycles while the release is busy |
| bcf_egr_reasm | `make test-egr_reasm` | packets rebuilt behind the real reorder unit at lengths 65, 66, 67, 1,499 and 9,215, a packet ending on a cell boundary next to a 39-cell packet, discards, one egress beat per cycle, multicast contexts beside unicast flows (whole, stopped, idle and emptied copies, the port of each copy, no packet events, frees marked multicast) |
| bcf_egr_credit | `make test-egr_credit` | the DR-1 and second-review store cases, one-cell grants to one-packet VOQs, 8 sources sharing a 100 Gb/s port evenly, a lower class starved by a strict class without counting idle time, a busy flow's lost grant found, late cells, per-flow deficits with the cells of grants made while a flow was served alone paid back, the waiting flow's claim and the reserve passed on when its packet completes, a covered slow flow turned off at the egress once its credit is used |
| bcf_regs, bcf_top | `make test-top` | reset values after power-up and after a core reset, every PSTRB lane, unmapped and read-only addresses, `include/bcf_regs.h` against the register map, table access, interrupts through IRQ_ENABLE to irq and W1C, each reset alone in mid-traffic during a core read and write, an access in the first cycle after each reset, TREADY gated by INIT_DONE, CONFIGURED and ENABLE, the mode sequencer's drain, flush request and refusals while busy |
| wrappers | `make test-common` | FIFO against a queue model, cell CRC against zlib, the ASAP7 macro tiling of the RAM wrappers against the behavioral wrappers |
| reference model | `make test-model` | per-packet verdicts through a 12-plane fabric stand-in |
| harness | `make tb-link-break` and the other directed cases | a link cut mid-cell, lost control cells, all 8,192 VOQs at once, cell boundaries next to 39-cell packets, sequence wrap with a lost cell, a partial packet behind a strict class, each with every loss tied to a fault |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress beats accepted per cycle (unit) | 1 | 1.000 | `make test-ing_buf` |
| Buffer reads per cycle through VOQ changes (unit) | 1 | 1.000 | `make test-ing_buf` |
| Single VOQ throughput, 9,216-byte packets (unit) | 400 Gb/s | 446.6 Gb/s | `make test-ing_sched` |
| Offers to the picker per cycle, one-packet jobs (unit) | 0.98 | 0.993 | `make test-voq_ctl` |
| Reorder release per cycle (unit) | 1 cell | 1.000 | `make test-egr_reord` |
| Reorder wait added by the reorder path, 99.9th percentile (unit) | at most 64 cycles | 39 cycles | `make test-egr_reord` |
| Spray byte spread over 12 links (unit) | within two cells (512 bytes) | 240 bytes | `make test-spray` |
| Control bytes on the links at 1.9 messages per cycle (unit) | under 5% | 6.3%, missed | `make test-ctl` |
| Per-source share of a 100 Gb/s port, 8 sources, every 50,000-cycle window (unit) | within 3% of one eighth | 0.987 to 1.012 | `make test-egr_credit` |
| Multicast class rate against MCAST_RATE (unit) | within 2% | within 0.04% | `make test-ing_mcast` |

The requirements' runs on the RTL top (64 nodes, fabric delay 200 to 1,200 cycles, 200,000 cycles after
warm-up), made on this landing's RTL before its last bcf_egr_credit commit (covered slow flows). Every
packet's verdict comes from the reference model, and the runs below had no mismatch.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered over offered into and out of the DUT, uniform 64 to 9,216 bytes at 95% load, 12 links | at least 0.99 | 1.0059 in, 1.0024 out | `make tb-uniform TB_DUT=rtl` |
| The same with links 4 and 9 down | at least 0.99 | 1.0068 in, 1.0021 out | `make tb-uniform-2down TB_DUT=rtl` |
| Cycles with TVALID high and TREADY low, both runs | 0 (one beat per cycle) | 0 | `make tb-uniform TB_DUT=rtl` |
| Reorder wait, 99.9th percentile (replayed, see the known issues) | at most 1,064 cycles | 1,101 (12 links), 1,268 (10 links), missed | `make tb-uniform TB_DUT=rtl` |
| Single VOQ | 400 Gb/s | 425.2 Gb/s of 421.3 offered | `make tb-single-voq TB_DUT=rtl` |
| Isolation, 8 sources on one 100 Gb/s port, worst source in a 50,000-cycle window | within 3% of one eighth | 20.8% off, missed | `make tb-hotspot TB_DUT=rtl` |
| Other ports during the hotspot run | at least 0.99 | 0.9961 | `make tb-hotspot TB_DUT=rtl` |
| Recovery after link 3 is cut at full load (replayed) | within 3,048 cycles | 3,652 cycles, missed | `make tb-hotspot TB_DUT=rtl` |
| Unicast beside multicast of class 6 at MCAST_RATE 1,024 | at least 0.99 | 1.0264 in, 1.0039 out | `make tb-mcast-uniform TB_DUT=rtl` |
| Multicast class rate in the same run | within 2% of MCAST_RATE | 2.00 of 2.00 bytes per cycle | `make tb-mcast-uniform TB_DUT=rtl` |

## Synthesis

`make synth` synthesizes each unit alone with Yosys for ASAP7, every RAM mapped through its wrapper to
fakeram or fakeregfile macros, and times it in OpenROAD at the slow corner at 450 MHz (2,222 ps), its
inputs arriving and outputs due a third of the period from the clock edges. The figures below come from
the unit RTL as it stood before this landing's unit changes, except bcf_spray, which is this landing's.

| Unit | Cells | Area (µm²) | RAM macros | Worst setup slack (ps) |
| --- | --- | --- | --- | --- |
| bcf_ing_buf | 408,651 | 1,633,618 | 4,096 fakeram7_256x32, 656 fakeregfile_128x64 | +190 |
| bcf_ing_seg | 7,483 | 2,282 | none | +211 |
| bcf_ing_sched | 229,477 | 76,060 | 160 fakeregfile_128x64 | +237 |
| bcf_regs | 10,646 | 1,484 | none | +912 |
| bcf_egr_reord | 335,265 | 1,218,166 | 2,048 fakeram7_256x32, 1,728 fakeregfile_128x64 | −349 |
| bcf_ctl | 60,662 | 26,417 | 64 fakeregfile_128x64 | −1,539 |
| bcf_spray | 697,987 | 220,313 | 396 fakeregfile_128x64 | −206 |
| bcf_voq_ctl | 263,776 | 105,072 | 256 fakeregfile_128x64 | not timed |
| bcf_egr_reasm | 592,906 | 410,362 | 1,232 fakeregfile_128x64 | not timed |
| bcf_egr_credit, bcf_link | not synthesized | | | |

The two loops the plan keeps in one cycle close: the link RAM output feeding its own read address with
+652 ps over 33 levels, and the spray choice with +658 ps over 38 levels. In bcf_regs the only clock
crossings are the two synchronizers and the request and acknowledge buses they qualify.

## Known issues

| Issue | Reason |
| --- | --- |
| Small packets over all VOQs lose data on the RTL | 128-byte uniform traffic at 95% load (`obj/bcf_tb --dut=rtl --traffic=uniform,load=0.95,len=128-128 --seed=11`) delivers 0.477 of offered into the DUT and 0.721 out of it with 12 links, and 65,796 packets are never delivered. On an RTL from earlier in this landing, `--links=0x3ff` gave 0.442 and 0.685, and 64-byte packets 0.536 and 0.714 (12 links) and 0.564 and 0.713 (10 links). Each packet is its own one-packet job, which needs about 2.2 control messages per cycle out of each adapter. bcf_ctl now takes a grant and a bcf_voq_ctl message in the same cycle, but bcf_voq_ctl sends one message per cycle and bcf_egr_credit takes one, so `make test-ctl-rate` (a known-issue check) takes 1.949 of 2.2 messages per cycle. Grants and reports then arrive later than CONTROL_BOUND allows, grants that arrived are written off, and a flow whose report runs ahead of its grant count is not granted again. This is data loss and blocks a release. |
| Control bytes on the links | bcf_ctl's cells take 6.3% of the 12 links' bytes at 1.9 messages per cycle (`make test-ctl`, unit level) against 5%. In `make tb-uniform TB_DUT=rtl` the counters bound the share at 3.2% to 4.7% into the DUT and about 3.5% to 5.1% out of it, drain included. The harness does not count control words on the links, so there is no direct top-level figure. |
| CONTROL_BOUND in the reference model | bcf_regs and the header reset CONTROL_BOUND to 5,632, the specification's value for a fabric delay of up to 1,200 cycles, while the reference model still defaults to 5,120. |
| Isolation on the RTL (`make tb-hotspot TB_DUT=rtl`) | The worst source is 20.8% off one eighth in a 50,000-cycle window (100% before this landing). The reserve for an open packet changes hands once per packet, so packet sizes of 1 to 39 cells swing a source's share from window to window, and the RTL counts every open packet as needing 72 cells where the model uses the real length. `make test-egr_credit-held` (a known-issue check) gives 0.775 to 1.257 of an eighth per window and 0.969 to 1.030 over 250,000 cycles. |
| Recovery on the RTL (`make tb-hotspot TB_DUT=rtl`) | Every VOQ resumed only after 3,652 cycles against REORDER_TIMEOUT plus 1,000 (3,048), the slowest pair from node 0 to node 50 with a reorder stall of 2,255 cycles. Most of it is the time the remote adapters keep sending on the cut link before the cut is seen, plus the fabric delay, before the timeout starts. |
| Reorder wait and recovery are replayed | The harness computes the reorder wait percentile and the recovery time by replaying the skip rule on the cells it delivers to the DUT, so the RTL's own reorder unit does not enter these two figures. At unit level the reorder path adds at most 39 cycles at the 99.9th percentile (`make test-egr_reord`). |
| Reorder wait (`make tb-uniform`, with and without `TB_DUT=rtl`) | The 99.9th percentile, replayed, is 1,101 cycles on the RTL with 12 links and 1,268 with 10 links, against 1,064. With multicast beside unicast (`make tb-mcast-uniform TB_DUT=rtl`) it is 1,883, because copies sent before the destination knows the source's incarnation are dropped there and their sequence numbers are waited for. The excess over the fabric's spread is queueing at 95% load. |
| Isolation on the model (`make tb-isolation`) | The worst 50,000-cycle window is 6.7% off one eighth. With packets up to 9,216 bytes, packet granularity alone gives about 2% standard deviation per window. |
| Four-adapter reset on the RTL (`make tb-system-reset-rtl`) | The other three adapters keep 1.0028 of their offered load with no loss between them and the restart is seen by all three, but the run has 8 mismatches: packets accepted toward the restarting node leave no cell, and one VOQ of the restarted node held data without credit, with 130 buffers left after the drain. The packer's stop of a job in progress is the suspected cause. |
| Multicast toward a node that goes down (`make tb-mcast-down-rtl`, a known-issue check) | The last copy of the run toward the isolated node is neither delivered nor counted as dropped (1 of 2,548). |
| Multicast budget beside unicast | Every copy is read from the buffer again and the buffer reads one row per cycle, so beside 95% unicast only a few percent of the reads are left for copies. `make tb-mcast-uniform` uses MCAST_RATE 1,024 (2 bytes per cycle) for that reason; at 2,048 unicast out of the DUT fell to 0.9845 on the model. |
| Copies before first contact | Copies to a node whose incarnation the source does not know yet are dropped and counted (ING:0302), and copies that reach a destination before it knows the source's incarnation are dropped there (32 in `make tb-mcast-uniform TB_DUT=rtl`). |
| Multicast inside bcf_ing_sched's unit test | `make test-ing_sched` sends copies through the packer but does not drive the engine inside bcf_ing_sched. |
| Mesh mode at full load | On the model, `make tb-mesh` delivers 0.9957 of offered into the DUT and 0.9813 out of it, because a destination's ready bit falls during bursts and about 1% of packets are refused as unready. It was not run on the RTL to its end. |
| Top-level tests of mode changes | Directed top-level tests for each mode change in mid-traffic, the reorder timeout, credit arriving for VOQs flushed by a mode change or a restart, and multicast groups at the SV level were written but are not in `dv/top`, because with them Verilator's elaboration of the testbench did not finish within 15 minutes. The flush case runs as `make test-top-mode-flush`, a known-issue check, which ends with one accepted packet that never left the egress. A queue held open by a stalled pick through three flush passes keeps its packets, as the specification states. |
| Counters no test reaches | Not known yet. Each run of `make test-top` prints the counters still at 0. |
| Refresh incast (`make tb-refresh-incast`, a known-issue check) | When the 63 remote adapters refresh in step, their vectors meet on one plane and hold data cells long enough to force a reorder skip. |
| A running flow's lost grant (`make test-egr_credit-fullrate`, a known-issue check) | A loss cannot be told from a grant still in flight while the flow keeps being granted, from the grant and received counts alone, as the specification now states. It is found once the flow pauses. Finding it sooner needs reports that say which grants arrived. |
| Slow flow after a lost data cell | It gets one extra grant per REORDER_TIMEOUT until it goes quiet, as the specification states. |
| bcf_egr_credit's mutants | Every one of the ten ran into the runner's 900-second time-out while the machine was loaded, so there is no verdict and they are not in CI. |
| The rumur pipeline model | It predates bcf_voq_ctl's deferred settle and retry queues. |
| Synthesis is incomplete | `make synth` has not run end to end. bcf_egr_credit and bcf_link were not synthesized (bcf_egr_credit needs 6.7 GB and over an hour), bcf_voq_ctl and bcf_egr_reasm have netlists but no timing, the bcf_top glue is not timed, and the reduced build was not run. Timing is per unit with budgeted ports, not of the whole top. |
| Timing at 450 MHz | bcf_ctl fails by 1,539 ps (from the reach vector port through 50 to 65 levels, and 570 ps between flops from the transmit pick to the lane RAM addresses), bcf_egr_reord by 349 ps (the oldest-entry count to the read enables of the log RAM, 66 levels), and bcf_spray by 206 ps (from the link state port). |
| Files past the 600-line guide | bcf_ing_buf (about 770 lines of logic), bcf_ing_deq (about 750) and bcf_top (657). |
| No coverage, formal or layout results | `make coverage`, `make formal` and `make pnr` do not exist yet. |
| CI takes longer than ten minutes | The `.ci/run` made for this landing took 2,263 s. `make test-top` alone took 2,173 s, because one generated C++ file of its testbench (14.5 MB) compiles for over 20 minutes; `make elab` took 642 s, the harness build 321 s and the mutants 323 s. |

## Tools

Verilator 5.052, slang, Yosys with read_slang, g++ with zlib, Python 3 and, for `make model`, rumur from
Debian's packages. `.ci/run` installs what Debian provides and fails lint plainly when slang is missing.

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
| `make lint` | Verilator `-Wall` and slang on the package, on the full build of bcf_top, on bcf_ing_mcast (not yet in the top) and on the RAM wrappers with their macros; the reduced build is linted by `make lint-top-pnr` |
| `make elab` | Yosys reads every unit of the full build, the top level with the units as black boxes and the flat reduced build, and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench, the model self-test, the harness smoke runs on the model and on the RTL top, and the directed top-level cases |
| `make model` | the two rumur models (outside CI) |
| `make obj/bcf_tb` | the C++ harness, with the Verilated top when `rtl/top/bcf_top.sv` is present |
| `.ci/run` | what CI runs; it ends with `N passed, N failed` |

`obj/bcf_tb` takes the options of the requirements' command lines. Mesh mode and multicast are refused with a
message, and so is `--system=4` with `--dut=rtl`, because the four-instance wrapper of the RTL top is not
built. `--system=4 --reset-at=N` runs on four model adapters.

| Command | What it runs |
| --- | --- |
| `make tb-smoke`, `make tb-smoke-rtl` | a short uniform run on the model and on the RTL top (in `make test`) |
| `make tb-link-break tb-control-loss tb-all-voqs tb-cell-boundary tb-seq-wrap tb-strict-idle` | the directed top-level cases on the model (in `make test`); `TB_DUT=rtl` runs them on the RTL top |
| `make tb-uniform tb-uniform-2down tb-hotspot tb-isolation tb-single-voq tb-system-reset` | the requirements' runs, outside CI; `TB_DUT=rtl` runs them on the RTL top |
| `make synth`, `make synth SYN_CONFIG=pnr` | Yosys and OpenSTA at the slow ASAP7 corner, full size or the reduced build |

The reduced configuration `BCF_CFG_PNR` (512 VOQs, 2,048 buffers, same field widths) is selected by
defining `BCF_PNR`. It is meant for `make pnr`, which does not exist yet.

## Features that work today

Unicast packets cross the RTL top in fabric mode with every packet checked against the reference model
(`make tb-smoke-rtl`). Each unit below also runs in its own testbench against a model written from the
specification.

| Unit | Test | Shown there |
| --- | --- | --- |
| bcf_ing_seg, bcf_ing_buf | `make test-ing_buf` | one beat per cycle accepted at 16 sizes from 64 to 9,216 bytes, one buffer read per cycle through queue changes, every bank pattern with no conflict, every unicast row read once |
| bcf_voq_ctl | `make test-voq_ctl` | events on one VOQ in every order and spacing with per-VOQ credit conservation, 2.99 events per cycle without loss, one offer per one-packet job, status delay within the specification's bound, nothing sent to unready nodes, all 8,192 VOQs at once |
| bcf_ing_sched | `make test-ing_sched` | cell packing checked cell by cell, 446.6 Gb/s from a single VOQ of 9,216-byte packets, jobs ended when the destination falls unready, counters at ING 0x0300, the group table written and read back |
| bcf_ing_mcast | `make test-ing_mcast` | the multicast replication engine alone: class token buckets, one group read per packet, one copy or counted drop per cycle in node order, exactly one freeing job per packet, multicast stream vcounts (not yet connected, see below) |
| bcf_spray | `make test-spray` | bytes level within two cells, the input never waits, XOFF for 20,000 cycles on one node's only link leaves the other nodes' rate unchanged, rejoin at the smallest deficit, mesh groups kept level by themselves |
| bcf_link | `make test-link` | back-to-back cells of every length at one word per cycle, CRC against zlib, XOFF both ways, cut cells, keepalive loss and return, nothing sent or taken before NODE_CFG, no cell started while ENABLE is 0 |
| bcf_ctl | `make test-ctl` | gathering per node, parsing, incarnation rules, zero in unused header fields, messages unsent after 512 cycles dropped and counted |
| bcf_egr_reord | `make test-egr_reord` | in-order release at one cell per cycle, two losses skipped within one timeout, sequence wrap with a missing cell, segment maps of padded packets |
| bcf_egr_reasm | `make test-egr_reasm` | packets rebuilt behind the real reorder unit at lengths 65, 66, 67, 1,499 and 9,215, a packet ending on a cell boundary next to a 39-cell packet, discards, one egress beat per cycle |
| bcf_egr_credit | `make test-egr_credit` | the DR-1 and second-review store cases, one-cell grants to one-packet VOQs, 8 sources sharing a 100 Gb/s port evenly, a lower class starved by a strict class without counting idle time, a busy flow's lost grant found, late cells |
| bcf_regs, bcf_top | `make test-top` (a known issue, see below) | reset values after power-up and after a core reset, every PSTRB lane, unmapped and read-only addresses, `include/bcf_regs.h` against the register map, table access, interrupts through IRQ_ENABLE to irq and W1C, each reset alone in mid-traffic during a core read and write, an access in the first cycle after each reset, TREADY gated by INIT_DONE, CONFIGURED and ENABLE, the mode sequencer's drain, flush request and refusals while busy |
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
| Spray byte spread over 12 links (unit) | within two cells (512 bytes) | 240 bytes | `make test-spray` |
| Per-source share of a 100 Gb/s port, 8 sources, every 50,000-cycle window (unit) | within 3% of one eighth | 0.984 to 1.012 | `make test-egr_credit` |
| Multicast class rate against MCAST_RATE (unit) | within 2% | within 0.04% | `make test-ing_mcast` |

The requirements' runs on the RTL top (64 nodes, fabric delay 200 to 1,200 cycles, 200,000 cycles after
warm-up). Every packet's verdict comes from the reference model, and the runs below had no mismatch.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered over offered into and out of the DUT, uniform 64 to 9,216 bytes at 95% load, 12 links | at least 0.99 | 1.0048 in, 1.0052 out | `make tb-uniform TB_DUT=rtl` |
| The same with links 4 and 9 down | at least 0.99 | 1.0059 in, 1.0054 out | `make tb-uniform-2down TB_DUT=rtl` |
| Cycles with TVALID high and TREADY low, both runs | 0 (one beat per cycle) | 0 | `make tb-uniform TB_DUT=rtl` |
| Reorder wait, 99.9th percentile | at most 1,064 cycles | 1,118 (12 links), 1,274 (10 links), missed | `make tb-uniform TB_DUT=rtl` |
| Isolation, 8 sources on one 100 Gb/s port, worst source in a 50,000-cycle window | within 3% of one eighth | 100% off, missed | `make tb-hotspot TB_DUT=rtl` |
| Other ports during the hotspot run | at least 0.99 | 0.9982 | `make tb-hotspot TB_DUT=rtl` |
| Recovery after link 3 is cut at full load | within 3,048 cycles | 3,665 cycles, missed | `make tb-hotspot TB_DUT=rtl` |

## Known issues

| Issue | Reason |
| --- | --- |
| Grants can be written off although they arrived | On an earlier RTL, grants took 3,500 to 5,300 cycles from issue to the source's bcf_voq_ctl, more than CONTROL_BOUND (4,096 at reset), so the egress wrote off grants that had arrived, and a flow whose report then ran ahead of its grant count was not granted again, leaving packets undelivered. The latest uniform run shows no lost grant (EGR:0201 at 0), but the control delivery bound of the specification asks for a CONTROL_BOUND of at least 5,120 with the harness's fabric delay, so the case stays open and blocks a release. |
| Isolation on the RTL (`make tb-hotspot TB_DUT=rtl`) | A source gets nothing for a whole window (worst window 100% off one eighth). The RTL does not yet take grants to flows served alone off their deficit, and its waiting-flow claim is a flat 73 cells. With the port held at its share by a slower egress, sources are far from equal (`make test-egr_credit-held`, a known-issue check). |
| Recovery on the RTL (`make tb-hotspot TB_DUT=rtl`) | Every VOQ resumed only after 3,665 cycles against REORDER_TIMEOUT plus 1,000 (3,048). On the model it ranges from 2,717 to 9,243 cycles between versions, because a source that loses several cells while the cut is being detected waits one timeout for each gap. |
| Reorder wait (`make tb-uniform`, with and without `TB_DUT=rtl`) | The 99.9th percentile is 1,118 cycles on the RTL and 1,198 on the model against 1,064. The excess over the fabric's spread is queueing at 95% load. |
| Isolation on the model (`make tb-isolation`) | The worst 50,000-cycle window is 6.7% off one eighth. With packets up to 9,216 bytes, packet granularity alone gives about 2% standard deviation per window. |
| Single VOQ and 128-byte traffic on the RTL | A single VOQ (`make tb-single-voq TB_DUT=rtl`) stops the run at cycle 13,017 on spray's spread_bounded assertion, the same fault as the failing directed cases below, and on an earlier RTL it delivered 0.9 Gb/s because bcf_voq_ctl does not yet count a vector that reports a VOQ as normal as a status message. 128-byte uniform traffic at 95% load (`obj/bcf_tb --dut=rtl --traffic=uniform,load=0.95,len=128-128 --seed=11`) delivers 0.446 of offered into the DUT with 12 links and 0.454 with 10 links, with about 91,000 packets not delivered. The model reaches 430.6 Gb/s from a single VOQ (`make tb-single-voq`). This is data loss and blocks a release. |
| Three directed cases fail on the RTL (`tb-seq-wrap-rtl`, `tb-cell-boundary-rtl`, `tb-strict-idle-rtl`, known-issue checks) | Spray's spread_bounded assertion fires when the DUT sends mostly control cells, and a single VOQ waits for refresh vectors. |
| Control messages at one small-packet job per cycle | A one-packet job makes two status messages (on at the enqueue, off at the grant), and bcf_ctl takes one message per cycle shared with grants. In the unit test at full load 97% of the turn-on statuses were still on their way when the grant arrived. |
| Refresh incast (`make tb-refresh-incast`, a known-issue check) | When the 63 remote adapters refresh in step, their vectors meet on one plane and hold data cells long enough to force a reorder skip. |
| A running flow's lost grant (`make test-egr_credit-fullrate`, a known-issue check) | The lost-grant rule compares a report with a copy at least CONTROL_BOUND old, so a loss is found only once the flow pauses. |
| Slow flow after a lost data cell | It gets one extra grant per REORDER_TIMEOUT until it goes quiet, as the specification states. |
| Several ready bits falling on one shared link | Their late cells can overflow that link's data queue. The cell is dropped and counted and spray's placement assertion fires. Found by reasoning, no test. |
| Multicast | The replication engine is built and tested alone. bcf_ing_buf does not yet hand it the packet's group and port, the dequeue engine has no multicast job port, the packer no copy port, and the egress keeps no multicast contexts, so the harness refuses multicast. |
| Mesh mode | Built in bcf_spray and bcf_link, not in the harness or the reference model, which refuse it. |
| Mode changes | Admission is not closed for the affected queues, a class change always waits DRAIN_TIMEOUT because no unit reports class occupancy, and bcf_ing_buf has no flush, so packets of flushed VOQs stay queued and are sent late and ING:0100 stays 0. This is the one remaining failure of `make test-top`, which runs as a known-issue check. |
| `--system=4` on the RTL | The four-instance wrapper of the RTL top is not built. The reset run passes on model adapters (`make tb-system-reset`). |
| Lint of the reduced build (`make lint-top-pnr`, a known-issue check) | Verilator `-Wall` reports upper address and row bits left unread in bcf_ing_buf, bcf_ing_ptr and bcf_egr_credit_sched at 512 VOQs. |
| bcf_egr_credit's mutants | They were not rerun after the last changes to the unit and are not in CI. |
| The rumur pipeline model | It predates bcf_voq_ctl's deferred settle and retry queues. |
| No synthesis figures | `make synth` exists, but no run has finished yet on this machine, so there are no cell, area or slack figures, and the two single-cycle loops (the link RAM output feeding its read address, the spray choice) are not yet shown to close. |
| No coverage, formal or layout results | `make coverage`, `make formal` and `make pnr` do not exist yet. |
| CI takes longer than ten minutes | In the `.ci/run` made for this landing, `tb-smoke` took 740 s because it waits for the Verilated build of the full top, and `mutants` 646 s. `make elab` had not finished after 35 minutes: the elaboration of bcf_spray, whose 12 data queues of 31 cells now sit in flops, and of the flat reduced top run for over half an hour each, so the elab result of this landing is not known. |
| bcf_spray's data queues | The 12 queues of 31 cells of 2,048 bits are built as flop rings in bcf_fifo, about 764 Kbit of flops. They belong behind the RAM wrapper. |

## Tools

Verilator 5.052, slang, Yosys with read_slang, g++ with zlib, Python 3 and, for `make model`, rumur from
Debian's packages. `.ci/run` installs what Debian provides and fails lint plainly when slang is missing.

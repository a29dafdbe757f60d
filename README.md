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
| `make lint` | Verilator `-Wall` and slang on every unit top and the package |
| `make elab` | Yosys reads every unit top and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench, the model self-test and a short harness run on the model |
| `make model` | the two rumur models (outside CI) |
| `make obj/bcf_tb` | the C++ harness, with the Verilated top when `rtl/top/bcf_top.sv` is present |
| `.ci/run` | what CI runs; it ends with `N passed, N failed` |

`obj/bcf_tb` takes the options of the requirements' command lines. Mesh mode, multicast, `--system` above 1
and `--reset-at` are refused with a message, because those features are not built yet.

The reduced configuration `BCF_CFG_PNR` (512 VOQs, 2,048 buffers, same field widths) is selected by
defining `BCF_PNR`. It is meant for `make pnr`, which does not exist yet.

## Features that work today

Each unit below runs in its own testbench against a model written from the specification.

| Unit | Test | Shown there |
| --- | --- | --- |
| bcf_ing_seg, bcf_ing_buf | `make test-ing_buf` | one beat per cycle accepted at 16 sizes from 64 to 9,216 bytes, one buffer read per cycle through queue changes, every bank pattern with no conflict, every unicast row read once |
| bcf_voq_ctl | `make test-voq_ctl` | events on one VOQ in every order and spacing with per-VOQ credit conservation, 2.98 events per cycle without loss, all 8,192 VOQs at once |
| bcf_ing_sched | `make test-ing_sched` | cell packing checked cell by cell, 446.5 Gb/s from a single VOQ of 9,216-byte packets, jobs ended when the destination falls unready |
| bcf_spray | `make test-spray` | byte balance within two cells, control rotation, no loss under XOFF for cells already on their way |
| bcf_link | `make test-link` | back-to-back cells of every length at one word per cycle, CRC against zlib, XOFF both ways, cut cells, keepalive loss and return |
| bcf_ctl | `make test-ctl` | gathering per node, parsing, incarnation rules |
| bcf_egr_reord | `make test-egr_reord` | in-order release at one cell per cycle, two losses skipped within one timeout, sequence wrap with a missing cell |
| bcf_egr_credit | `make test-egr_credit` | the DR-1 and second-review store deadlock cases, one-cell grants to one-packet VOQs, a lost cell replaced after the reorder timeout, reordered grants kept, a requesting flow served within 47 cycles unpaced |
| bcf_egr_reasm | `make test-egr_reasm` | packets rebuilt behind the real reorder unit, discards, one egress beat per cycle |
| wrappers | `make test-common` | FIFO against a queue model, cell CRC against zlib |
| reference model | `make test-model` | per-packet verdicts through a 12-plane fabric stand-in |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress beats accepted per cycle (unit) | 1 | 1.000 | `make test-ing_buf` |
| Buffer reads per cycle through VOQ changes (unit) | 1 | 1.000 | `make test-ing_buf` |
| Single VOQ throughput, 9,216-byte packets (unit) | 400 Gb/s | 446.5 Gb/s | `make test-ing_sched` |
| Reorder release per cycle (unit) | 1 cell | 1.000 | `make test-egr_reord` |
| Spray byte spread over 12 links (unit) | within two cells (512 bytes) | 208 bytes | `make test-spray` |

The throughput, isolation, reordering and recovery targets of the requirements are measured by
`obj/bcf_tb` on the RTL top. They are not met yet, see below.

## Known issues

| Issue | Reason |
| --- | --- |
| The RTL top loses packets in the harness (`make tb-smoke-rtl`, a known-issue check in CI) | The egress parser steps from one segment header to the next by the packet length, but the packer pads every packet to a 4-byte boundary as the specification says. Every packet whose length is not a multiple of 4 is discarded as a bad segment header. This is data loss and blocks a release. |
| bcf_voq_ctl sends refresh vectors to nodes that are not ready | The unit has no ready vector input, so the gather buffers of absent nodes overflow and their messages are dropped and counted. No packet is lost by it. |
| bcf_ing_sched counters | They sit at ING 0x0030 to 0x0035, not at the specification's 0x0300 to 0x0303. |
| None of the top-level targets is measured on the RTL | Throughput, isolation, the reorder wait and recovery need the RTL top to pass first. |
| The reference model does not yet follow two settled rules | A normal VOQ's status message once its accepted grants cover the reported backlog, and a backlog of 511 read as "511 or more". Until then the model's single VOQ reaches far less than 400 Gb/s and its flows wait for vectors. |
| Model runs (`obj/bcf_tb --dut=model`) miss targets | Isolation (hotspot, 8 sources) is more than 3% off one eighth, the recovery run exceeds REORDER_TIMEOUT plus 1,000 cycles, and the 99.9th-percentile reorder wait is above 1,064 cycles in the uniform run. |
| 128-byte packets over all VOQs with 10 links | Ten links carry one 128-byte packet per 10-word cell only just, so the run drops packets as unready (the limit the design review states for this case). |
| Idle limit under strict priority | The rule that a partial packet waiting for credit keeps its cells is built, but its directed test (a higher strict class taking every grant) has not been written. |
| Spray rejoin | A link that rejoins starts at the deficit of the link chosen last, not at the minimum over the candidates. |
| Spray holds data cells when every reaching queue is full | A long XOFF on every link toward one node also delays the data cells behind them for other nodes. |
| bcf_voq_ctl eligibility rate | With one packet per job, the picker gets at most 0.5 jobs per cycle, below the small-packet worst case. Status messages can be deferred to the next walk lap under small-packet load. Vectors go to every node, since the unit has no ready vector. |
| Multicast, mesh mode, mode changes, `--system=4`, `--reset-at` | Not built. A mode change request applies the shadow values at once, without drain or flush. |
| No coverage, formal, synthesis or layout results | `make coverage`, `make formal`, `make synth` and `make pnr` do not exist yet. |
| The register and reset testbench of the top (`make test-top`) runs as a known issue | It landed together with the top, before its result on the integrated design was known. |
| bcf_egr_credit's mutants are not in CI yet | Its nine rows are drawn; their run had not finished when this landed. |
| CI takes longer than ten minutes | Lint and elaboration of every unit and the Verilator build of the full top dominate. |

## Tools

Verilator 5.052, slang, Yosys with read_slang, g++ with zlib, Python 3 and, for `make model`, rumur from
Debian's packages. `.ci/run` installs what Debian provides and fails lint plainly when slang is missing.

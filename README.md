# Haworth-PSN

Haworth-PSN is a packetized scan and hierarchical memory-repair fabric for a
16-cluster vision processor, written in SystemVerilog. A mesh of 72-bit
virtual-channel test routers connects one tile per cluster with a hub at
router (0,0). The hub holds the JTAG and APB host access, the test scheduler,
the pattern DMA and the spare allocator. Each tile holds the cluster's network
interface, scan host, MBIST controller, redundancy analyser and local repair
cache. The block ships in a large build (4x4 mesh, 16 clusters of 64 SRAMs,
4,096-bit fuse store) and a small build (2x2, 4 clusters of 16 SRAMs,
1,024 bits).

## Block diagram

```
             JTAG   APB4          AXI4          fuse macro
               |     |              |              |
        +------+-----+--------------+--------------+-------+
        | hub  |     |              |              |       |
        |   hw_access (TAP, APB, lock, IRQ)   hw_pdma  hw_alloc
        |        |                      (rings, staging)   |
        |   hw_sched (jobs, DRR, fencing, credits, CQ)     |
        |        |                                         |
        |   hw_ni (controller)               hw_ni (allocator)
        +--------+-----------------------------------------+
                 | west                         south |
              +--+------------------------------------+--+      +-----------+
              | tile (0,0)                              |------| tile (1,0)|--- ...
              |  hw_rtr -- hw_ni -- hw_scanhost          |      +-----------+
              |                 \-- hw_mbist -- hw_bira  |            |
              |                 \-- hw_lrc               |           ...
              +-------------------------------------------+
                 |  scan port, SRAM test bus, repair chain, pwr_ok
              cluster 0 (outside the block)
```

## Features

The features below are built and tested.

- IEEE 1149.1 TAP with IDCODE, BYPASS and a FABRIC register for one hub
  register access, crossing to the fabric clock by a four-phase handshake.
- APB4 slave, one register file for both hosts, and an ownership lock with
  APB priority, an APB break key and per-host staging cleared on a lock change.
- Host injection of whole packets with end-to-end credits per cluster, a
  completion-queue reservation for every answer a packet can cause, and one
  command outstanding per cluster unit.
- Five-port router with 4 virtual networks of 2 VCs, 4-flit buffers, XY
  lookahead routing, credit flow control, VC selection from free-VC queues,
  speculative switch allocation and lookahead bypass, and packets of one flow
  kept in order across the two VCs.
- Network interface for clusters and hub endpoints, with per-VNET queues,
  store-and-forward injection, command dispatch, cluster registers, credit
  return and fencing of CTRL and SCAN traffic.
- Scan host for 16 chains of up to 2,048 cells with masked compare, a result
  per pattern and a log of the first 8 failing patterns.
- MBIST with March C-, checkerboard and 16-element programmed microcode,
  compare pipelined over a read latency of 1 to 4 cycles.
- Redundancy analysis of each SRAM with 2 spare rows and 2 spare columns:
  must-repair while MBIST runs, then an exhaustive search pipelined over an
  8-entry fail list.
- Local repair cache of 32 entries per cluster, loaded from the fuse records
  at boot, with spare requests carrying sequence numbers and retries, and
  the repair chain reloaded after boot, each grant and each power-up. A
  chain load never runs under an MBIST run, and each cache report holds a
  reserved completion-queue entry and a credit, so no report is dropped.
- Spare allocator with reserved quotas, capped shared pools and a ceiling of
  28 records per cluster, idempotent answers, boot read with SEC-DED
  correction, boot distribution, and fuse programming behind the answer, on
  each grant or by a host's fuse commit, with programmable macro timing,
  pulse retry, read-back and relocation.
- Pattern DMA with a 128-bit AXI4 master, one descriptor ring per cluster,
  up to 16 reads of 64 bytes outstanding into a 32-slot staging buffer of
  2 KB on a single-port macro, a miscompare log ring and status write-back,
  and error handling that stops only the failing cluster's ring.
- Job admission oldest ready first under a programmable shift-power budget,
  with over-budget and fenced jobs ended at once.
- Weighted deficit round robin over the clusters and the host class. SCAN
  packets launch on a grid of slots of programmable length, one packet a
  slot, and a fenced cluster's turn becomes a run of idle slots, so the
  other clusters keep their rates. Host CTRL packets pass on a lane of
  their own beside the slots.
- Controller NI with two SCAN packets open at once, one on each SCAN VC,
  sent in the order of their launch and ahead of CTRL flits.
- Per-cluster fence, drain and timeout state machine with a progress timer
  per unit, a job timer, heartbeats from the scan host and MBIST, and a
  release that waits for power and the repair chain.
- Murphi models of the spare-request mailbox and of the allocator pipeline.
- Line and branch coverage of the RTL per unit and SVA cover points bound
  into every unit, gathered from the Verilator pass of the tests.
- In-flight soft repair: with a cache's soft-repair enable set, a result is
  applied at once as soft entries and requested as usual, and an MBIST run
  starts, and ends, only with the repair chain loaded. A run that waits
  32,768 cycles for the cache ends with status BUSY.
- Layout of every unit of both builds with the ASAP7 flow at both corners,
  equivalence of each routed netlist with its RTL, and the boot, test,
  repair and reboot flow run on the small build's netlist from unknown state
  (tools/README.rst).

CI's time on a machine of 2 cores is over its budget, two router
inductions are undecided, and a clear of the allocator's sticky status
while a reserve is still short raises no second allocator interrupt, which
the specification asks for. doc/known_issues.rst lists these with the other
known issues.

## Measured results

Each figure names the make target that measured it.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Router zero-load head latency, corner to corner (4x4) | 2.00 cycles a hop bypassed, 4.00 buffered | 2 bypassed, at most 4 buffered | `make test` (rtr_measure_4x4) |
| Router zero-load body latency, corner to corner (4x4) | 2.00 cycles a hop | none | `make test` (rtr_measure_4x4) |
| Stream rate of one bypassed VC inside a 9-flit packet | 1.000 of the link, credit loop 4 cycles | none | `make test` (rtr_measure_4x4) |
| Stream rate of two buffered VCs of one network | 1.000 of the link | none | `make test` (rtr_measure_4x4) |
| Spare requests of all 16 clusters back to back, answer time | worst 98, mean 39.8 cycles, every cache starting in the same cycle | every request within 400 cycles | `make test` (repair_answer_burst_large) |
| Random repairable fault maps repaired by the BIRA | 20,000 of 20,000 (100%) | at least 99.5% | `make test` (bira_measure) |
| hw_rtr at 360 MHz, ASAP7 slow corner | 370 ps slack, 53,375 cells | slack >= 0 | `make synth-rtr` |
| Large build at 360 MHz and TCK at 50 MHz, ASAP7 slow corner, before placement | 58 ps worst slack (hw_sched), 1,598,465 cells | slack >= 0 | `make synth` (doc/synthesis.rst) |
| Credit conservation and no interleaving with the lookahead bypass, one router (2 VCs) and router-to-router link | proved (k-induction) | proved | `make formal` |
| Same, one router with 8 VCs and the NI-to-router link | undecided: induction stopped after 3,000 s; NI link checked to 8 cycles only | proved | `make formal-full` |
| Allocator ownership, quota and answer properties (2 clusters, 4 records) | one owner a record, no refusal inside a quota and one answer per request proved; a grant, a refusal and both kinds of repeated answer reached by step 40 | proved | `make formal` |
| Scheduler (2 clusters): admitted cost within the power budget | proved (k-induction) | proved | `make formal` |
| Scheduler (2 clusters): a unit without progress for more than `PROGRESS_TIMEOUT` cycles leaves its cluster ACTIVE, FENCED the cycle after the drain | proved (k-induction) | proved | `make formal` |
| Scheduler (2 clusters): completion and job event queues never overflow, every answer holds its reservation | checked to 8 cycles only | proved | `make formal` |
| DMA reads outstanding, read unit alone | at most 16, proved (k-induction) | proved | `make formal` |
| DMA log records in sequence order, every gap counted as a drop, log unit alone | proved (k-induction) | proved | `make formal` |
| DMA staging slots never given twice or lost, read unit, slot lists and stage together | checked to 11 cycles only; induction stopped after 10 minutes without an answer | proved | `make formal` |
| Controller NI SCAN packet buffers, read index inside the buffer and the packet written | proved (k-induction); a 9-flit packet's tail read from the last entry at step 19 | proved | `make formal` |
| Mailbox model, 4 clusters | no error, 1,160,382 states | no error | `make model` |
| Weighted shares of 8 clusters at weights 1 to 4 over 200,000 cycles, large build, slot length 13 | worst error 0.1%, no slip | within 3% | `make test` (share_fair, in Verilator), `make test-full` (both simulators) |
| Shares after the weights change while traffic runs | worst error 0.4%, no slip | within 3% | `make test` (share_weights, in Verilator), `make test-full` |
| A cluster that stops accepting, time to fenced | 1,120 cycles | within 2,048 | `make test` (share_isolation, in Verilator), `make test-full` |
| Other clusters' rates after the fence, over 100,000 cycles | move by 0.26% at most, no slip | move by less than 2% | `make test` (share_isolation, in Verilator), `make test-full` |
| Same, with a host reading a register every 200 cycles | 0.26% at most, no slip | less than 2% | `make test` (share_polled, in Verilator), `make test-full` |
| SCAN payload on the injection link, 8 clusters admitted | 123,077 flits in 200,000 cycles, 8 flits every 13 cycles (0.615 a cycle) | 8 flits a slot of 13 cycles | `make test` (share_fair, in Verilator), `make test-full` |
| Slot length sweep, S = 9 to 12: other clusters' worst rate change and slips of share_isolation | 9: 1.60%, 11,717 slips; 10: 2.05%, 5,464; 11: 0.22%, 2; 12: 0.24%, 0 with S written, 1 from reset | reset S is the smallest with no slip and a margin to 2% | `make test-full` (share_*_sN) |
| DMA reads outstanding | 16 | 16 | `make test` (job_all, pdma_reads_in_flight) |
| Line and branch points of rtl/ hit, the 250 tests of the Verilator pass | 99.4% of lines (983 of 989), 98.6% of branches (1,589 of 1,612); 36 of 36 cover points hit | 90% each; every cover point hit | `make coverage` |
| Mutants of every unit | 38 killed of 38 rows | all killed or proved equal | `make mutants` |

`make synth` gave the cells and worst setup slack of each unit below, for
the large build at the ASAP7 slow corner before placement (clk_i at 360 MHz,
TCK at 50 MHz). doc/synthesis.rst gives the constraints and paths.

| Unit | Instances | Cells | Slack clk_i | Slack TCK |
|---|---|---|---|---|
| hw_access | 1 | 1,679 | 1,299 ps | 2,571 ps |
| hw_sched | 1 | 56,367 | 58 ps | - |
| hw_pdma | 1 | 46,646 | 114 ps | - |
| hw_alloc | 1 | 36,593 | 180 ps | - |
| hw_ni | 18 | 274,256 | 921 ps | - |
| hw_rtr | 16 | 772,560 | 115 ps | - |
| hw_scanhost | 16 | 73,648 | 719 ps | - |
| hw_mbist | 16 | 82,384 | 1,032 ps | - |
| hw_bira | 16 | 117,408 | 589 ps | - |
| hw_lrc | 16 | 124,672 | 759 ps | - |
| hw_hub, hw_tile glue and hw_top | 18 | 12,252 | 1,158 ps | 7,900 ps |
| Total | | 1,598,465 | 58 ps | 2,571 ps |

The worst path is in hw_sched, from a host's pending descriptor to the
deficit counters of the weighted round robin. The path of hw_pdma from a
ring's state to the staging slots' lists, 69 ps in the run before, is gone.
Its worst path now comes from the scheduler's take. The slack of a unit
moves by up to several hundred picoseconds between runs whose sources
differ only in another unit, so the margins of hw_sched, hw_pdma and
hw_alloc are thin (doc/synthesis.rst, section 4, and doc/known_issues.rst).

`make pnr` lays out each unit alone at the WC and BC corners and proves each
routed netlist equal to its RTL. Every unit of both builds passed, with every
net routed, no DRC violation of the router, positive slack at both corners
and its netlist proved equal. The figures come from two runs. Run 2 laid out
again the units whose RTL changed after run 1 (hw_alloc, hw_pdma and the
hub's NI), and hw_tile (large), whose layout did not finish in run 1. The
unit folders of run 1 were not kept, and no single run has laid out every
unit on this RTL (doc/synthesis.rst, section 6, and doc/known_issues.rst).
The glue of hw_hub and hw_top is not laid out alone, and the tile's glue is
laid out in hw_tile.

| Unit (build) | Run | Cells | Area | DRC | WC setup | WC hold | BC setup | BC hold | Equal to RTL |
|---|---|---|---|---|---|---|---|---|---|
| hw_access (small) | 1 | 2,121 | 318 um2 | 0 | 1,693.4 ps | 36.3 ps | 1,891.3 ps | 31.0 ps | proved |
| hw_access (large) | 1 | 2,127 | 318 um2 | 0 | 1,691.8 ps | 36.6 ps | 1,889.1 ps | 31.0 ps | proved |
| hw_sched (small) | 1 | 37,822 | 5,430 um2 | 0 | 720.3 ps | 74.3 ps | 1,063.3 ps | 33.7 ps | proved |
| hw_sched (large) | 1 | 67,474 | 9,363 um2 | 0 | 446.9 ps | 74.4 ps | 954.5 ps | 33.7 ps | proved |
| hw_pdma (small) | 2 | 26,253 | 5,423 um2 | 0 | 930.3 ps | 66.0 ps | 1,580.9 ps | 21.4 ps | proved |
| hw_pdma (large) | 2 | 52,870 | 9,293 um2 | 0 | 863.1 ps | 74.6 ps | 1,510.7 ps | 18.6 ps | proved |
| hw_alloc (small) | 2 | 11,586 | 1,732 um2 | 0 | 1,165.1 ps | 71.8 ps | 1,625.3 ps | 36.4 ps | proved |
| hw_alloc (large) | 2 | 38,348 | 5,682 um2 | 0 | 1,068.3 ps | 73.7 ps | 1,590.3 ps | 33.7 ps | proved |
| hw_lrc (small) | 1 | 8,276 | 1,238 um2 | 0 | 931.1 ps | 55.9 ps | 1,158.7 ps | 31.0 ps | proved |
| hw_lrc (large) | 1 | 8,169 | 1,230 um2 | 0 | 884.4 ps | 46.6 ps | 1,140.9 ps | 31.0 ps | proved |
| hw_ni | 1 | 23,553 | 3,405 um2 | 0 | 1,041.5 ps | 74.3 ps | 1,221.0 ps | 33.7 ps | proved |
| hw_ni (hub) | 2 | 20,390 | 2,926 um2 | 0 | 1,118.3 ps | 67.0 ps | 1,631.7 ps | 33.9 ps | proved |
| hw_rtr | 1 | 61,349 | 8,631 um2 | 0 | 901.7 ps | 73.8 ps | 1,535.8 ps | 33.6 ps | proved |
| hw_scanhost | 1 | 5,005 | 756 um2 | 0 | 1,250.5 ps | 35.8 ps | 1,313.1 ps | 30.1 ps | proved |
| hw_mbist | 1 | 5,281 | 796 um2 | 0 | 1,446.1 ps | 32.3 ps | 1,779.4 ps | 27.5 ps | proved |
| hw_bira | 1 | 7,361 | 1,025 um2 | 0 | 1,154.7 ps | 43.2 ps | 1,271.4 ps | 33.3 ps | proved |
| hw_tile (small) | 1 | 97,331 | 14,108 um2 | 0 | 660.9 ps | 60.6 ps | 1,114.6 ps | 23.5 ps | proved |
| hw_tile (large) | 2 | 97,663 | 14,155 um2 | 0 | 473.7 ps | 65.2 ps | 1,039.7 ps | 24.4 ps | proved |

`make gate` ran the small build's netlist (358,395 cells) from unknown state
through the boot, test, repair and reboot flow and passed, with every control
output known from inside reset to the end, in 23,065 cycles and 51 s of
simulation (doc/synthesis.rst, section 7).

## Running

The test command is `make test`. The other targets are listed below.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, and the register header |
| `make test` | Every test of dv/tests.list in the team's simulator and then in Verilator, but the long share and answer-time measurements and the slot length sweep, which the team's simulator runs only in `make test-full` (doc/verification.rst, section 2.2) |
| `make test-full` | Every test of dv/tests.list in both simulators, the slot length sweep included |
| `make test-verilator-top` | The top-level tests in Verilator alone |
| `make coverage` | Line and branch coverage of rtl/ per unit and the hit count of every cover point, from the data of the Verilator pass (doc/verification.rst, section 6) |
| `make elab` | Synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | Runs the mutants of dv/mutants.tsv against their tests, and proves the survivors of dv/mutants_equiv.tsv equal to the RTL |
| `make formal` | SymbiYosys proofs of the router, its links, the controller NI's SCAN buffers, the scheduler, the DMA and the allocator, every task in parallel (`JOBS` at a time), each ended after `FORMAL_TIMEOUT` (1,200 s) |
| `make formal-full` | The two long router inductions (8 VCs, NI link), with a limit of 14,400 s |
| `make model` | Murphi models of the mailbox, checked with rumur |
| `make openocd` | OpenOCD reads IDCODE and walks the instruction register over remote_bitbang |
| `make synth` | Synthesis and timing of the large build, whole, with cells and slack per unit |
| `make synth-rtr` | Synthesis and timing of hw_rtr alone |
| `make synth-tile` | Synthesis and timing of hw_lrc and hw_mbist, each alone |
| `make pnr` | Every unit of both builds laid out alone at both corners, each routed netlist proved equal to its RTL, and the reports checked (doc/synthesis.rst, section 6) |
| `make gate` | The small build synthesized whole and its netlist run from unknown state through the boot, test, repair and reboot flow |

`make test ONLY=regex` runs a subset. The tools each step uses, with their
versions and commands, are described in tools/README.rst.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module a file, with .f file lists (rtl/hw_top.f is the whole design) |
| dv/ | Testbenches, bus-functional models, cluster models, the reference model, tests.list and mutants.tsv |
| doc/ | Interface specification, unit documents, mailbox protocol, design review, test plans, known issues |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models |
| syn/ | Timing constraints, and the layout settings and constraints in syn/layout |
| sw/include/ | Register header for software |
| tools/ | Bindings of the team's simulator, synthesis, layout and equivalence tools |
| scripts/ | Test runner, mutation, coverage and layout report scripts |

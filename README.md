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

## 1. Block diagram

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

## 2. Release

This is release 1.1 of Haworth-PSN. Like release 1.0, it holds the
features that the requirements give to their first, second and third
releases. A class of the round robin whose packet waits for a credit or
answer room keeps its turn and gives up its slots as held slots, so a
credit-bound cluster does not change the other clusters' rates when it is
fenced. The DMA gives the exact number of results of each SCAN packet of a
long chain. It shares its staging slots by the clusters' weights, so a
heavy cluster behind a 100-cycle memory has its packets landed when its
turn comes. An answer allowance ties each cluster's reservations in the job
event queue to its own slots, and each cluster has 16 answer entries of its
own, so clusters on short chains keep their rates when another cluster is
fenced or its chains slow down. A
CTRL packet whose length does not match its type is charged to the
cluster's register unit, which answers it. The TAP takes the fabric reset
through a synchronizer, and in scan test mode holds a reset pulse until it
has seen it, so a JTAG access in flight reads ABORTED whatever the timing
of the reset. Every unit of both builds, and the tile whole, is laid out at
2,777 ps with hold budgeted between units, and `make gate` and `make synth`
pass on this RTL (section 3). Two checks that the requirements ask for are
not complete (section 2.2).

The scan broadcast is specified and its specification reviewed (Scan
Broadcast, and Design Review, sections 10 and 11), but it is not built. It
and the other features that the requirements place after the third release
(scan decompression and compaction, logic BIST, IEEE 1500 wrappers and ECC
logs) are not part of this release.

### 2.1 Features

The boot, test, repair and reboot flow runs in both builds with no
stand-ins. A host starts an MBIST run over JTAG or APB, its command goes
through the scheduler and the routers to the cluster, a failing SRAM is
repaired through its local cache, the mailbox and the fuse store, and the
repair is read back at the next boot. The units of that flow are listed
below.

- IEEE 1149.1 TAP with IDCODE, BYPASS and a FABRIC register for one hub
  register access, crossing to the fabric clock by a four-phase handshake.
- APB4 slave, one register file for both hosts, and an ownership lock with
  APB priority, an APB break key and per-host staging cleared on a lock change.
- Host injection of whole packets with end-to-end credits per cluster, a
  completion-queue reservation for every answer a packet can cause, and one
  command outstanding per cluster unit.
- Job admission oldest ready first under a programmable shift-power budget,
  with over-budget and fenced jobs ended at once.
- Network interface for clusters and hub endpoints, with per-VNET queues,
  store-and-forward injection, command dispatch, cluster registers, credit
  return and fencing of CTRL and SCAN traffic.
- Scan host for 16 chains of up to 2,048 cells with masked compare, a result
  per pattern and a log of the first 8 failing patterns.
- MBIST with March C-, checkerboard and 16-element programmed microcode,
  compare pipelined over a read latency of 1 to 4 cycles.
- Local repair cache of 32 entries per cluster, loaded from the fuse records
  at boot, with the repair chain reloaded after boot, each grant and each
  power-up. A chain load never runs under an MBIST run, and each cache report
  holds a reserved completion-queue entry and a credit, so no report is
  dropped.
- Spare allocator with a reserved quota and a cap on the shared pool for
  each cluster, a ceiling of 28 records per cluster, boot read with SEC-DED
  correction and boot distribution.

The features of the requirements' second release are listed below. The router pipeline
and the repair search replace the plain five-stage pipeline and the
must-repair-only analysis of their first release.

- Five-port router with 4 virtual networks of 2 VCs, 4-flit buffers, XY
  lookahead routing, credit flow control, VC selection from free-VC queues,
  speculative switch allocation and lookahead bypass, and packets of one flow
  kept in order across the two VCs.
- Redundancy analysis of each SRAM with 2 spare rows and 2 spare columns.
  Must-repair runs while MBIST runs, and an exhaustive search pipelined over
  an 8-entry fail list follows.
- Spare requests with sequence numbers, resent after a programmable timeout
  up to a limit, and answered idempotently, a repeat getting the stored
  answer.
- Weighted deficit round robin over the clusters and the host class. SCAN
  packets launch on a grid of slots of programmable length, one packet a
  slot, and a fenced cluster's turn becomes a run of idle slots, so the
  other clusters keep their rates. A class whose packet waits for a credit
  or answer room keeps its turn and fills it with idle slots, counted in
  `SLOT_IDLE`. Each slot adds to its cluster's answer allowance, which
  bounds the job event entries that the cluster's packets reserve. Host CTRL
  packets pass on a lane of their own beside the slots.
- A data packet whose last slice ends a window returns its SCAN credit in
  that window's `SCAN_RESULT`, so chains of 1 and 2 cells send the controller
  no `CREDIT` message per packet.
- Controller NI with two SCAN packets open at once, one on each SCAN VC,
  sent in the order of their launch and ahead of CTRL flits.
- Per-cluster fence, drain and timeout state machine with a progress timer
  per unit, a job timer, heartbeats from the scan host and MBIST, and a
  release that waits for power and the repair chain.

The features of the requirements' third release are listed below.

- Pattern DMA with a 128-bit AXI4 master, one descriptor ring per cluster,
  up to 16 reads of 64 bytes outstanding into a 32-slot staging buffer of
  2 KB on a single-port macro refilled by the clusters' weights, a
  miscompare log ring and status write-back,
  and error handling that stops only the failing cluster's ring. Each SCAN
  packet of a chain of 8 cells or more is given with the exact number of
  results it causes, 0 or 1, and shorter chains keep the bound of their
  length.
- Fuse programming behind the answer, on each grant or by a host's fuse
  commit, with programmable macro timing, pulse retry, read-back and
  relocation.
- In-flight soft repair. With a cache's soft-repair enable set, a result is
  applied at once as soft entries and requested as usual. An MBIST run
  starts, and ends, only with the repair chain loaded, and a run that waits
  32,768 cycles for the cache ends with status BUSY.
- Hub, cluster, DMA and allocator registers, a register header for software
  (sw/include), and eight interrupt sources with status and enable
  (completion queue, fence, lock broken, injection error, job done, job
  error, allocator error and fuse programming).

### 2.2 Known issues

The Known Issues document (doc/known_issues.rst) lists every known issue
with its reason. Two checks are not complete. The k-induction of the router
with all 8 VCs and of the router's link to a cluster NI did not decide
within 3,000 s in runs of the proof files outside make (hw_rtr Router,
section 10.4), so credit conservation and no interleaving are proved for
one router with 2 VCs and for a router-to-router link, and the NI link is
checked to 8 cycles. The glue of hw_hub and hw_top is not laid out alone, so
the wires between the hub's units are budgeted in the layouts and timed only
before placement.

`make synth` passed at 2,777 ps with 46.4 ps of worst setup slack before
placement (hw_rtr) on this RTL. Synthesis seed 1 was not run on it; on the
RTL before the scheduler's per-cluster answer entries it passed with 41.8 ps
(hw_sched). These margins are smaller than the spread seen between draws. No test is
listed as failing. The layouts take their
port delays from the timing budgets between units and hold 50 ps at every
output for inputs that may change 20 ps after the clock (Synthesis and
Timing, section 8), and every unit meets them. The 30 ps left for skew
between the units' clock trees is not checked, because hw_top is not laid
out. The least setup slack after layout is 14.8 ps (hw_pdma, small build).
The scheduler's answer queues and the DMA's staging slots are checked to
10 and 11 cycles only. The CI time on this tree is not measured (section 3).

The rows of the Known Issues document that come closest to a data loss or a
hang are listed below.

- At a slot length of 9, a CTRL flit of the controller can wait without
  bound while every slot carries a 9-flit SCAN packet, and the cluster's
  progress timer counts meanwhile. This is a possible hang at that setting.
  At the reset value of 13 the wait is bounded at 85 cycles, a derived bound
  that is not measured (hw_sched test scheduler, section 6.5).
- An outbound NI packet longer than its queue would stall injection. Only an
  assertion catches it, and the hosts cannot cause it, because the scheduler
  refuses CTRL packets over 2 flits.
- A soft request stuck at its retry limit holds the cache's later soft
  requests until a RESTART or an answer. The limit is reported to the host.
- A cluster whose reports are not read holds its own results and requests.
  Other clusters are not held.
- The completion queue's 32 answer entries are shared by host packets of
  every cluster, so long host commands to some clusters (three MBIST runs,
  for example) can keep a host's command to another cluster pending, and
  the host's further commits are refused meanwhile. No test runs the case.
- Log records are dropped when the DMA's log writes are slow. Each drop is
  counted and takes a sequence number, so the loss can be seen.
- A weight above 4 is not served in proportion, because a cluster holds at
  most 4 SCAN packets in flight. Only weights 1 to 4 are measured.
- `alloc_burst` once ended without a result line under heavy load. It passed
  alone and in the next full run, and the cause was not found.

The allocator's handling of a garbled fuse read-back and of a verify
failure that meets a grant is not tested, so a corruption there would not
have been seen.

## 3. Measured results

Each figure below is given with the make target that measured it. The
document that records it names the RTL it was measured on. The targets are
those of the requirements, except those of the weight change and of hw_rtr
alone, which the design adds.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Zero-load head latency, corner to corner (4x4), bypassed | 2 cycles per hop | 14 cycles, 2.00 a hop, in both directions | `make test` (rtr_measure_4x4) |
| Same, buffered | at most 4 when buffered | 28 cycles, 4 at each of the 7 routers | `make test` (rtr_measure_4x4) |
| Shares of 8 clusters at weights 1 to 4 (large build) | each gets its weighted share of the injection link within 3% over 200,000 cycles | largest error 0.1% | `make test` (share_fair, in the team's simulator), `make test-full` |
| Shares after the weights change while traffic runs | each within 3% | largest error 0.4% | `make test` (share_weights, in the team's simulator), `make test-full` |
| A cluster that stops accepting, time to fenced | within 2,048 cycles | 1,120 cycles | `make test` (share_isolation, in the team's simulator), `make test-full` |
| Other clusters' rates after the fence, also with a host reading a register every 200 cycles, and with the fenced cluster short of credits before its stop | move by less than 2% | 0.19% at most, no slip | `make test` (share_isolation, share_polled, share_isolation_held, in the team's simulator), `make test-full` |
| Slots of a credit-bound cluster at weight 4 among 7 backlogged clusters, and the others' rates after its fence | each within 3% of its weighted share over 200,000 cycles, rates move by less than 2% | every slot share exact, 1,517 held slots counted, rates moved 0.00% | `make test` (share_slow, share_slow_fence, in the team's simulator) |
| Shares and rates across a fence with a 100-cycle memory, jobs started one by one (small build, 4 clusters at weights 1 to 4, S = 11; large build, 4 and 8 clusters) | each within 3%, others' rates move by less than 2% | shares exact in the small build, 0.1% in the large; rates moved 0.00% (small), 0.13% and 0.12% (large) | `make test` (share_refill, share_refill_large, share_refill_large_four) |
| Shares with chains of 1 cell (small build 4 clusters, large build 8 clusters at weights 1 to 4) and of 2 cells (small build, large build with 4 and 8 clusters) | each within 3% | 1 cell: within 0.8% (small) and 0.9% (large); 2 cells: within 0.4% in the small build and the large build with 4 clusters, 0.8% with 8; packets and held slots as the answer allowance gives | `make test` (share_room, share_room_large, share_room_l2, share_room_l2_large_four, share_room_l2_large) |
| Other clusters' rates across a fence while the answer allowance limits every cluster (chains of 1 and 2 cells, small build 4 clusters, large build 8) | move by less than 2% | 0.00% in every row, counted over whole periods of the allowance (32 rounds); fenced within 1,059 to 1,250 cycles | `make test` (share_room_fence, _c2, _c0, _l2, _large, _large_c4) |
| Spare requests of all 16 clusters back to back (request handshakes released together by the testbench), answer time | every request is answered within 400 cycles | worst 98, mean 39.8 cycles | `make test` (repair_answer_burst_large, in the team's simulator), `make test-full` |
| Random repairable fault maps | at least 99.5% of 20,000 repaired, with misses printed | 20,000 of 20,000 (100.00 %) in each simulator, no miss | `make test` (bira_measure) |
| DMA reads in flight | 16 reads of 64 bytes | 16 | `make test` (job_all, job_all_large) |
| Boot, test, repair and reboot at the top level | a top-level test of the flow | repair_boot_small and repair_boot_large pass, top_gate_flow in both simulators | `make test` |
| OpenOCD over remote_bitbang | IDCODE read, instruction register walked | IDCODE 0x14850001, data registers of 32 bits (IDCODE), 44 (FABRIC) and 1 for each of the other 14 instructions | `make openocd` |
| Mailbox retry protocol, 4 clusters | rumur finds no error | no error, 1,160,382 states, with clusters 2 and 3 making one request each without retry (Mailbox Protocol, section 10.3). The allocator pipeline model with 3 clusters found no error in 394,179 states | `make model` |
| Credit conservation and no interleaving within a VC | proved | proved by k-induction for one router with 2 VCs and for a router-to-router link. Undecided for 8 VCs and the NI link (stopped at 3,000 s outside make), NI link checked to 8 cycles | `make formal`, `make formal-full` |
| Record ownership and quota (2 clusters, 4 records, 8 for the quota) | proved | one owner a record, no refusal inside a quota unless a record was relocated since reset, an answer only for a request sent and every repeat identical, with caches that send at most three copies of a request, proved by k-induction | `make formal` |
| Scheduler, DMA and controller NI properties (2 clusters) | proved | admitted cost within the budget (after a write that lowered the budget, once the sum is back within it), fence of a unit without progress, DMA reads at most 16, log order and the NI's SCAN buffer index proved by k-induction. Answer queues checked to 10 cycles, staging slots to 11 cycles. Answer allowance and room (a take within both, a ready packet within both never held) proved by k-induction | `make formal` |
| JTAG crossing under resets (TAP reset at the launch edge, fabric reset at any TCK edge, and in scan test mode reset pulses between TCK edges) | proved | an access launches whole or not at all, and a request cleared by the fabric reset reads ABORTED, checked to 40 and 32 cycles in both modes | `make formal` |
| Line and branch coverage of rtl/, test plan cover points | 90% each, every cover point hit | 98.8% of lines (1,017 of 1,029), 98.4% of branches (1,649 of 1,676), all 36 cover points hit, over the 150 Verilator runs of `make test`, on the tree before the per-cluster answer entries; not measured on this tree | `make coverage` |
| One-line RTL mutants | 30 faults, each killed or proved equivalent, at most 2 waived | all 39 rows of dv/mutants.tsv killed in the CI run on the tree before the per-cluster answer entries, none waived; not run on this tree | `make mutants` |
| Large build at 360 MHz (2,777 ps) and TCK at 50 MHz, slow corner, before placement | synthesized and timed, failing paths fixed in the RTL | passes on this RTL, 46.4 ps worst (hw_rtr), 1,629,397 cells, hw_sched's worst endpoint 56.8 ps (a job event queue entry). With synthesis seed 1 passed, 41.8 ps worst (hw_sched), 1,598,895 cells, on the RTL before the per-cluster answer entries; not rerun | `make synth`, `SYNTH_SEED=1 make synth` |
| hw_rtr alone, slow corner, before placement | no negative setup slack | 370 ps, 53,375 cells, in a run at 2,780 ps before the clock was set to 2,777 ps; not rerun | `make synth-rtr` |
| Layout of both builds, unit by unit, WC and BC corners, 2,777 ps | every net routed, no router DRC violation, no negative setup or hold slack, each routed netlist proved equal to its RTL | all 18 layouts pass, with inputs changing 20 ps and outputs held 50 ps after the clock: hw_sched of both builds laid out again on this RTL, the other 16 from the run on the RTL before it, whose netlists this change leaves as they were; least setup slack 14.8 ps (hw_pdma, small, WC), least hold slack 18.3 ps (hw_tile, large, BC), reset recovery at least 972.4 ps, removal at least 19.4 ps | `make pnr` |
| Small build's netlist from unknown state | passes one top-level test and leaves reset with every control output known | boot, test, repair and reboot passed on this RTL, 860 checks in 23,065 cycles, every control output known in all 23,062 sampled cycles, 364,970 cells | `make gate` |
| CI script, all stages, 2 cores | within CI's limit of 120 minutes | 50.8 minutes (3,046 s) on 2 cores, every stage passed, all 296 tests passed, on the tree before the per-cluster answer entries; not measured on this tree, which adds 9 tests | CI script (.ci/run) under `taskset -c 0,1` |
| CI script, all stages, 8 cores | half an hour (an aim) | 15.7 minutes (942 s), every stage passed, all 285 tests passed, with nothing else running, on an earlier tree (with the answer room claims); not run on 8 cores on this tree | CI script (.ci/run) |

`make test` runs each test once, in the simulator that its row of
dv/tests.list names, and `make coverage` counts its Verilator runs. The CI
script passed every stage on 2 cores in 50.8 minutes, with all 296 tests
passed, on the tree before the per-cluster answer entries (Verification
Plan, section 6.6). This tree adds 9 tests, and its CI time is not
measured. `make test-full` runs every test in
both simulators and was not run whole on this RTL. The unit documents and
test plans give the other measured figures, such as the router's stream
rates, the SCAN payload and the slot length sweep, and Synthesis and Timing
gives the cells and slack of each unit.

`make pnr` lays out the design unit by unit at the WC and BC corners, from
one configuration and one set of constraints (syn/layout), and proves each
routed netlist equal to its RTL. The small build is about 360,000 cells
whole, past the requirements' limit of 40,000 cells for a whole layout, so
both builds are laid out unit by unit, with hw_rtr and hw_tile (one
cluster's units and glue) whole. The clock is 2,777 ps. Every port's
maximum delays come from the timing budgets between units. A unit's inputs
may change 20 ps after its clock, and its outputs must hold for 50 ps, which
leaves 30 ps for skew between the clock trees of two units. The release of
the fabric reset is timed as recovery and removal (Synthesis and Timing,
sections 6 and 8). One run, `make pnr BUILD=build_final PNR_JOBS=3
NUM_CORES=2`, laid out every unit of both builds in about 8.5 minutes on the
RTL before the scheduler's per-cluster answer entries. Of the units, only
hw_sched's synthesized logic changed since (hw_access gained assertions
alone), and `make pnr` with every other unit in `PNR_SKIP` laid out hw_sched
of both builds again on this RTL, in 621 s. Every net was
routed, with no DRC violation of the router, positive slack at both corners
and every netlist proved equal. The glue of hw_hub and hw_top is not laid out alone (Known Issues,
section 1). The figures are listed below.

| Unit (build) | Cells | Area | DRC | WC setup | WC hold | BC setup | BC hold | Reset recovery | Reset removal | Equal to RTL |
|---|---|---|---|---|---|---|---|---|---|---|
| hw_access (small) | 2,172 | 318 um2 | 0 | 61.5 ps | 35.0 ps | 163.4 ps | 20.9 ps | 1,945.4 ps | 61.6 ps | proved |
| hw_access (large) | 2,132 | 317 um2 | 0 | 62.8 ps | 26.3 ps | 163.1 ps | 19.9 ps | 1,596.4 ps | 25.4 ps | proved |
| hw_sched (small) | 43,491 | 6,324 um2 | 0 | 29.5 ps | 25.3 ps | 147.7 ps | 20.9 ps | 1,839.3 ps | 32.3 ps | proved |
| hw_sched (large) | 109,583 | 15,706 um2 | 0 | 37.2 ps | 25.3 ps | 149.5 ps | 19.1 ps | 1,235.6 ps | 57.6 ps | proved |
| hw_pdma (small) | 25,836 | 5,456 um2 | 0 | 14.8 ps | 27.7 ps | 82.1 ps | 19.7 ps | 1,820.8 ps | 24.3 ps | proved |
| hw_pdma (large) | 53,908 | 9,584 um2 | 0 | 16.0 ps | 24.8 ps | 86.8 ps | 19.9 ps | 972.4 ps | 56.5 ps | proved |
| hw_alloc (small) | 11,398 | 1,717 um2 | 0 | 55.0 ps | 33.9 ps | 154.9 ps | 20.3 ps | 1,735.3 ps | 25.2 ps | proved |
| hw_alloc (large) | 37,721 | 5,619 um2 | 0 | 19.8 ps | 25.3 ps | 142.0 ps | 19.8 ps | 1,101.5 ps | 32.5 ps | proved |
| hw_lrc (small) | 8,164 | 1,224 um2 | 0 | 47.2 ps | 27.6 ps | 97.7 ps | 21.6 ps | 1,921.7 ps | 23.9 ps | proved |
| hw_lrc (large) | 8,120 | 1,223 um2 | 0 | 61.0 ps | 30.9 ps | 105.0 ps | 20.8 ps | 1,480.5 ps | 26.4 ps | proved |
| hw_ni | 21,565 | 3,259 um2 | 0 | 780.5 ps | 20.3 ps | 878.5 ps | 19.4 ps | 1,468.9 ps | 19.4 ps | proved |
| hw_ni (hub) | 19,200 | 2,831 um2 | 0 | 46.4 ps | 28.0 ps | 153.9 ps | 20.1 ps | 1,397.8 ps | 24.7 ps | proved |
| hw_rtr | 57,856 | 8,352 um2 | 0 | 38.3 ps | 24.1 ps | 146.5 ps | 18.7 ps | 1,322.3 ps | 35.1 ps | proved |
| hw_scanhost | 5,045 | 760 um2 | 0 | 1,105.6 ps | 33.5 ps | 1,188.1 ps | 21.9 ps | 1,617.2 ps | 29.1 ps | proved |
| hw_mbist | 5,341 | 804 um2 | 0 | 1,294.0 ps | 28.9 ps | 1,701.2 ps | 20.5 ps | 1,597.8 ps | 30.9 ps | proved |
| hw_bira | 7,294 | 1,024 um2 | 0 | 859.3 ps | 30.8 ps | 916.9 ps | 21.4 ps | 1,554.5 ps | 30.1 ps | proved |
| hw_tile (small) | 93,164 | 13,745 um2 | 0 | 23.5 ps | 26.0 ps | 96.7 ps | 18.6 ps | 1,139.5 ps | 90.2 ps | proved |
| hw_tile (large) | 93,249 | 13,738 um2 | 0 | 40.5 ps | 30.5 ps | 99.1 ps | 18.3 ps | 1,113.2 ps | 49.8 ps | proved |

`make gate` ran the small build's netlist (364,970 cells) from unknown state
through the boot, test, repair and reboot flow and passed, with every control
output known from inside reset to the end, in 23,065 cycles, on the current
RTL (Synthesis and Timing, section 7).

## 4. Running

The test command is `make test`. The other targets are listed below.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, and the register header |
| `make test` | Every test of dv/tests.list once, in the simulator that its row names, with coverage from its Verilator runs. The 16 rows of the slot length sweep are left to `make test-full` (Verification Plan, section 2.3) |
| `make test-team`, `make test-verilator` | Every test of dv/tests.list in one simulator, the slot length sweep left out unless `FULL=--full` |
| `make test-full` | Every test of dv/tests.list in both simulators, the slot length sweep included |
| `make test-verilator-top` | The top-level tests in Verilator alone |
| `make coverage` | Line and branch coverage of rtl/ per unit and the hit count of every cover point, from the data of the Verilator runs of `make test` (Verification Plan, section 6) |
| `make elab` | Synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | Runs the mutants of dv/mutants.tsv against their tests, and proves the survivors of dv/mutants_equiv.tsv equal to the RTL |
| `make formal` | SymbiYosys proofs of the router, its links, the controller NI's SCAN buffers, the scheduler, the DMA and the allocator, every task but the three of `make formal-full`, in parallel (`JOBS` at a time), each ended after `FORMAL_TIMEOUT` (1,200 s) |
| `make formal-full` | The three inductions left out of `make formal` (the router with 8 VCs, the NI link and the scheduler's answer queues), with a limit of 14,400 s |
| `make model` | Murphi models of the mailbox, checked with rumur |
| `make openocd` | OpenOCD reads IDCODE and walks the instruction register over remote_bitbang |
| `make synth` | Synthesis and timing of the large build, whole, with cells and slack per unit |
| `make synth-rtr` | Synthesis and timing of hw_rtr alone |
| `make synth-tile` | Synthesis and timing of hw_lrc and hw_mbist, each alone |
| `make pnr` | Every unit of both builds laid out alone at both corners, each routed netlist proved equal to its RTL, and the reports checked (Synthesis and Timing, section 6). `PNR_SKIP` names units to leave out, and `PNR_JOBS` and `NUM_CORES` set the layouts run at once and the cores of each |
| `make gate` | The small build synthesized whole and its netlist run from unknown state through the boot, test, repair and reboot flow |

`make test ONLY=regex` runs a subset. The tools each step uses, with their
versions and commands, are described in tools/README.rst.

## 5. Folders

The folders of the repository are listed below.

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module a file, with .f file lists (rtl/hw_top.f is the whole design) |
| dv/ | Testbenches, bus-functional models, cluster models, the reference model, tests.list and mutants.tsv |
| doc/ | Interface specification, unit documents, mailbox protocol, scan broadcast specification (not yet built), design review, test plans, known issues |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models |
| syn/ | Timing constraints, and the layout settings and constraints in syn/layout |
| sw/include/ | Register header for software |
| tools/ | Bindings of the team's simulator, synthesis, layout and equivalence tools |
| scripts/ | Test runner, mutation, coverage and layout report scripts |

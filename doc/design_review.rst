=====================================
Haworth-PSN Design Review Findings
=====================================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show, each with its failing case. A second
review of the plan and the requirements added the cases of section 3. The
plan was fixed for every finding. This document keeps each finding with its
severity, its fix, and the test or run that covers it. A finding whose part
is not built yet says so, and its rule stands in the specification. Where a
named test drives only part of the failing case, its row says which part is
not driven.

Every test named below runs in CI (``make test``) once, in the simulator
that its row of dv/tests.list names (Verification Plan, sections 2.3 and
8), and in both simulators in ``make test-full``. The slot length sweep rows
(names ending in ``_s9`` to ``_s12``) run only in ``make test-full``. CI runs the
proofs of ``make formal``, but not ``make formal-full``, ``make model`` or
``make synth-rtr``.

2. First review
===============

The findings of the first review are listed below.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
1    A cluster powered off at boot, or fenced with a     critical  REQ, RSP and the LRC are never fenced. The LRC      ``repair_power_boot``, ``repair_power_request``,
     spare request outstanding, lost its boot records              reloads the repair chain on every rise of pwr_ok,   ``repair_power_shift``, ``lrc_power_request``,
     or its grant, and later ran its SRAMs unrepaired              and a release completes only once the chain is      ``lrc_power_shift``. REQ and RSP passing a fence
     while the allocator counted the records as owned.             loaded.                                             at the NI: ``tile_ni``, ``tile_ni_fence``. A
                                                                                                                       release waits for the chain: ``fence_release``,
                                                                                                                       ``repair_power_shift``, ``repair_mbist_abort``,
                                                                                                                       ``repair_power_request``; a grant at the fence:
                                                                                                                       ``fence_lrc``.
2    One descriptor ring in order with one job per       critical  One ring per cluster, admission oldest ready first  ``job_ring_isolation`` (a ring of many jobs
     cluster left cluster B idle behind A's jobs, and              under the power budget, jobs for a fenced cluster   beside other clusters' jobs), ``job_fenced``
     for ever if A was fenced.                                     end at once.                                        (jobs of a fenced cluster end FENCED).
3    The quota check ignored records already owned and   critical  Settings accepted only after the boot read and      ``alloc_settings_reject``,
     records lost at boot, so a cluster inside its                 only if the sum of max(quota, owned) fits the       ``alloc_pool_reserve``,
     quota was refused or an owned record handed out.              usable records. Pool grants stop on a lost record.  ``alloc_pool_exhausted``,
                                                                                                                       ``alloc_verify_no_spare``, the ownership and
                                                                                                                       quota proofs (``alloc`` tasks ``prove`` and
                                                                                                                       ``induct``, ``make formal``) and the mailbox
                                                                                                                       model (``make model``).
4    Host-injected packets needed an admitted job, so a  major     Host packets are a class of their own with a        ``path_mbist_jtag``, ``path_mbist_apb``, and a
     JTAG MBIST command with no DMA job was never sent.            weight, no power cost and the target's credits.     host scan run with no DMA job
                                                                                                                       (``path_scan_multi`` from APB,
                                                                                                                       ``path_scan_jtag`` from JTAG)
5    A command queued behind a long MBIST run held the   major     Per-unit one-deep command buffers, one command      ``path_long_mbist`` (command held and both
     NI's CTRL queue and tripped the progress timer.               outstanding per unit, heartbeats, per-unit timers.  answered), ``fence_mbist_long`` (not fenced at
                                                                                                                       the minimum timeout), ``tile_mbist_heartbeat``.
6    An APB lock break while JTAG had staged half a      critical  Per-host staging, a commit checked against the      ``top_staging``, ``path_lock_break_staging``
     packet mixed JTAG's header with APB's payload.                owner, and the loser's staging cleared.
7    Sixteen staging slots could not keep 8 clusters     critical  32 staging slots, refill of two ready packets per   ``share_fair`` (shares of 8 clusters over
     backlogged, so the DMA set the shares.                        cluster, an NI SCAN queue of 4 packets.             200,000 cycles), ``share_isolation`` (fence
                                                                                                                       time and rate change of the others),
                                                                                                                       ``pdma_staging_large``.
8    The bypass credit loop counted from the upstream    major     Credit set at the lookahead's grant and used in     ``rtr_measure_4x4`` (one bypassed VC at the
     grant was 5 to 6 cycles, too long for one VC to               the cycle it arrives, a 4-cycle loop.               full link rate, loop of 4 cycles), the credit
     stream.                                                                                                           conservation checker on every router link in
                                                                                                                       every ``rtr_`` test, and the credit proofs
                                                                                                                       (``rtr_single`` and ``rtr_pair`` task
                                                                                                                       ``prove``, ``make formal``).
9    A cluster could be granted more records than its    major     A ceiling of 28 records per cluster.                ``alloc_ceiling_cap``, ``alloc_boot_ceiling``,
     32 LRC entries hold.                                                                                              ``lrc_no_entry`` and the mailbox model
                                                                                                                       (``make model``).
10   Speculative switch allocation put four arbitration  major     Input VC arbitration moved into the buffer-write    Router synthesis and timing
     levels in one 2.78 ns cycle.                                  cycle from registered state.                        (``make synth-rtr``) of the lookahead
                                                                                                                       pipeline, 370 ps of slack.
11   A TAP reset cleared the request while the clock     major     Request cleared only by the handshake or a fabric   ``top_tap_reset``, ``top_fabric_reset``,
     side still saw it, so a write with partly reset               reset, and the TAP side discards the answer to a    ``path_reset_tap``
     fields could be executed.                                     request in flight at its reset.
===  ==================================================  ========  ==================================================  ==============================================

3. Second review
================

The cases of the second review are listed below. Each was checked against the
plan and held for it.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
S1   Two packets of one flow waited on the two VCs of a  critical  Heads of one virtual network in one input, bound    ``rtr_overtake_2x2``, ``rtr_overtake_4x4``,
     virtual network. The later one won the freed VC               for one output, take a VC in arrival order. The NI  ``tile_ni``. The boot count is in the mailbox
     and passed the earlier one, so a boot marker or a             delivers packets of one network in head order. The  model.
     scan slice arrived early.                                     end-of-boot marker carries the record count.
S2   A ready job whose power cost exceeds the budget     critical  Such a job ends at once with an error and an        ``job_budget``, ``job_budget_lower``
     blocked admission of every other cluster for good.            interrupt, checked again when the budget changes.
S3   A fuse record left half programmed, with its valid  critical  The valid marker is stored three times and blown    ``alloc_half_programmed``,
     marker blown, was corrected by SEC-DED into a                 last. A nonblank record without a raw marker        ``alloc_reset_programming``, ``alloc_weak_supply``,
     valid but wrong record.                                       majority is lost at boot.                           ``alloc_boot_classes``
S4   Reads of a collapsing power domain failed before    major     The MBIST holds its completion past the             ``tile_mbist``, ``bira_power``, ``bira_fence``,
     the fall was seen, so an aborted MBIST burned a               synchronizer delay, ends ABORTED if power fell,     ``bira_abort``, ``repair_mbist_abort``
     fuse for good memory.                                         and passes no result. A fence clears the analysis.
S5   A healthy scan host waiting for pattern data from   major     The scan progress timer does not run while every    ``fence_slow_axi``, ``fence_slow_axi_1100``
     the hub was fenced by its progress timer.                     SCAN credit of the cluster is home.
S6   Register reads of a hung cluster restarted its      major     One progress timer per unit, restarted only by      ``fence_hung_polled``
     progress timer, so it was never fenced.                       that unit's own answers, credits and heartbeats.
===  ==================================================  ========  ==================================================  ==============================================

4. Review of jobs, sharing, fencing and the DMA
===============================================

The scheduler's job, sharing and fencing rules and the pattern DMA's
section of the Interface Specification were reviewed before their RTL was
written, by a reviewer who had the requirements, the plan and those
sections only. The findings below were fixed in the specification.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
R1   Refill that kept only two packets per cluster       critical  Four packets landed or in flight per cluster, a     ``share_fair``, ``pdma_staging_large``
     left a weight-4 cluster without a packet in its               read issued at each take, and a deficit kept while
     visit, its deficit was zeroed and shares moved to             a packet is being fetched.
     14% for 20%.
R2   A fenced cluster's idle share overlapped packets    major     The idle slot is placed in take order, starts once  ``share_isolation``
     already taken, so other rates rose by 4 to 9%.                the controller NI holds no SCAN flit and lasts the
                                                                   quantum at the mesh's measured pace.
R3   One cluster's failing patterns filled the job       major     Event intake never waits on AXI. Records wait in a  ``pdma_log_wrap`` drops and counts records at
     event queue behind slow log writes and stalled                buffer of 8 and are dropped and counted when it is  a full log ring. No test holds log writes
     every cluster.                                                full.                                               until the buffer of 8 is full while other
                                                                                                                       clusters stream.
R4   Reads with no slot to land in, a full event queue   major     A data read needs a reserved slot, descriptor data  ``job_slots_full``
     and a descriptor read behind them deadlocked.                 has its own buffer, intake never waits on a read.
R5   An LRC chain reload outlasted the progress timer    major     The LRC has no progress timer and its command does  ``fence_lrc_load``
     and fenced a healthy cluster, then held the drain.            not hold the drain.
R6   A packet taken in the cycle a fence started could   major     Packets taken before the drain are sent whole, and  ``fence_power_vc``, ``tile_ni_fence_midpacket``
     be dropped, so its credit never came home.                    ``job_stop`` never meets an offered packet.
R7   Heartbeats every 512 cycles against a 768-cycle     major     The minimum progress timeout is 1,024 cycles.       ``fence_mbist_long``
     minimum timeout left too little time for network
     delay at load.
R8   A cluster off from reset was never fenced, so its   major     Low power with a ready or admitted job fences the   ``job_off_at_reset``
     jobs ran on a dead cluster and ended as errors.               cluster.
R9   Rewriting a ring while its job ran moved the head   major     Base and size writes are refused while a job of     ``job_regs`` (enabled ring only)
     and the status address.                                       the ring is in progress.
R10  A late log error of a finished job met the next     major     The next job is offered only after the status       ``job_late_log``
     job, already admitted.                                        write is answered.
R11  A host scan run and a job on one cluster ended      minor     A job's set-up waits for host SCAN packets to be    ``job_one``, ``job_axi_err_data``
     each other.                                                   credited, and an error for a set-up that ended an
                                                                   older run does not fail the job.
R12  The deficit of a waiting class grew without         minor     The deficit is capped at the quantum plus 8 flits.  ``share_deficit_cap``
     bound.
R13  A two-beat descriptor read contradicted the words   minor     The descriptor read is one beat of words 0 to 3.    Every ``pdma_`` test
     that the DMA reads.
===  ==================================================  ========  ==================================================  ==============================================

The reviewer also listed outcomes that two designs could read differently:
the order of end statuses, status write errors, a release while a packet is
being sunk, an ``LRC_CMD`` to a fenced cluster, a command in a unit's buffer
at the fence, timeouts lowered below a running count and end events made in
one cycle. Each is now stated in sections 8.5, 10 and 14 of the
specification.

5. Review of the third release
==============================

The fuse commit and in-flight soft repair of the plan were reviewed before
their specification was written, by a reviewer who had the requirements and
the plan only. The findings below were fixed in the plan and the
specification.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
T2   A record failed programming in its marker phase     major     A record is judged by the boot read's own           ``alloc_marker_stuck``,
     and was relocated, yet the next boot read it                  classification of the last record read, so it is    ``alloc_marker_stuck_large``
     (marker majority and single-bit correction) as                relocated only when the next boot would not read
     valid, so the cluster owned two records for one               it as its target.
     repair.
T3   A soft repair started a chain reload and the next   major     An MBIST run starts only while the LRC reports      ``repair_soft_rerun``, ``repair_boot_mbist``
     MBIST run started at once, so the update landed               repair ready (chain loaded, no reload pending, no
     in mid-March and a second spare was requested. At             repair in progress), and its completion waits for
     boot, a run before the first load requested                   the reload that its repair caused.
     records already in the fuse store.
T4   A retry queued right behind its original read the   major     A request waits in the first stage while a request  ``alloc_retry_behind``, ``alloc_dup_close``
     cluster's last sequence number before the original            of its cluster is further along the pipeline.
     wrote it and was granted a second record.
===  ==================================================  ========  ==================================================  ==============================================

6. Review of the router's lookahead pipeline
============================================

The router document's lookahead pipeline and the link section of the
Interface Specification were reviewed before the router's tests were written,
by a reviewer who had the requirements, the plan, the plan's review and the
reference document, and no RTL. The cases worked through them cycle by cycle
were two lookaheads for one output while a buffered flit waits, a lookahead
that loses while its buffer still reads empty, a buffered head against two
streams of body flits, a credit returning in the cycle its VC is selected, a
VC freed and taken again, a cluster powered off while its packet holds a VC,
reset in mid-traffic, and the credit loops of 4 cycles bypassed and 6
buffered. The findings below were fixed in the specification and the RTL.
Findings T1 and T5 of the plan's review are listed with the tests that now
cover them.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
L1   A buffered flit that lost the output arbiter was    major     A buffered request that loses stays in the input's  ``rtr_la_conflict_2x2``,
     offered again only one cycle later, so it                     request register for the next cycle, so a waiting   ``rtr_la_conflict_4x4`` (before the fix a
     requested every other cycle. Two inputs that                  flit requests every cycle.                          3-flit packet's tail waited for 14 grants),
     request every cycle took its output in turn, and                                                                  ``rtr_head_streams_2x2``,
     the rotation never reached it while they                                                                          ``rtr_head_streams_4x4``, ``rtr_fan_in_2x2``,
     streamed.                                                                                                         ``rtr_fan_in_4x4`` (four inputs at one output)
L2   The reset list named neither the inputs' request    minor     The request registers, the valid and select of the  ``rtr_reset_2x2``, ``rtr_reset_4x4``,
     registers nor the valid of the switch stage. Kept             switch stage and the ports kept per downstream VC   ``rtr_random_init_2x2``,
     as data, a flit granted before reset would leave              are reset. Only flit contents are data.             ``rtr_random_init_4x4``
     after it with no lookahead and no credit spent.
T1   A flit whose lookahead lost sat in buffer write     critical  A VC counts as occupied from the cycle its          ``rtr_la_conflict_2x2``,
     while its buffer read empty, and the next flit of             lookahead loses until its buffer is empty.          ``rtr_la_conflict_4x4`` (losers whose next
     the VC bypassed and passed it.                                                                                    flit arrives in the next cycle, checked to
                                                                                                                       leave behind them), the no-interleaving
                                                                                                                       checker on every link of every ``rtr_`` test,
                                                                                                                       and the credit and no-interleaving proofs by
                                                                                                                       induction with the bypass in (``rtr_single``
                                                                                                                       and ``rtr_pair`` task ``prove``,
                                                                                                                       ``make formal``)
T5   Body flits of two inputs beat a buffered head at    minor     Speculative heads meet every other request in one   ``rtr_head_streams_2x2``,
     every grant.                                                  rotation, and are masked only when their network    ``rtr_head_streams_4x4``, and against three
                                                                   has no free VC at the output.                       streams ``rtr_fan_in_2x2``, ``rtr_fan_in_4x4``
===  ==================================================  ========  ==================================================  ==============================================

The other cases held. A VC rejoins its free-VC queue in the cycle of its
last credit and is taken from the next cycle, and a stalled VC sends in the
earliest cycle after its credit returns (``rtr_credit_reuse_2x2``,
``rtr_credit_reuse_4x4``, and the VC selection reference in every ``rtr_``
test). The credit loops allow one bypassed VC to stream at the full link rate
and two buffered VCs to fill the link (``rtr_measure_4x4``). A cluster's NI is
always on and keeps the link rules while the cluster is off, so the router
sees ordinary traffic.

7. Review of the repair-path changes
====================================

The hold of chain loads under MBIST runs, the bounded wait of an MBIST run
command and the report credits of the LRC were reviewed after their
specification was written, by a reviewer who had the requirements, the plan
and the specification only, and no RTL or testbench. The cases were worked
through sections 6 to 8 of the Interface Specification and the LRC, MBIST and
scheduler documents cycle by cycle. The three findings below were faults of
the specification. Each is fixed in it and has a test.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
C1   A ``RELOAD``, or a grant of a request at its retry  minor     The boundary is named in section 8.4 of the         ``lrc_run_edge`` takes a ``RELOAD`` at each
     limit, taken by the LRC at the edge at which                  Interface Specification, in its LRC outcome table   edge from m + 6 to m + 9 of a run without fail
     ``run_o`` falls (m + 8) of a run that found no                and contention outcomes, and in the LRC and MBIST   and checks the update edge, the run's
     fail. ``repair_ready`` is still high in the cycle             documents. The wait of the run's ``COMPL`` begins   ``COMPL`` (from its first cycle with
     that ends at m + 8, so the run's ``COMPL`` leaves             in the cycle that ends at m + 8, so it follows a    ``repair_ready`` high) and the ``RELOAD``'s
     from m + 9, while the load starts after m + 8 and             load pending in that cycle, which for a ``RELOAD``  ``COMPL`` against the LRC document's table.
     the ``RELOAD`` answers 645 cycles later in the                is one taken at m + 6 or earlier. A load requested  Passes in both simulators.
     small build. Section 8.4 of the Interface                     at m + 8 is held by the run but does not hold the
     Specification counts that cycle as part of the run            ``COMPL``, which leaves from m + 9. The RTL is
     and says that the run's ``COMPL`` follows every               unchanged, because waiting from m + 9 instead
     load requested meanwhile, and the LRC's table of              would delay the ``COMPL`` of every run by a cycle
     outcomes says the same for a ``RELOAD``.                      for a load that changes nothing the run tested.
C2   The 64th heartbeat of a wait falls due in a cycle   minor     Section 8.4, the contention outcomes and the MBIST  ``tile_mbist_wait_edge`` raises
     in which ``repair_ready`` rises, or abort or low              document now say that a command sees                ``repair_ready``, and in a second case abort,
     power is seen. Section 8.4 of the Interface                   ``repair_ready``, abort and power in the cycle of   in the cycle of the 64th heartbeat (a run
     Specification says that the run starts in any                 the 64th heartbeat as in any other cycle. With      ending OK, and one ending ABORTED) and one
     cycle with ``repair_ready`` high (ABORTED with                ``repair_ready`` high it runs, under abort or low   cycle later (BUSY in both). Passes in both
     abort or low power) and also that a command still             power it runs and ends ABORTED, and it does not     simulators.
     waiting in the 64th heartbeat's cycle is not                  end BUSY. The RTL already does this and is
     started. Only the MBIST document decides it, by               unchanged. BUSY then means that the cache was not
     ending the wait early only for a cycle before that            ready in any of the 32,768 cycles.
     one, so a reference model written from the
     specification can expect either a run or BUSY.
C3   A spare request is sent while two reports wait for  minor     None to the design. The MBIST document lists the    ``lrc_report_limit`` holds two reports behind
     the credit and the cluster's report entry is full,            expiry at the retry limit that finds no room as a   the credit, sends a third request and lets it
     so the claims reach 3. Its timer then expires at              second wait of the report queue, ended by the       expire at its retry limit. ``repair_ready``
     the retry limit before the allocator answers. The             answer or by a pop, and section 8.7 of the          stays low and rises after a pop in one case
     ``RETRY_LIMIT`` report finds no room and waits,               Interface Specification says that ``repair_ready``  and after the answer's chain load in the
     and the retry-limit exception of ``repair_ready``             stays low until one of them.                        other. Passes in both simulators.
     starts only with that report, so ``repair_ready``
     stays low. The ``COMPL`` of the run that produced
     the result then waits without a bound until the
     answer comes or a host pops the cluster's report.
     The MBIST document says that the only such
     unbounded wait is a result whose report finds no
     room.
===  ==================================================  ========  ==================================================  ==============================================

The other cases held. They were a ``RELOAD`` during a run followed by a fall
of power in that run, a grant and a soft entry written during a run, an MBIST
command arriving while a held load is pending, a report waiting for its
credit while the cluster is fenced or powered off, a fabric reset with a
report or a credit in flight (both ends are reset together, and the LRC holds
the credit after it), a host that never pops, a pop in the cycle of a new
report, pops by JTAG and APB under the lock, a grant or boot record arriving
while the report queue is full, the claims of every report source on the
three queue entries, the bound of 32,768 cycles against the boot read and
first chain load of the large build (a boot read of about 8,600 cycles and a
load of 2,565), and the drain of RSP and of cluster-to-hub CTRL at link rate.
No cluster can be reset alone, because ``pwr_ok_i`` resets nothing in the
block.

8. Review of paced injection
============================

The plan's first fix for the isolation loss under the lookahead router kept
the link at one flit a cycle with two open SCAN packets, chose the oldest VC
first and counted idle slots in link cycles. It was reviewed from the
requirements and the plan, and the plan was rewritten around the slot grid.
The findings of that review are listed below with the tests that cover
them, and section 8.1 gives what those tests measured on the slot grid.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
P1   With two 4-flit VCs reused only when all credits    critical  SCAN packets are launched on a grid of ``S``-cycle  ``share_isolation`` at the reset ``S`` of 13,
     are back and the 6-cycle buffered loop, 9-flit                slots (``SLOT_CTRL``, reset value by measurement),  and ``share_isolation_s9`` to
     packets through a buffered hop ran at 9 in 11                 and an idle slot costs the same ``S`` cycles as a   ``share_isolation_s12`` at ``S`` = 9 to 12,
     cycles, so 9-cycle idle slots were short and a                packet.                                             with the slips of ``SLOT_STATUS`` counted and
     fenced weight-4 cluster sped the others up by                                                                     printed
     about 4%.
P2   The oldest-first VC choice, made one cycle ahead    critical  Dropped. Each input's VC choice stays round robin.  Every ``rtr_`` test, unchanged
     of switch allocation, named a VC with no credit in
     its credit-wait cycles, so a hop ran at 4 flits in
     6 cycles.
P3   Two open packets kept to different clusters left    major     Two open packets may be for one cluster. The NI     ``pace_same_cluster`` (two open packets of one
     a weight-4 cluster's consecutive packets running              sends heads in hand-over order, and the routers'    cluster, delivered in the order of their
     alone, which cost 2.3% on a fence.                            head-age rule and the cluster NI's head order keep  launches)
                                                                   the order.
P4   An idle slot counted in cycles that could carry a   major     Slots lie on a fixed grid. Nothing is launched in   ``pace_fence_open`` raises the fence while a
     SCAN flit also counted the cycles spent finishing             an idle slot, and packets still in the NI or the    packet of the fenced cluster is open, but
     the other open packet, which shortened the round              mesh do not shorten it.                             judges no slot or rate. ``share_isolation``
     by 7 cycles in 180 (4%).                                                                                          and ``share_isolation_mid_turn`` judge both
                                                                                                                       after the fence, but do not check that a
                                                                                                                       packet was open at it.
P5   Two ready packets a cluster were too few for a      major     Four packets landed or in flight for every          ``share_fair`` at weights 1 to 4
     weight-4 turn, which then got 14% of the link                 admitted cluster, a read issued at each take, and
     instead of 20%.                                               the deficit kept while a packet is fetched.
===  ==================================================  ========  ==================================================  ==============================================

The Scheduler, Network Interface and Interface Specification sections that
describe the grid were then reviewed from the documents alone. The cases
worked were a fence and a power fall while both SCAN VCs hold open packets,
weights and ``S`` rewritten while both are open, host SCAN and CTRL packets
between two launches, slips, idle runs that meet a release, the deficit
rules with idle runs and ``SCAN_SETUP`` packets, reset in mid-slot, and the
no-slip condition against the router's credit loops. The NI's stream was
worked cycle by cycle with every flit's credit returning a fixed number of
cycles after its grant (3 on the NI's bypassed first hop, 5 buffered, 6 for
a buffered router hop behind it), for 8 clusters at weights 1 to 4 with one
weight-4 cluster fenced. The findings below are to be fixed in the
specification before the RTL.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
P6   ``S`` = 11 with a 6-cycle loop on the route. Each   critical  The controller NI grants a CTRL flit only in a      ``share_polled`` (a host reads a register of a
     packet waits exactly 4 cycles, the largest wait               cycle in which no SCAN flit can go, so CTRL         running cluster about every 200 cycles, slips
     the grid allows, so the run has no margin. One                traffic never delays a SCAN flit at the injection   counted and the rate change printed),
     2-flit host CTRL packet (both hosts' packets, 4               link, though in the routers it can still lengthen   ``share_polled_s9`` to ``share_polled_s12`` at
     flits, at a 5-cycle loop) delays a tail, the                  a credit wait by its 2 flits (Scheduler, section    ``S`` = 9 to 12, and ``share_isolation``
     launch two slots later slips, and the two VCs                 6.5, with the CTRL wait bound, none at ``S`` = 9).  without the host traffic for comparison
     then stay at 2 packets in 23 cycles, slipping                 The no-slip condition is the two VCs' sustained
     about every other launch. Before the fence a                  rate for the first hop's credit loop (1 packet in
     round takes 231.6 cycles, after it 220, because               9 cycles at 3, 3 in 31 at 5, 2 in 23 at 6, 1 in 12
     the idle run lets the stream catch up: the other              at 7) against ``S`` (section 7.3). The sweep of
     clusters speed up by 5.3%.                                    section 11.4 set the reset ``S`` to 13.
P7   A take within 3 cycles of a slot start into an      major     A packet takes a slot only if its head is in the    ``pace_ready_phase`` (one cluster whose
     empty SCAN queue (after an empty slot, or a                   SCAN lane's output register at the start of the     packets become ready at every phase of the
     cluster that becomes eligible alone). The entry               slot's first cycle. Otherwise the slot is empty     slot, no slip expected) and
     takes that slot, but its head reaches the lane                and the packet takes a later one, so a slip counts  ``pace_lone_cluster``. ``share_fair`` and
     3 cycles after the take at the earliest, so the               only a launch held by the NI (Scheduler, section    ``share_isolation`` print the slip count from
     launch slips although the NI and the DMA kept                 6.3).                                               reset.
     their timing. Scheduler, section 7.2 says a job
     packet is taken a slot or more before its launch.
     The slip count of any run with idle phases is not
     zero, which breaks the rule that sets ``S``.
P8   The older open packet waits for credits at the      minor     The Scheduler, section 7.3 says that the ready is   ``tile_ni_hub`` (credits withheld from the
     first hop while the younger one, which the NI                 low at a launch while the buffer in turn holds a    older packet's VC until the younger packet has
     serves in those cycles, sends its tail. The next              packet, whatever the other buffer holds, as the     left, then a launch)
     launch goes to the older packet's buffer, which               Network Interface does.
     is full, so ``tx_ready`` is low with one buffer
     empty. Scheduler, section 7.3 says it is low only
     while both buffers hold packets.
P9   A cluster is fenced after 2 of the 4 packets of     minor     A class that becomes idle while at the position is  ``share_isolation_mid_turn`` (fence after 2 of
     its turn were chosen. Section 6.2 of the                      left by a move, and its run is placed at the next   the 4 packets of a turn, the slot sequence
     Scheduler places a run at once (6 slots in that               arrival (Scheduler, section 6.2).                   checked against the reference model)
     round), section 6.4 only at the next arrival, so
     the reference model and the RTL can differ.
P10  A job's ``SCAN_SETUP`` starts a turn with a         minor     The Scheduler, section 6.6 states that a            ``share_fair`` at weights 1 to 4, with slots
     deficit of ``9w``. It and ``w - 1`` data packets              ``SCAN_SETUP`` and ``w - 1`` data packets fill      per turn and the payload checked against the
     fill ``w`` slots and leave 8 flits, so the turn               ``w`` slots and leave 8 flits, that only a last     reference model
     holding the set-up has no extra slot. The extra               data packet of 8 flits or fewer adds a slot, and
     slot comes from a last data packet of 8 flits or              that the expected payload is 8 flits for each slot
     fewer. The payload of 8 flits every ``S`` cycles              that carries a 9-flit ``SCAN_DATA`` packet,
     also leaves out the slots of set-up and short                 counted by the reference model.
     packets.
P11  The Scheduler, section 7.3 takes its figure of 1    minor     The figure is stated as measured by ``share_fair``  None, a document change
     to 3 cycles of wait a packet from the known issues            on the earlier design, without the reference.
     list.
===  ==================================================  ========  ==================================================  ==============================================

The other cases held. A fence or power fall while both VCs are open leaves
both packets to be sent whole and sunk by the cluster NI, and the idle run
starts at the next arrival. A weight or ``S`` written while both VCs are
open changes only later quanta, runs and slots. An idle run placed before a
release is completed, and the cluster is served from its next arrival.
Reset clears the grid, the queues and the NI together, and the first cycle
after it starts an empty slot. At 8 clusters of weights 1 to 4 a round is 20
slots, and the other rates move by 2% when slips add 0.41 ``S`` cycles to a
round (4.5 at ``S`` = 11), and by 1.5% at 0.30 ``S`` (3.4 at ``S`` = 11).

8.1 Tests run
-------------

The tests below ran on the slot grid at the reset slot length of 13 in both
simulators, and the sweep rows in the team's simulator (Scheduler, sections
11.4 and 11.5, and the Sharing Test Plan).

=====  ===============================================  ============================================
Row    Test                                             Result
=====  ===============================================  ============================================
P1     ``share_isolation``, and ``share_isolation_s9``  0.26% rate change and no slip at 13. 1.60%,
       to ``share_isolation_s12``                       2.05%, 0.22% and 0.24% at 9 to 12, with
                                                        11,717, 5,464, 2 and 0 slips
P2     Every ``rtr_`` test, unchanged                   Pass
P3     ``pace_same_cluster``                            387 heads sent beside the same cluster's
                                                        open packet, every packet in order
P4     ``pace_fence_open``                              Pass, at a slot of 9, where the NI holds
                                                        two packets open
P5     ``share_fair``                                   Shares within 0.1%, no slip
P6     ``share_polled``                                 0.26% rate change, no slip
P7     ``pace_ready_phase``, ``pace_lone_cluster``,     No slip in 769 launches in each. In
       slips printed from reset                         ``pace_ready_phase`` every phase of the
                                                        slot had a take with the lane idle, every
                                                        launch fell on a slot start, and a packet
                                                        taken 1 to 3 cycles before a slot start
                                                        left it empty and took the next, unslipped
P8     ``tile_ni_hub``                                  Pass, the older packet's credits held
P9     ``share_isolation_mid_turn``, and the windows    Fenced after 2 of the 4 packets of a turn.
       of ``share_isolation``                           Every slot through the fence matched the
                                                        reference model, with the idle run placed
                                                        at the next arrival. Both windows of
                                                        ``share_isolation`` matched
P10    ``share_fair``                                   Every slot of the window matched the
                                                        model, each turn of ``w`` slots, and the
                                                        payload handed over and on the link
                                                        equalled the model's (122,904 flits)
=====  ===============================================  ============================================

The slot comparisons hold only while every measured cluster is backlogged
with 9-flit packets. The two turns named in P10, the one that holds a job's
``SCAN_SETUP`` and one that ends with a data packet of 8 flits or fewer, are
not compared, because the set-up's turn ends before the job's first data
packets are read and the jobs of these tests have no short data packet
(Weighted Sharing and Fencing Test Plan, section 2.3).

9. Review of scan compression
=============================

The plan's scan compression (a decompressor and a compactor in each scan
host, with a bypass mode that keeps today's format) was reviewed before its
specification was written, by a reviewer who had the requirements, the plan
and the specification of the scan host, the end-to-end flow control and the
DMA's job packets. The three findings below were fixed in the plan. The
second and third also hold for group jobs of the scan broadcast and for
clusters held back by their credits, so the scan broadcast takes the same
fixes. The rows keep the numbers C1 to C3 of that review, which are not
those of section 7. Compression and the scan broadcast are not built yet.
The exact count of C1 is specified and built for the bypass mode, and its
tests pass in both simulators.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
C1   L = 8, I = 0 and N = 16 in compressed mode. The     critical  The DMA gives the exact count, 0 or 1, when W is    In bypass mode ``job_answers_8``,
     DMA's bound 1 + floor(7/L) reserves 1 entry a                 at least the packet's C slices, from a running      ``job_answers_9``, ``job_answers_2048`` and
     packet, but three packets each end 4 windows, so              position within the window, and window 0 gives      ``job_answers_3``, each beside another
     12 answers find no reservation. They are counted              none. Shorter windows give the bound                cluster's jobs, with failing patterns and a
     and, with few free entries, dropped, and the job              1 + floor((C - 1)/W) from a table. Compressed mode  job ended early by a data read error. The
     ends ERROR RESULTS depending on the other                     needs W of at least 4. For bypass mode              count of every packet taken is checked against
     clusters' load.                                               (C = 8, W = L) the rule is in sections 10.3 and     the reference model, and no message may find
                                                                   14.3 of the Interface Specification.                its reservation missing
                                                                                                                       (``SCHED_STATUS[15:8]``). Compressed runs at
                                                                                                                       W = 4 and 8 wait for the decompressor.
C2   A group of 16 at bypass L = 4 (or compressed        critical  A group descriptor is malformed when its member     Not written yet. A group at the bound and one
     W = 8) needs 32 (or 64) answer entries a launch               count times the most answers one of its packets     above it (malformed), and the group rate
     out of 32. After its set-up no data packet is ever            can cause exceeds 16. Exact counts keep long-chain  target of the plan's scan broadcast section,
     eligible, no progress timer runs, the job never               groups from being limited to two launches in        come with the scan broadcast.
     ends, and its members' rings and admitted cost                flight. The check belongs to the scan broadcast,
     stay held.                                                    which is not built yet.
C3   Small build, S = 13. A compressed cluster at        major     A class with a packet ready but no credit or        ``share_slow``: a credit-bound cluster at
     weight 4 fills about 2 of its 4 slots a round,                answer room at its turn keeps its turn, and its     weight 4 among seven keeps its 20% of the
     because its credits return at one packet per 33               unfilled slots are idle, so every turn of weight w  slots, its held slots counted.
     cycles. The round shrinks, and its fence restores             takes w slots (Scheduler, section 6).               ``share_slow_fence``: its fence moves the
     the full idle run, so the other clusters' rates                                                                   others' rates less than 2%. The last-member
     fall by 29%. A credit-bound group and its                                                                         fence of a group comes with the scan broadcast.
     last-member fence do the same.
===  ==================================================  ========  ==================================================  ==============================================

10. Review of the scan broadcast plan
=====================================

The scan broadcast of the plan (group jobs, multicast in the routers, rate
and results) was reviewed before its specification was written, by one
reviewer who had the requirements and the plan. The four faults below were
fixed in the plan and carried into the Scan Broadcast document. The
broadcast is not built, so none of the tests named below is written yet.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
B1   Member B of a group of three stops as the group     critical  While the group waits, the scan progress timer of   Not yet written. A member stops with the
     spends its last credit. The other two members wait            a live member that holds all its SCAN credits, or   group's next turn a full round away, no other
     in mid-pattern with no data and no heartbeat, so              only a group credit kept for pairing, does not      member is fenced and all finish with correct
     their progress timers run out near B's own fence              count (Scan Broadcast, section 4.6).                results (Scan Broadcast, section 9.4).
     and healthy members are fenced.
B2   A group of 16 whose cost alone exceeds the budget   critical  A ready group whose cost is above ``POWER_BUDGET``  Not yet written. An over-budget group, and a
     is the oldest ready job and holds every member's              ends ERROR with cause OVER_BUDGET, checked when it  budget lowered while a group waits, after
     ring, so no job is admitted again. A budget                   becomes ready and after every budget write (Scan    which younger jobs are admitted.
     lowered under a waiting group does the same.                  Broadcast, sections 4.1 and 10).
B3   A fenced member placed an idle run of its own       critical  A held member takes no turn of its own. The last    Not yet written. A member fence and a
     beside the group's share, so the round grew and               fence ends the job with its masks, the group keeps  last-member fence, in which the rates of
     the other clusters' rates fell by 14%. A group of             its weight as idle slots until the members are      clusters outside the group move by less than
     one whose member was fenced either shrank the                 released, and a released member returns to its own  2%.
     round or kept idle slots with its job still open.             ring (Scan Broadcast, sections 2.1, 4.3 and 11.3).
B4   A group of all 16 clusters cannot launch in every   critical  The rates are stated with the credit loop, the      Not yet written. The all-cluster rate and the
     slot. A credit message per member and launch                  launch rate and the inbound load, and credits of a  sharing measurement, each printing the rates
     overloads the controller's inbound link, and 4                group come back in pairs. The all-cluster target    and the controller's inbound load.
     credits over a loop of 60 to 80 cycles allow about            is 8 flits every ``2S`` cycles at each member, and
     one launch in 15 to 20 cycles. A group of every               the share target uses 8 unicast clusters beside a
     cluster beside unicast clusters cannot exist.                 group of the other 8 (Scan Broadcast, section 9).
===  ==================================================  ========  ==================================================  ==============================================

11. Review of the scan broadcast specification
==============================================

The Scan Broadcast document was reviewed before any of its RTL was written,
by one reviewer who had the requirements, the plan, the plan's review and
the project's specification, and no RTL, testbench or script. Besides the
Scan Broadcast, the reviewer read sections 5, 7, 10 and 14 of the Interface
Specification, the Scheduler, Pattern DMA, Network Interface and Router
documents, and the earlier sections of this document. The findings below
were fixed in the Scan Broadcast document, and each fix was worked through
the finding's failing case. The broadcast is not built, so none of the
tests named below is written yet.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
G1   A host commits a SCAN packet for cluster 3 just     critical  Readiness waits only for host SCAN packets of a     Not yet written. A host SCAN packet committed
     before the ring engine of cluster 3 goes idle and             held member that were sent and are not yet          for a member while the group gathers, and one
     a gathering group holds it, or the packet still               credited, as for a cluster job's ``SCAN_SETUP``,    held by credits when the hold starts. The
     waits for a credit when the hold starts. By                   because each holds one of the member's 4 credits.   group is admitted and ends, and each host
     section 10 of the Scan Broadcast the packet waits             A host SCAN packet still pending for a held member  packet is sent after its member's release.
     until cluster 3 leaves the hold, and by section               is neither eligible nor held, checked in the cycle
     4.1 the group waits until no host SCAN packet of a            of use, so it is chosen only after the hold ends
     held member is pending. Neither can move. The                 and never delays readiness. In the case above the
     group never becomes ready, every member's ring                packet waits, the credits of cluster 3 come home,
     stays held, and no timer runs before admission.               the group is admitted, and the packet is sent
                                                                   after the member's release (Scan Broadcast,
                                                                   sections 4.1, 4.2 and 10).
G2   An AXI error on the first data read of a group      critical  While the group job is in Ending, the scheduler     Not yet written. A group with an error
     stops the job after its ``SCAN_SETUP``, which has             drives a line ``grp_flush_o[c]`` to each live       response on its first data read, and one with
     index 0 and no ``credit_req``. A stop after any               member's NI, beside ``fence_o``, under which the    an error after an even number of packets. The
     packet of even index does the same. Every member's            NI returns its held group credits at once and       job ends ERROR with cause AXI_DATA, its
     NI keeps that credit until a packet with                      treats every group packet as carrying               members are released and the group ring stops.
     ``credit_req`` arrives, and none will (Scan                   ``credit_req``. The timer rule of section 4.6
     Broadcast, section 5.3). Section 4.6 stops the                applies only while the job is Admitted. In the
     scan timer of every member whose only uncredited              case above the job enters Ending at the stop, each
     packet is such a packet, and ``JOB_TIMEOUT`` is 0             NI returns the credit of the ``SCAN_SETUP`` when
     after reset. The job stays in Ending, and its                 the scan host releases it, the answer arrives, and
     members stay held, until the host fences every                the job ends ERROR (Scan Broadcast, sections 3.4,
     member.                                                       4.4, 4.6 and 5.3).
G3   ``POWER_BUDGET`` is 1,000 and a group of 12         critical  The group's cost is compared with ``POWER_BUDGET``  Not yet written. The case above, and the same
     members costs 100 a member. Three members are                 in every cycle while it is ready, and the group     release in the cycle of admission. The group
     FENCED when it becomes ready, so its cost is 900              ends ERROR OVER_BUDGET in the cycle after a cycle   ends OVER_BUDGET, or is admitted within the
     and it waits behind admitted cluster jobs. The                in which its cost is above it. A held member        budget, and younger jobs are then admitted.
     host releases the three, they become ACTIVE while             released before admission stays held, is ACTIVE
     still held, and the cost recomputed by section 4.1            from the next cycle and adds its cost. A release
     rises to 1,200. The budget check runs only when               never takes effect in the cycle of admission, and
     the group becomes ready and after a budget write,             one that takes effect later returns the member to
     so the group stays the oldest ready job and no                its own ring. In the case above the cost reaches
     younger job is admitted again.                                1,200 one cycle after the releases and the group
                                                                   ends OVER_BUDGET in the next cycle. Released in
                                                                   the cycle of admission, the three stay out and the
                                                                   group is admitted at 900 (Scan Broadcast, sections
                                                                   2.1, 4.1 and 10).
G4   The round robin moves only to a class that is       major     The group class presents the signals of Scheduler,  Not yet written. The member-stop target of
     eligible or idle (Scheduler, section 6.2), and the            section 6.1. It is held while admitted with a       section 9.4 with the slot sequence through the
     group is neither while it waits for a credit or               packet ready but a live member without a credit or  hold compared with the reference model, and
     answer room (Scan Broadcast, section 4.2). It is              too few answer entries, and the round robin moves   the held slots of ``SLOT_IDLE`` and
     then passed at each arrival, and the rule that a              to a held class, which keeps its turn and fills     ``GROUP_SLOTS`` printed.
     credit-bound turn fills its ``w`` slots with idle             each slot that it cannot use with a held slot
     slots applies only to a turn that runs dry after              charged 9 flits (Scheduler, section 6.2). In the
     it starts. With 8 unicast clusters at weights 1 to            case above every turn of the group takes 4 slots
     4 and the group at 4, a member that stops holds               until the fence, and the round stays at 24 slots
     the group without credit at every arrival until               (Scan Broadcast, section 4.2).
     its fence. The round falls from 24 slots to 20,
     and the other clusters run 20% faster for about
     ``PROGRESS_TIMEOUT`` cycles, until the fence.
G5   A turn that runs dry places each idle slot as soon  major     Besides the conditions of Scheduler, section 6.2,   Not yet written. The all-cluster rate at
     as the SCAN queue of two entries has room                     a held slot of the group is placed only when the    ``GROUP_WEIGHT`` of 1, 4 and 8, printing
     (Scheduler, section 7.1), up to ``2S - 1`` cycles             next slot starts 4 or fewer cycles later, so a      launches and held slots.
     before the slot starts, so a credit that returns              credit chosen 4 cycles before a slot fills it, as
     meanwhile cannot use the slots already placed.                section 9.1 counts. With the Scheduler's rule
     Section 9.2 assumes a launch 4 cycles after the               alone each held slot after the first of a run is
     credit's choice. For a group of 16 alone at ``S =             placed ``S - 1`` cycles ahead, and a group of 16
     13``, with the 85-cycle loop of section 9.1 worked            alone at ``S = 13`` with the 85-cycle loop
     cycle by cycle, turns of weight 1 to 4 give one               launches 4 packets in 9 slots (29.2 cycles a
     launch in 26.0 cycles. At ``GROUP_WEIGHT`` of 5 to            launch). With the added condition it launches 4 in
     15 turns run dry and give one launch in 28.7 to               8 (26.0) at every weight. Section 9.4 names the
     32.5 cycles, against 26 for the target. The target            large build and runs the target at
     of section 9.4 does not state the weight.                     ``GROUP_WEIGHT`` 1, 4 and 8 (Scan Broadcast,
                                                                   sections 4.2, 9.2 and 9.4).
G6   In the sharing target 8 cluster jobs and the group  major     While a group job is admitted, level 1 of the       Not yet written. The sharing target of section
     are admitted together, so the staging buffer keeps            refill serves each list below its class's weight,   9.4, printing for each class the turns that
     9 lists. Section 3.2 refills the group's list to 4            capped at 4, which the scheduler gives on           ended for want of a ready packet and the
     packets landed or being fetched, as a cluster's,              ``refill_level``. The sharing target then needs 24  lowest list level at a turn's start.
     but 9 lists of 4 need 36 of the 32 slots. At least            of the 32 slots at level 1, and level 2 replaces
     one list is therefore below 4 in every cycle, and             every take at once. Each class of weight ``w``
     the rule of Interface Specification, section 14.3             starts its turn with ``w`` packets landed, because
     that each admitted list holds 4 once the buffer               a refill lands about 110 cycles after its take and
     has filled cannot hold. A weight-4 class that                 the round is 312 cycles at ``S = 13``. The rule
     starts its turn with 3 packets landed has its                 holds while the levels add up to 32 or fewer and a
     fourth read issued at its first take. That read               round is longer than 110 cycles (Scan Broadcast,
     lands about 110 cycles later, after the turn's                sections 3.2 and 8).
     fourth slot at 39 cycles, so the turn is passed
     one slot short.
G7   A group whose members are all fenced before         minor     The group end event gives FENCED or ERROR           Not yet written. A group whose members are all
     admission ends FENCED, and one above the budget               OVER_BUDGET for a job that ends before admission,   fenced while it gathers, and an over-budget
     ends OVER_BUDGET (Scan Broadcast, section 4.1).               and the status table of section 3.3 takes them      group, with words 4, 5 and 7 checked against
     Section 2.5 queues member fenced events only at               from it, as the DMA does for a cluster job. Such a  the reference model.
     admission and during a job, and the status table              job's members are not judged. Word 5 and word 7
     of section 3.3 records only AXI and SCAN_ERROR                bits [31:16] are zero, and word 7 bits [15:0] hold
     errors. Every member then has 0 results, falls in             the member mask for FENCED and zero for
     the error mask of word 7, and the job ends ERROR              OVER_BUDGET (Scan Broadcast, sections 2.5 and
     with cause RESULTS in both cases.                             3.3).
G8   A member fenced at the 10th packet is released      minor     The DMA keeps each member's group results, failing  Not yet written. A member fenced, released and
     while the group runs and returns to its own ring              results and fenced flag in the group's own state    running its own job to its end before the
     (Scan Broadcast, section 10), which fetches and               from admission until the status write, and counts   group ends. The group's masks and the cluster
     runs a cluster job before the group ends. Section             an answer there only when its ``group`` bit is      job's words 4 and 5 are both checked.
     3.3 keeps the member's group counts in its held               set. A release of a fenced member takes effect
     ring engine, which then counts for its own job,               only after the DMA has taken its member fenced
     and no section says where the member's fenced                 event, so the member's end entry is free before it
     event is kept until the group's masks are written.            can run a job of its own. In the case above the
                                                                   cluster job is counted in the ring engine and the
                                                                   group's masks keep the member as fenced (Scan
                                                                   Broadcast, sections 2.1, 2.5 and 3.3).
G9   Section 11.5 of the plan also sets a target for a   minor     Section 9.4 lists the over-budget target, with the  Not yet written. The over-budget group and the
     group over the budget, also with the budget                   budget lowered while the group waits, and the four  four corner cases as top-level or router
     lowered while it waits, and four corner cases: one            corner cases in a table with the outcome that each  tests.
     branch held on credits while another advances, two            must show, taken from sections 6.3, 6.5, 10 and
     group packets open on both SCAN VCs, a member                 11.2.
     powered off while group body flits hold its branch
     VC, and an older unicast head meeting a multicast
     head at one fork. Section 9.4 lists none of them,
     so a test plan written from the specification
     alone leaves them out.
G10  Software appends a group descriptor by writing      minor     The rows of section 10 name only ``GROUP_BASE``     Not yet written. A register test that writes
     ``GROUP_TAIL``, or disables the group ring, while             and ``GROUP_SIZE`` as refused while a group job is  each ``GROUP_*`` register while a group job
     a group job runs. Section 7.1 accepts both, as for            in progress, and give ``GROUP_TAIL`` and            runs and while the group is Holding, from both
     a cluster ring, but the contention table of                   ``GROUP_CTRL`` the rules of section 7.1, under      hosts.
     section 10 refuses every ``GROUP_*`` ring write               which a disable stops further fetches and the job
     while a group job is in progress, which lasts                 runs to its end.
     until Holding ends. A reference model written from
     one section expects an error that the other
     forbids.
G11  Every hop of a multicast head carries               minor     Section 1 names the link rule of Interface          Not yet written. Every router assertion and
     ``PORT_MULTI`` in its lookahead and a branch set              Specification, section 5.3 among the rules that     the link checker enabled on multicast traffic
     in ``la_port`` (Scan Broadcast, sections 2.4 and              change. Section 6.7 states that                     in the mesh testbench.
     6.1). Interface Specification, section 5.3                    ``InLookaheadRoute_A`` and every check of
     requires a head's lookahead port to be its XY                 ``la_port`` or the lookahead port against the XY
     route and its ``la_port`` to hold the same value,             route leave out ``PORT_MULTI``, adds
     and the router's ``InLookaheadRoute_A`` checks the            ``McBranchSetRoute_A`` to check the branch set
     XY route of ``dst``, which for ``(0, 0, EP_NONE)``            against section 6.1, and has the link checker
     is WEST, SOUTH or LOCAL. Every multicast head                 follow ``PORT_MULTI`` and the branch mask.
     therefore fires that assertion, yet section 1 does
     not name section 5.3 among the parts that change
     and section 6.7 adds assertions without exempting
     the existing ones.
===  ==================================================  ========  ==================================================  ==============================================

The rates of G5 were counted slot by slot with a small model of the turn
rules of section 4.2 of the Scan Broadcast, the SCAN queue and streamer of
the Scheduler, section 7, and the loop of section 9.1. After the fix they
were counted again with the held slot of Scheduler, section 6.2, alone and
with the group's added condition, for ``S`` of 11 to 15, weights of 1, 2,
4, 8 and 15, and loops of 85, 99 and 61 cycles. With the condition the model
gives the table of section 9.2 of the Scan Broadcast at every weight. No
part of the design was simulated. The case of G4 and the slot shortage of
G6 follow from the rules as written and were not counted in a model.

The other cases held. The answer bound table of section 2.3, the status
write strobe 0xF0FF, the sums of the credit loop table (85 and 61 cycles, 99
and 67 with every return hop buffered), the launch rates of section 9.2 for
a group whose turns do not run dry, and the inbound loads of section 9.3
were recomputed and agree. The group registers took free addresses of the
scheduler's and the DMA's windows. The held slot count ``SLOT_IDLE`` of the
Scheduler, section 6.4, takes 0x124, so the scheduler's group registers
moved to 0x128 to 0x134. Bit 13 of ``CL_STATUS`` is unused, the multicast
head fits ``head_t``, and ``PORT_MULTI`` (7) is a value that ``port_e`` does
not use. The branch sets of the three-member worked case form the XY tree,
before and after the fence. With an even ``GROUP_WEIGHT`` every full turn
ends on a packet with ``credit_req``. A fence cause, a budget write and a
cluster job's readiness in the cycle of a group choice or admission have one
outcome each in sections 4 and 10, and the fabric reset, a power fall while
group body flits hold a branch VC and a group of one member follow the
existing rules of the Network Interface and Router documents.

12. Review of the weighted refill and the answer room claims
============================================================

The weighted refill of the DMA's staging slots and the claims on the job
event queue's answer room were reviewed after their specification was
written, by a reviewer who had the requirements and the specification
documents only, and no RTL or testbench. The cases were worked through
sections 10.3, 10.4, 14.3 and 14.8 of the Interface Specification, the
Scheduler, section 6.7 and the Pattern DMA document, section 5.3. They were
a claim meeting a fence, a job end and a weight write, a cluster admitted
while the staging buffer is full, the take of a job's last packet, a power
fall, a full claim queue and a fabric reset in mid-job. The budgets of the
staging slots, the claim queue and the answer entries were recomputed. W1
and W2 were fixed in the RTL after the review. W3 to W5 were faults of the
documents, which are fixed. No test or simulation was run for this review.
The claims have since been removed from the design, and the last two
columns of W1 to W4 say how each finding stands without them.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
W1   Large build, 16 clusters admitted at weight 1 on    critical  The claims have since been removed. A packet short  ``share_room_sixteen`` and
     chains of 1 cell, so every data packet reserves 8             of answer room is held until the free entries       ``share_room_sixteen_staged`` (every cluster
     entries and the 32 staging slots give each list               cover its count, and no entry is kept for a         launches in each span), and proof task
     about 2. Room is short. Clusters 0 to 3 each send             cluster, so the free entries always go to a packet  ``room`` (a ready packet within its allowance
     their one landed packet from a grant and claim                that the DMA offers (Interface Specification,       and the free entries is never held).
     again at once, ahead of the other clusters' claims            section 10.3).
     of that round. The slots freed by those takes go
     by round robin to clusters 4 to 7. The four new
     claims are granted as the credits come home, so
     the grants reach 32 and equal the free entries.
     Clusters 0 to 3 have no packet landed or being
     fetched and cannot use them. Clusters 4 to 15 hold
     all 32 slots with landed packets, each short of
     room, and their claims wait behind a head that
     needs 8 entries beyond the grants. No packet is
     taken, so no slot is freed and no read is issued.
     Every SCAN credit is home, so no scan timer runs,
     and ``JOB_TIMEOUT`` is 0 after reset. Every job
     stops until a host fences a cluster.
W2   Cluster 1 runs chains of 1 cell, whose packets      major     The claims have since been removed. A packet of     Proof task ``room`` (a take is within its
     reserve 8 entries each, beside cluster 3 on chains            count 0 needs neither allowance nor room and        allowance and the free entries) and
     of 8 cells. Room is short, and cluster 3's                    reserves nothing, and no entry is kept beyond a     ``ClusterTakeRoom_A`` and ``SchedTakeFits_A``
     ``SCAN_SETUP`` is sent from its one grant. In the             packet's own reservation.                           in every test.
     cycle of that choice the DMA still offers the
     set-up, so the claim made at once has a count of
     1, while the next packet is data packet 0, whose
     count is 0. Cluster 3 now holds a claim not yet
     granted. Interface Specification, section 10.3
     lets it send packet 0 only from granted entries,
     but section 14.3 sends a packet of count 0 without
     waiting. By the Scheduler, section 6.7 ``grant_q``
     covers 0, so the packet is sent and uses a grant
     that the cluster does not hold. If the claim is
     granted first, the take subtracts the packet's
     count of 0 and leaves the entry kept with no claim
     behind it. On chains of 16 cells every other
     packet has count 0, so the case recurs through the
     job.
W3   Cluster 2 runs chains of 1 cell at weight 1 while   major     The claims have since been removed, so no entry     Proof task ``room`` (the allowance follows its
     room is short, and its last data packet is sent               can be kept for a cluster without a job. The        rule, cleared included) and the
     from its grant. The count of 8 is above the room              allowance is cleared in every cycle in which the    ``share_room_fence`` rows.
     beyond the standing claims, so Interface                      cluster is not ACTIVE or its job not Admitted, and
     Specification, section 10.3 makes a new claim at              a row of Interface Specification, section 11 gives
     once, in the cycle in which the take ends the                 the slot placed in that cycle.
     Admitted state and the cluster gives up its
     claims. Neither document said which comes first.
     If the claim survives, it is granted later and its
     8 entries are kept for a cluster with no job. They
     come back only when a later job of cluster 2
     leaves the Admitted state, and never if its ring
     holds no further job. A held slot decided in the
     cycle before a fence starts pushes its claim in
     the cycle of the give-up in the same way. Four
     such ends keep all 32 entries, and every job
     packet with a count above 0 then waits for good.
W4   Small build, a claim queue of 16 entries. Clusters  minor     The claim queue has been removed with the claims.   None needed.
     1 to 3 at weight 4 on chains of 1 cell hold 4
     queued claims each, and the job of cluster 0, with
     4 queued claims, is stopped by a data read error.
     Its claims stay in the queue as given up, and the
     queue is full. The next job of cluster 0 is
     admitted and its ``SCAN_SETUP`` is short of room.
     Interface Specification, section 10.3 makes a
     claim at its next held slot, because the cluster
     has none. The Scheduler, section 6.7 makes none
     while the queue is full and counts the given-up
     claims against the free entries, where section
     10.3 counted only waiting claims. A reference
     model written from the specification sends the
     set-up earlier than the Scheduler document does.
W5   Interface Specification, section 14.3 gave the      minor     Document fixed. Section 14.3 gives the need as      None judges the split. ``pdma_staging``
     second refill level to the cluster whose "target              ``target + 16 - list`` with ties to the lower       reaches the second level in the small build
     plus the room left below 16 less its list" is                 index, and leaves free which cluster a single read  and checks only that the next packet is ready.
     largest. Read as ``target + (16 - list) - list``,             at that level goes to, so a test judges the levels
     the small build at weights 1 to 4 settles at about            at which the lists settle.
     5, 7, 9 and 11 slots. Read as the Pattern DMA
     document computes it, ``target + 16 - list``, it
     settles at about 4, 5, 9 and 13. The section gave
     no tie rule, so a model of the AXI read order
     written from it cannot match the design.
===  ==================================================  ========  ==================================================  ==============================================

The other cases held. With 8 clusters at weights 1 to 4 the targets add up
to 80 slots, but the first level alone fills the 32 slots with 4 a cluster,
so the second level gets no slot and the refill in the sharing target is
that of finding R1. In the small build at weights 1 to 4 the targets add up
to 40, and the lists settle at about 4, 5.3, 9.3 and 13.3 slots, as the
Pattern DMA document gives. A cluster admitted while all 32 slots are in use
is below 4 and takes the next freed slots at the first level. The take of a
job's last packet leaves no read to request. A cluster has at most 4 live
claims, so a queue of 4 entries a cluster holds all of them and only
given-up entries can fill it. The grants never exceed the free entries and
at most 64 queued claims count 8 each, so in the large build the free
entries less the standing claims lie between -512 and 32, which the 10-bit
subtraction of the Scheduler, section 6.7 holds. A weight lowered from 4 to
1 leaves the claims already made, because the limit gates only new ones. A
power fall gives up the cluster's claims as it leaves ACTIVE, and a fabric
reset clears the claims with the rest of the scheduler. With at most 8
admitted clusters the lists together fall short of 4 a cluster by no more
than the two slots being streamed, so at most two grants of 8 entries can
wait for a packet and the head claim still finds 16 entries. W1 therefore needs more than 8 admitted
clusters.

13. Review of the answer allowance
==================================

The answer allowance, which replaced the claims on the job event queue's
answer room, was reviewed after its specification was written, by a
reviewer who had the requirements and the Interface Specification, the
Scheduler, Pattern DMA and Network Interface documents only, and no RTL or
testbench. The cases were worked through sections 7, 10.2 to 10.5, 14.3 and
14.8 of the Interface Specification. They were a fence and a power fall in
mid-turn, a job end and a new job on the same cluster, weight and
``SLOT_CTRL`` writes under traffic, credits that bind until the allowance
saturates, answers slower than the allowance assumes with mixed counts and
16 clusters, host SCAN packets beside a job, a set-up and a job's last
packet, and a fabric reset in mid-job. The quarter-entry arithmetic at
``S`` of 9 to 15 and counts of 0 to 8, the allowance's range and width and
the average of the reserved entries were recomputed, and found sound. A3,
A4, A6 and A7 were fixed after the review, and A2 needs no fix. A1 and A5 are
not fixed.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
A1   Large build, weights 1 to 4 twice, S = 13, every    critical  None. The allowance bounds the rate at which a      None. No test runs a slow cluster on short
     job on chains of 1 cell (count 8). Cluster 3's                cluster reserves entries, not the entries it        chains.
     chains are ready in 4% of the cycles, so 8 shifts             holds. The reviewer proposed that job packets
     take 200 cycles and a SCAN_RESULT arrives every 25            reserve no answer entries and that the job event
     cycles, which keeps its scan timer from expiring,             queue serve answers before end events, which
     and JOB_TIMEOUT is 0. Its allowance admits a                  changes the queue and the DMA interface and is not
     packet every 160 cycles, so its uncredited packets            done. Listed in Known Issues, section 4.
     reach the 4 credits and keep 25 to 32 entries.
     With at most 7 entries free no other cluster's
     packet fits, and the other clusters lose 13% to
     73% of their packets for the whole job. A stopped
     cluster does the same until its fence.
A2   A ring restarts after a job that ended ERROR with   major     None needed. The scan host raises a packet's        None.
     its scan run open. The scan host ends the old run             release only in the cycle after the NI has taken
     and offers its COMPL in the cycle in which it                 the packet's last message, and a set-up's COMPL
     releases the new job's SCAN_SETUP, and the NI can             is such a message, so the NI counts the credit
     send the CREDIT first (Interface Specification,               after the COMPL has entered its outbound queue
     section 7 orders only SCAN_RESULT messages before             and CTRL order from one source is kept (Interface
     a release). The set-up's entry is released, the               Specification, section 7).
     COMPL is charged to a later packet with an entry
     reserved, and that packet's SCAN_RESULT finds no
     reservation. The DMA counts no result and the job
     ends ERROR with cause RESULTS.
A3   A cluster held for a SCAN credit or behind a host   minor     Fixed in the RTL and the Interface Specification,   ``share_room_fence`` rows (no rate moves
     SCAN packet placed held slots that each added S,              section 10.3. A held slot adds S only while its     across the fence), proof task ``room`` (the
     so its allowance reached 128. When the wait ended             packet is beyond its allowance, and packets missed  allowance follows the rule).
     it reserved up to 4 packets of 8 entries in one               for a credit or for room are not made up.
     turn. After a fence the other clusters, held for
     room while the stopped cluster drained, made up
     their missed packets in a burst.
A4   SLOT_CTRL written in the cycle of a choice. If S    minor     Document fixed. Interface Specification, section    Proof task ``room``, whose model of the
     were taken at the take, a cycle later, a count-3              10.3 takes S in the cycle of the choice or of the   allowance takes S in the choice cycle.
     packet within its allowance at S = 12 would leave             held slot, as the RTL does.
     an allowance of -3 at S = 9.
A5   S = 10. A cluster held for a credit becomes         minor     None. Not caused by the allowance. Listed in Known  None. The isolation tests run at S = 13.
     eligible 3 cycles before a slot, after the last               Issues, section 4.
     cycle in which its held slot could be placed, and
     is chosen too late for the slot. The slot carries
     neither, so the held turn takes one slot more than
     its weight and the round's length changes across a
     fence. The same happens at S = 11 in one cycle.
A6   A verifier cannot predict which slots are held for  minor     Document fixed. Interface Specification, section    Allowance check of the ``share_room`` rows
     answer room, because the Interface Specification              10.3 leaves the slots held for room free, like      (Weighted Sharing and Fencing Test Plan,
     does not give the depth of the chosen-packet                  those held for a credit, and gives those held by    section 2.4).
     queue, the cycle from which an entry freed by the             the allowance by rule.
     DMA counts, or when a credit takes effect.
A7   Four statements of sections 10.3 and 10.4 were no   minor     Document fixed in sections 10.3 and 10.4.           None needed.
     longer exact: the entries are held until the later
     of the credit and the last answer, the bound of a
     quarter entry a cycle holds for every cluster, a
     held turn could start a job with an allowance
     above 0, and the link carries 8 payload flits a
     slot only where no credit or allowance holds the
     classes.
===  ==================================================  ========  ==================================================  ==============================================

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
is not built yet says so, and its rule stands in the specification.

2. First review
===============

The findings of the first review are listed below.

===  ==================================================  ========  ==================================================  ==============================================
#    Failing case                                        Severity  Fix                                                 Test or run
===  ==================================================  ========  ==================================================  ==============================================
1    A cluster powered off at boot, or fenced with a     critical  REQ, RSP and the LRC are never fenced. The LRC      ``repair_power_boot``, ``repair_power_request``,
     spare request outstanding, lost its boot records              reloads the repair chain on every rise of pwr_ok,   ``repair_power_shift``, ``lrc_power_request``,
     or its grant, and later ran its SRAMs unrepaired              and a release completes only once the chain is      ``lrc_power_shift``. REQ and RSP passing a fence
     while the allocator counted the records as owned.             loaded.                                             at the NI: ``tile_ni``. The fence release waits
                                                                                                                       for scheduler fencing, which is not built.
2    One descriptor ring in order with one job per       critical  One ring per cluster, admission oldest ready first  Not covered yet: the pattern DMA and job
     cluster left cluster B idle behind A's jobs, and              under the power budget, jobs for a fenced cluster   admission are not built.
     for ever if A was fenced.                                     end at once.
3    The quota check ignored records already owned and   critical  Settings accepted only after the boot read and      ``alloc_settings_reject``, ``alloc_pool_reserve``,
     records lost at boot, so a cluster inside its                 only if the sum of max(quota, owned) fits the       ``alloc_pool_exhausted``, ``alloc_verify_no_spare``,
     quota was refused or an owned record handed out.              usable records. Pool grants stop on a lost record.  the ownership proof (``make formal``) and the
                                                                                                                       mailbox model (``make model``).
4    Host-injected packets needed an admitted job, so a  major     Host packets are a class of their own with a        ``path_mbist_jtag``, ``path_mbist_apb``
     JTAG MBIST command with no DMA job was never sent.            weight, no power cost and the target's credits.
5    A command queued behind a long MBIST run held the   major     Per-unit one-deep command buffers, one command      ``path_long_mbist`` (command held and both
     NI's CTRL queue and tripped the progress timer.               outstanding per unit, heartbeats, per-unit timers.  answered). The timer part waits for fencing.
6    An APB lock break while JTAG had staged half a      critical  Per-host staging, a commit checked against the      ``top_staging``, ``path_lock_break_staging``
     packet mixed JTAG's header with APB's payload.                owner, and the loser's staging cleared.
7    Sixteen staging slots could not keep 8 clusters     critical  32 staging slots, refill of two ready packets per   Not covered yet: the fairness measurement
     backlogged, so the DMA set the shares.                        cluster, an NI SCAN queue of 4 packets.             needs the pattern DMA and weighted sharing.
8    The bypass credit loop counted from the upstream    major     Credit set at the lookahead's grant and used in     Credit conservation proof (``make formal``)
     grant was 5 to 6 cycles, too long for one VC to               the cycle it arrives, a 4-cycle loop.               and ``rtr_measure_4x4`` for the buffered path.
     stream.                                                                                                           Bypass is not built yet.
9    A cluster could be granted more records than its    major     A ceiling of 28 records per cluster.                ``alloc_ceiling_cap``, ``alloc_boot_ceiling``,
     32 LRC entries hold.                                                                                              ``lrc_no_entry`` and the mailbox model
                                                                                                                       (``make model``).
10   Speculative switch allocation put four arbitration  major     Input VC arbitration moved into the buffer-write    Router synthesis and timing (``make synth-
     levels in one 2.78 ns cycle.                                  cycle from registered state.                        rtr``) of the plain pipeline, which has the
                                                                                                                       same split.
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
S2   A ready job whose power cost exceeds the budget     critical  Such a job ends at once with an error and an        Not covered yet: job admission is not built.
     blocked admission of every other cluster for good.            interrupt, checked again when the budget changes.
S3   A fuse record left half programmed, with its valid  critical  The valid marker is stored three times and blown    ``alloc_half_programmed``,
     marker blown, was corrected by SEC-DED into a                 last. A nonblank record without a raw marker        ``alloc_reset_programming``, ``alloc_weak_supply``,
     valid but wrong record.                                       majority is lost at boot.                           ``alloc_boot_classes``
S4   Reads of a collapsing power domain failed before    major     The MBIST holds its completion past the             ``tile_mbist``, ``bira_power``, ``bira_fence``,
     the fall was seen, so an aborted MBIST burned a               synchronizer delay, ends ABORTED if power fell,     ``bira_abort``, ``repair_mbist_abort``
     fuse for good memory.                                         and passes no result. A fence clears the analysis.
S5   A healthy scan host waiting for pattern data from   major     The scan progress timer does not run while every    Not covered yet: fencing is not built.
     the hub was fenced by its progress timer.                     SCAN credit of the cluster is home.
S6   Register reads of a hung cluster restarted its      major     One progress timer per unit, restarted only by      Not covered yet: fencing is not built.
     progress timer, so it was never fenced.                       that unit's own answers, credits and heartbeats.
===  ==================================================  ========  ==================================================  ==============================================
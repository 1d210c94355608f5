==========================
Allocator unit testbench
==========================

1. Design
=========

The spare allocator (hw_alloc) is tested alone by the module-based testbench
``tb_alloc`` in ``dv/alloc``. It drives REQ packets on the unit's request
stream, takes RSP packets with random back-pressure, makes register accesses
on the hub register bus and connects the fuse port to a fuse macro model.
Expected values come from the allocator part of the reference model
(``hw_ref_alloc`` in ``hw_ref_pkg``), which was written from the Interface
Specification (sections 3.4, 9, 12 and 13) and the Mailbox Protocol document
without reading the RTL.

Every test runs on a fixed seed, carries a cycle watchdog and prints one line,
``PASS <test>`` or ``FAIL <test>: <reason>``. The first failed check ends the
run. A test is named ``alloc_<case>`` for the small build and
``alloc_<case>_large`` for the large one. Each test also prints its answer
latency and a summary of the model's decisions.

2. Testbench
============

2.1 Stimulus and monitors
-------------------------

The request driver takes a queue of flits, each with a number of idle cycles
before it, and holds a flit until ``req_ready_o``. Up to sixteen emulated
caches, one per cluster, send requests as an LRC does. Each keeps a sequence
number and one outstanding request, accepts only the answer with its tag and
sends copies of its request at random or after a timeout. The same stream
also carries stale tags, late copies of answered requests and malformed
packets. The RSP monitor raises ``rsp_ready_i`` with a set probability and
checks that a flit offered is held unchanged until taken.

The model is updated when the tail of a REQ packet is taken, so it sees the
requests in the order the unit took them. A settings commit is written only
while no packet is offered, so every request falls clearly before or after
it. Register accesses and the longer steps (boot, settle, reset, commit) each
run in one process of their own and are called through a handshake, which
keeps the Verilator build of each parameter set to about 80 seconds.

2.2 Fuse macro model
--------------------

``hw_fuse_model`` in ``dv/models`` implements the strobe port of Interface
Specification section 3.4. It has no handshake. It follows each access
through its setup cycle, its strobe or pulse and its hold cycle, counts the
strobe cycles and the cycles the strobe was low before it, and logs the
access when its hold cycle ends. Read data is driven from the hold cycle of
a read until the next strobe rises, and random data at every other time. The
model has no reset, so a reboot inside one simulation reads what was blown
before.

Every access is checked against the macro's times, which are the package
constants of the specification's table. A strobe that rises without a setup
cycle, fields that change before the hold cycle has ended, a strobe in reset
and a record past the last are protocol errors. A read strobe or a pulse
outside its minimum and maximum, and a strobe that rises less than the
recovery time after a pulse, are timing violations. Each calls ``$error``
unless the test has allowed them, in which case they are only counted. A
pulse below the minimum, or any access after a short recovery, leaves its
bit weak: the bit reads unblown until a later pulse of good timing blows it,
and a read after a short recovery or with a short strobe returns random
data. A pulse cut by a reset blows its bit if it had run for the minimum
pulse time, and otherwise leaves it weak. The model's parameters and
controls are listed below.

====================================  ==================================================
Parameter or task                     Effect
====================================  ==================================================
``Records``                           Records of 32 bits
``CutPulseBlows``, ``set_cut_blows``  A pulse cut short by a host reset blows its bit
``set_allow_short``                   Timing violations are counted, not errors
``preload``, ``blank``                Raw record contents, or a new blank die
``add_stuck0``                        A bit that never blows (stuck unblown)
``add_stuck1``                        A bit that always reads one (stuck blown)
``add_weak``                          A bit that blows only at its second good pulse
``supply_loss``, ``supply_release``   From pulse number n on, no pulse blows anything
``contents``, ``weak_bits``           Value a read returns, bits left weak
``pulse_count``, ``short_pulses``     Pulses so far, pulses below the minimum
``ops``, ``cut_op``                   Completed accesses with their strobe and low
                                      times, and the pulse cut by the last reset
====================================  ==================================================

2.3 Reference model
-------------------

``hw_ref_alloc`` holds the record states, the shadow, the per-cluster table
(last tag, stored answer, owned records, quota, cap and staged setting), the
status bits and the counters. It contains its own SEC-DED encoder and decoder
of Interface Specification section 12.1, classifies the boot read by the table
of section 12.2 and builds the boot distribution. A new request is decided by
the grant rule of Mailbox Protocol section 4.1 in its order, with the cap of
the cluster in row 3, and takes the lowest free record. A commit is checked
by the rule of Interface Specification section 13.2.

The model holds the fuse controls of section 13.4: program on grant, the
retry limit, the timing register and the fuse commit with its counts. A fuse
commit is refused before the boot has ended and while one is active, and a
timing write while a commit is active or with a zero strobe, a zero pulse or
a recovery below 2.

Programming is predicted by ``program_all`` while program on grant is set or
a fuse commit is active. It takes the waiting records lowest first and lists
every fuse access of section 12.3: the data pulses, the read-back, a round of
pulses of the bits still unblown for each retry the limit allows, the marker
pulses and their rounds. It judges the last record read by the boot table,
rows 1 to 4, so a record is relocated exactly when the next boot would not
read it as its target. The accesses are applied to ``hw_ref_fuse_image`` (a
copy of the fuse store with the same faults as the macro model, and with
weak bits for pulses below the macro's minimum), and a failed record is
relocated to the lowest free record. A commit ends when ``program_all``
returns, with one fuse-done event. The prediction is made at a quiet point,
when no request meets the programming. A record granted while a commit is
active is part of that commit, so the tests that send one check that the
commit is still active after its answer.

2.4 Checks
----------

The checks made in every test are listed below.

==============================  ==================================================================
Item                            Check
==============================  ==================================================================
RSP packets                     Every flit is a one-flit packet equal to the model's next message:
                                boot records in record order, then one BOOT_END per cluster, then
                                the answers in the order their requests were taken
REQ acceptance                  No packet is taken before the boot read has read every record
Boot read                       Reads of records 0 to last, one at a time, after every reset
Fuse operations                 After boot, the exact sequence the model predicts: data pulses in
                                ascending order, read, retry rounds, markers 22 to 24, read,
                                marker rounds, and relocation
Fuse timing                     No protocol error and no timing violation of the macro model in
                                any test but ``short_pulse``
Fuse contents                   Every record equals the model's image at each quiet point and
                                before each boot
Registers                       ``ALLOC_STATUS``, ``ALLOC_COUNTS``, ``ALLOC_FUSE``,
                                ``ALLOC_FUSE_CTRL``, ``ALLOC_FUSE_COMMIT``,
                                ``ALLOC_FUSE_TIMING``, ``ALLOC_FUSE_RESULT``, every
                                ``ALLOC_SETTING``, ``ALLOC_ACTIVE``, ``ALLOC_SHADOW`` and
                                ``ALLOC_STATE`` at each quiet point
Interrupt events                Only bits 6 and 7. A fuse-done event after programming and none
                                without it, exactly one for each fuse commit in the commit tests,
                                an allocator-error event when an error bit is set, and no more
                                error events than causes
Reset                           ``req_ready_o``, ``rsp_valid_o``, the fuse strobe and the events
                                stay low while ``rst_ni`` is low
Latency                         Cycles from the REQ tail taken to the RSP taken, worst and mean
Answer properties               Concurrent assertions of ``tb_alloc_answers`` at the mailbox ports:
                                per cluster and tag, no answer without a copy of the request
                                still owed one, every repeat equal to the first answer, and a
                                first grant only of a record that no grant or ``BOOT_RECORD``
                                has named since reset
==============================  ==================================================================

A quiet point waits until every answer is out and ``ALLOC_STATUS`` has
shown, in three reads, no fuse commit active, no settings commit pending, and
no record waiting unless program on grant is clear. Fields that the
specification leaves open are not compared: reserved bits of
``ALLOC_SETTING`` and ``ALLOC_ACTIVE`` and the answer of a write to a
read-only register. The shadow of a record granted in the current boot is compared
in bits [21:0] only.

3. Tests
========

3.1 Directed tests
------------------

The directed tests are listed below. The Mailbox Protocol tests and
counterexamples are named by their numbers in that document (section 11 and
section 10.2). The tests up to ``burst`` set program on grant and the
macro's minimum times after every boot, so their records are programmed
behind the answers. The tests of fuse
commit, retry and timing that follow leave it clear, as after reset.

========================  ================================================  ================================================
Test                      Drives                                            Checks, on top of section 2.4
========================  ================================================  ================================================
``regs``                  Reset values, setting fields written all ones,    Refused writes change nothing, unmapped
                          writes with the lock held by the other host or    addresses of the window answer an error,
                          by none, writes to read-only registers, unmapped  quota 31 is rejected
                          addresses
``first_cycle``           A register read and a REQ packet in the first     ``ALLOC_STATUS`` reads zero, the packet waits
                          cycle after reset, a commit during the boot read  for the boot, the commit is rejected and the
                                                                            request is refused with CAP
``boot_classes``          Records of every row of the boot table and        ``BOOT_*`` messages, shadow (raw or corrected),
                          corrected ones, then pool grants of every free    no lost record granted, round trip through
                          record and a reboot                               programming and boot
``boot_ecc``              A single error at every bit position, double      All single errors owned, all double errors
                          errors, triple errors                             lost, triple errors as the model decodes them
``boot_ceiling``          29 records of one owner, 28 owned at boot         The 29th is lost, the owner is refused with
                                                                            CEILING inside a quota of 28
``boot_wait``             Requests during the boot read and during a        Taken only after the boot, answered after every
                          back-pressured boot distribution                  BOOT_END
``retry_twice``           Test 3, counterexample 3: a request, then the     One record granted, identical answers, one
                          same packet after its answer and after            record programmed
                          programming
``dup_close``             Test 5, counterexample 5: a copy 0 to 3 cycles    One grant, identical answers
                          behind its original, interleaved copies
``retry_cross``           A copy after the grant was sent, a copy crossing  Identical answers, late copy dropped as stale
                          a held grant, a late copy after the next request  (counterexample 2, allocator side)
``pool_reserve``          Test 4, counterexample 4: pool use, then a        The pool request at the reserve is refused with
                          commit that raises the quotas                     POOL, every request inside quota is granted
``pool_exhausted``        Test 7: quotas hold every usable record, all      Grants equal to each quota, then POOL
                          clusters back to back
``last_pool_race``        Test 8: two over-quota requests in consecutive    First granted, second refused with POOL, in
                          cycles with one pool record left                  both orders; a request inside quota granted
``rsp_backpressure``      Test 9: RSP held while 25 packets stream in,      No answer lost or repeated, order kept
                          then random back-pressure
``ceiling_cap``           Test 10: settings at reset, quota plus cap below  CAP at quota plus cap, CEILING at 28, CEILING
                          28, a quota of 28                                 ahead of CAP
``settings_reject``       Test 11: an owner over its new quota and a lost   Sum rule and quota rule rejections keep the old
                          record at boot, commits by a host without the     setting, a valid commit is applied
                          lock
``malformed``             Wrong type, wrong length, a two-flit packet,      Dropped, ``protocol_error`` set and cleared;
                          cluster field against source, reserved fields     reserved fields ignored
``stale``                 Tag 8'hFF after reset, other stale tags, 300      Dropped, stale count saturates at 255
                          stale packets
``reset_request``         Test 13: reset 0 to 3 cycles after a request was  Tags restart at 8'h00, 8'hFF is stale, settings
                          taken, with another offered                       are zero, accounting follows the fuses
``reset_programming``     Resets during programming and during the boot     Fuse request dropped at once, boot read restarts
                          read, three rounds                                at record 0, accounting follows the fuses
``half_programmed``       A reset during each step of one record's          Next boot: lost without markers, lost with one,
                          programming, with the cut pulse lost and blown    owned and corrected with two, owned with three
``verify_relocate``       Stuck-at-0 and stuck-at-1 bits, a stuck marker,   Relocation to the lowest free record, the stuck
                          a weak bit, two faulty records in a row           marker corrected without a failure, next boot
``verify_no_spare``       A relocation that takes the last free record,     Reserve broken and NO_RECORD inside quota;
                          then a verify failure with no record left         ``fuse_no_spare`` and interrupt bit 6
``weak_supply``           A weak bit, then a supply loss during             Every free record lost, then free again at the
                          programming, then power back                      next boot and programmed
``burst``                 Every cluster sends its next request as soon as   No request of another cluster is held, worst
                          its answer arrives, 40 each                       latency within 400 cycles
``commit_grant``          Grants without a commit, a fuse commit, grants    No access before the commit, the grants during
                          answered while it runs, a grant after it, reboot  it programmed by it, the one after it waiting
                                                                            and blank at the reboot, then committed
``commit_relocate``       A stuck-at-0 data bit in a commit, then a         Replacements programmed by the same commit,
                          stuck-at-1 bit followed by a stuck-at-0 bit       relocation counts, exactly one record boots
``commit_reset``          Grants never committed, then a reset at a         Uncommitted records boot free; after each cut
                          random access of a commit, three rounds           commit the records boot blank, lost or owned
``marker_stuck``          One of three markers stuck unblown, two stuck,    One stuck: kept and corrected, not relocated;
                          one stuck with two retry rounds, reboot           two stuck: relocated; the repair boots from
                                                                            exactly one record (review finding T2)
``retry_weak``            Weak data bit and weak marker at a limit of 1,    Programmed after one round, counted once as
                          two weak bits at 7, a stuck bit at 7              retried; the stuck bit uses all 7 rounds, fails
``retry_zero``            Weak data bit and weak marker at a limit of 0,    The data bit fails and relocates, the marker is
                          then with program on grant                        corrected and kept
``short_pulse``           Accesses at the reset timing, a pulse below the   Boot read at strobe 63; every pulse of the set
                          macro's minimum on the last free record, reboot,  length, the record fails with no spare and boots
                          then pulses at the minimum times                  free; its weak bits are blown by good pulses
``retry_behind``          Every cluster's request and its copy in           One record a request, identical answers, then
                          consecutive cycles, three rounds, then a commit   one committed record each (review finding T4)
``commit_refused``        Fuse commits during the boot read, during a       ERROR and ``fuse_commit_refused``, the running
                          commit, without the lock and with bit 0 clear;    commit unchanged; the empty commit ends within
                          a commit with nothing waiting                     4 cycles with zero counts and one event
``timing_refused``        Timing writes of zero or too small values, by     Refused writes change nothing, reserved bits
                          the host without the lock, and during a commit    read zero, the commit keeps its timing and the
                                                                            next uses the new one
========================  ================================================  ================================================

3.2 Random tests
----------------

``random`` boots three random dies (two in the large build) holding blank,
owned, corrected, uncorrectable and garbage records. On each it runs 150
requests (400 in the large build) from every cluster's emulated cache with
10% copies, 4% stale tags, 2% malformed packets, random gaps and random RSP
back-pressure, and commits random settings every 40 requests, some of them
breaking the quota or sum rule. It then waits for programming, checks the
fuse contents and registers, reboots from the programmed fuses, checks the
boot distribution and runs half as many requests again.
``random_init`` runs it from random register contents.

4. Results
==========

4.1 Test results
----------------

The results of the last run are given below, in the team's simulator
(``make test-team ONLY=alloc_``) and in Verilator (``make test-verilator
ONLY=alloc_``). Every test passed in both. A test fails on any failed check
of the testbench, and on any assertion of the RTL that fails, in either
simulator. In one earlier run of the team's simulator, made while the
machine ran at a load of about 80 on 8 cores, ``alloc_burst`` ended without
a result line and counted as failed. It passed alone and in the full run
above, and the cause was not found. The Verilator builds of that run took
561 s (small build) and 526 s (large build), almost all of it C++
compilation at that load.

================================  ===========  ===========
Test                              Team         Verilator
================================  ===========  ===========
``alloc_regs``                    pass         pass
``alloc_first_cycle``             pass         pass
``alloc_boot_classes``            pass         pass
``alloc_boot_ecc``                pass         pass
``alloc_boot_ceiling``            pass         pass
``alloc_boot_wait``               pass         pass
``alloc_retry_twice``             pass         pass
``alloc_dup_close``               pass         pass
``alloc_retry_cross``             pass         pass
``alloc_pool_reserve``            pass         pass
``alloc_pool_exhausted``          pass         pass
``alloc_last_pool_race``          pass         pass
``alloc_rsp_backpressure``        pass         pass
``alloc_ceiling_cap``             pass         pass
``alloc_settings_reject``         pass         pass
``alloc_malformed``               pass         pass
``alloc_stale``                   pass         pass
``alloc_reset_request``           pass         pass
``alloc_reset_programming``       pass         pass
``alloc_half_programmed``         pass         pass
``alloc_verify_relocate``         pass         pass
``alloc_verify_no_spare``         pass         pass
``alloc_weak_supply``             pass         pass
``alloc_burst``                   pass         pass
``alloc_random``                  pass         pass
``alloc_random_init``             pass         pass
``alloc_regs_large``              pass         pass
``alloc_boot_classes_large``      pass         pass
``alloc_boot_ecc_large``          pass         pass
``alloc_boot_ceiling_large``      pass         pass
``alloc_pool_reserve_large``      pass         pass
``alloc_pool_exhausted_large``    pass         pass
``alloc_last_pool_race_large``    pass         pass
``alloc_settings_reject_large``   pass         pass
``alloc_half_programmed_large``   pass         pass
``alloc_verify_no_spare_large``   pass         pass
``alloc_weak_supply_large``       pass         pass
``alloc_burst_large``             pass         pass
``alloc_random_large``            pass         pass
``alloc_commit_grant``            pass         pass
``alloc_commit_relocate``         pass         pass
``alloc_commit_reset``            pass         pass
``alloc_marker_stuck``            pass         pass
``alloc_retry_weak``              pass         pass
``alloc_retry_zero``              pass         pass
``alloc_short_pulse``             pass         pass
``alloc_retry_behind``            pass         pass
``alloc_commit_refused``          pass         pass
``alloc_timing_refused``          pass         pass
``alloc_commit_grant_large``      pass         pass
``alloc_marker_stuck_large``      pass         pass
``alloc_short_pulse_large``       pass         pass
================================  ===========  ===========

4.2 Answer latency
------------------

The answer latency measured at the unit is given below, in cycles from the
REQ packet taken to its answer taken. The target of the requirements (every
request answered within 400 cycles with all clusters sending back to back)
applies at the top level. At the unit the ``burst`` test checks it with the
RSP stream always ready.

============================  =========  =====  ======  ==========================
Test                          Answers    Worst  Mean    RSP ready
============================  =========  =====  ======  ==========================
``alloc_burst``               160        4      4.0     always
``alloc_burst_large``         640        4      4.0     always
``alloc_random``              811        21     5.9     30% to 100%, per die
``alloc_random_large``        1,270      28     7.5     30% to 100%, per die
``alloc_rsp_backpressure``    191        613    55.0    held 600 cycles, then 30%
============================  =========  =====  ======  ==========================

With the RSP stream held, the unit took 5 of 25 packets and then held
``req_ready_o`` low until answers drained.

4.3 Coverage
------------

Line and branch coverage of the hw_alloc files was read from a Verilator
coverage run of 30 of the 39 tests, made on an earlier version of the RTL
whose assertions still failed (the other 9 stopped before writing their
data). It has not been repeated on the RTL as committed. The totals are
given below.

========================  ===============  ================
File                      Lines            Branches
========================  ===============  ================
``hw_alloc.sv``           20 of 20         49 of 54
``hw_alloc_dist.sv``      41 of 41         94 of 96
``hw_alloc_fuse.sv``      90 of 91         204 of 216
``hw_alloc_pipe.sv``      98 of 98         231 of 236
``hw_alloc_regs.sv``      80 of 81         176 of 182
``hw_alloc_settings.sv``  34 of 35         84 of 90
``hw_alloc_store.sv``     47 of 47         113 of 124
Total                     410 of 413       951 of 998
========================  ===============  ================

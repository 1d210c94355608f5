===========================
Repair unit testbenches
===========================

1. Design
=========

The redundancy analyser (hw_bira) and the local repair cache (hw_lrc) each
have a module-based testbench in ``dv/tile``. Both drive their unit through
the ports of the Interface Specification (sections 8.6 and 8.7) and the
Mailbox Protocol document, and take every expected value from the
specification: the analyser's results from the exhaustive repair solver of
the reference model, the cache's packets, registers, reports and chain
contents from a model of the cache kept in the testbench. Neither testbench
reads a value from the design to form an expectation.

A test prints one line, ``PASS <test>`` or ``FAIL <test>: <reason>``, and
ends. The first failed check calls ``$error`` and ends the run. A cycle
watchdog fails a test that stops making progress. The test is selected by
``+TEST=name`` and the seed by ``+seed=N``, and both come from the test list.

2. Reference solver
===================

2.1 Exact solver
----------------

``hw_ref_bira`` (in ``hw_ref_pkg``) collects the failing words of one run
and expands them into distinct failing cells, each a row and a physical
column ``{bit, col}``. Its solver decides whether the free spares can cover
every cell. It first takes the forced lines: a row with more uncovered cells
than the spare columns left must take a spare row, and likewise for columns,
repeated until nothing changes. Every column then holds at most as many
uncovered cells as there are spare rows left, so at most
``rows_left * (1 + cols_left)`` distinct rows remain, and every subset of
them within the spare rows is tried against the columns left. The solver
therefore works by line enumeration, not by the sequence search of the
design.

2.2 Result check
----------------

A result is judged against the run's cells and the spares marked taken at
its start. The verdicts are listed below.

=======================  ==================================================================
Verdict                  Meaning
=======================  ==================================================================
``BIRA_NO_FAIL_OK``      No failing cell, and the result chooses no spare and is not
                         unrepairable
``BIRA_REPAIRED``        A valid repair
``BIRA_AGREED``          Unrepairable, and the solver finds no repair either
``BIRA_MISS_ALLOWED``    Unrepairable where a repair exists, and the fail-list rule allows it
``BIRA_MISS``            Unrepairable where a repair exists, and no rule allows it
``BIRA_WRONG``           Any other result
=======================  ==================================================================

A repair is valid when it names the run's SRAM, chooses at least one spare,
uses only spares that were free, takes the lowest free index of each kind
first, never puts both spares of a kind on one line, covers every failing
cell, and when each chosen spare covers at least one cell (a spare is only
taken for a fail). A result that claims a repair where the solver finds none
is wrong, and so is an unrepairable result that chooses a spare.

2.3 Fail-list bound
-------------------

The analyser keeps at most 8 fails after must-repair, and a fail that finds
the list full makes the SRAM unrepairable. A fail enters the list only while
its row holds no more listed fails than the free spare columns and its
column no more than the free spare rows. The listed fails of a repairable
map all lie on the lines of one repair that includes every forced line, so
they number at most ``2 * free rows * free columns``, which is 8. The rule
therefore never makes a repairable map unrepairable. The reference still
replays the run's words through the online phase under four readings of the
rule (current or starting free spares, row check before or after the column
checks, and each failing bit taken alone), and only a miss that some reading
overflows is ``BIRA_MISS_ALLOWED``. Either kind of miss counts as a miss in
the measurement and never as a repair.

3. Repair chain model
=====================

``hw_repair_chain_model`` (in ``dv/models``) is the chain of ``Srams``
wrapper repair registers of 40 bits, laid out as ``repair_word_t``. Its
ports are listed below.

==================  ====  ==================  ===========================================
Port                Dir   Type                Description
==================  ====  ==================  ===========================================
``clk_i``           in    logic               Fabric clock
``pwr_i``           in    logic               Power switch of the cluster
``repair_req_i``    in    ``repair_req_t``    Shift, data and update, as gated by the tile
``repair_data_o``   out   logic               Last bit of the chain, zero while off
==================  ====  ==================  ===========================================

Each register shifts towards its most significant bit into the next SRAM's
register, and an update copies every shift register to the active word. At
power-up the shift registers hold random bits and the active words are
zero. The model flags an update after any number of shifts since the last
update or power-up other than ``Srams * 40``, and a shift and an update in
one cycle. It counts the ones returned during each complete load. The
testbench gates ``repair_req_o`` with the synchronized power good, as hw_tile
does, and drives the model's power directly, so the chain is off two cycles
before the cache sees the fall.

4. Analyser test plan
=====================

``tb_bira`` drives the MBIST side with the MBIST's timing: a start pulse, the
first failing word 4 cycles later at the earliest, words at up to one a
cycle, the end pulse 5 cycles after the last word. The spare lookup answers
``spare_used`` from a table indexed by ``sram_o`` without a register stage,
and result ready is drawn at random and held low while ``lrc_busy`` is high.

Every hand-over is checked against the solver (section 2.2) and must come
after an end with ``usable`` high, at least 3 cycles after the end, with
power good and no fence in every cycle from the start to the hand-over, and
once per analysis. Each analysis must end either handed over or discarded,
with one ``discard_o`` pulse. A waiting result may drop or change only when a
fence, a power fall or a start withdraws it, no result is offered while
``lrc_busy`` has been high for two cycles, and ``busy_o`` and ``sram_o`` are
checked during every run. The tests are listed below.

=========================  =================================================================
Test                       Drives and checks
=========================  =================================================================
``bira_directed``          No fail with all and no spares free, one cell under each of the
                           16 mixes of spares taken, must-repair rows (in one word and over
                           three words) and columns, forced lines with no spare left, the
                           list filled exactly and by a ninth fail, a full list freed by a
                           forced row, repeated fails of listed and covered cells, full
                           rows and columns, words failing on all 32 bits, spares partly
                           taken, a forced column that forces rows, SRAM 63
``bira_orders``            Maps of single cells with no forced line whose only repair
                           needs one given order of row and column choices, for each of
                           the 6 orders with all spares free and each of the 3 orders with
                           one row or one column taken
``bira_power``             Mailbox Protocol test 14: two cycles of low power from every
                           cycle around the end up to past the hand-over, power low in
                           mid-run and at the start, a held result withdrawn by a power
                           drop, a clean run afterwards
``bira_fence``             Mailbox Protocol test 15: fences of 1 to 4 cycles during the run,
                           a fence over the end, a held result withdrawn by a fence, a
                           fence while idle discards nothing
``bira_abort``             Runs ended unusable, with and without fails, and a run never
                           ended and replaced by a new start, three discards in all
``bira_busy``              Result held while ``lrc_busy`` is high and offered after it
                           falls, a held result discarded by a new run, a chosen spare
                           marked while the result waits (discarded) and another spare
                           marked (offered), ``lrc_busy`` toggling with back-pressure
``bira_back_to_back``      40 runs on random SRAMs with random spares taken, each started
                           right after the previous hand-over, then 20 runs each started
                           0 to 5 cycles after the previous end
``bira_reset``             Reset in mid-run, a start in the first cycle after reset, reset
                           with a result offered, a run afterwards
``bira_random``            1,200 runs: repairable maps of every shape, random maps, runs
                           without fails, runs ended unusable, fences, power drops,
                           ``lrc_busy`` windows, starts before the previous hand-over,
                           result ready 20 to 100 %
``bira_random_init``       As ``bira_random`` from a random initial state
``bira_measure``           The measurement of section 6
=========================  =================================================================

5. Cache test plan
==================

``tb_lrc`` plays the cache's network interface, its analyser, its controller
and the allocator. RSP packets, results and commands are queued and driven
by their own processes, and REQ packets and messages are taken with random
ready. A small allocator model classifies each request by sequence number as
the Mailbox Protocol (section 3.2) does and grants or refuses it after a set
latency, or stays silent while a test answers by hand.

The testbench keeps the cache's state as the specification gives it: the 32
entries in place (a new repair in the lowest free entry, a freed entry
zero), the sequence number, the outstanding request, the sticky bits,
``LRC_UNREPAIRED``, the counts, ``LRC_LAST`` and the expected
``LRC_REPORT`` messages. It checks every REQ packet's head (destination,
source, type, length, tag and fields) and that it carries the outstanding
repair and number, that no resend comes before the retry timeout or after
the retry limit and that a resend does come within 3 cycles of the timeout,
that no port accepts or offers a transfer in reset, that RSP ready is never
low for more than 32 cycles, that no result is taken before the boot, while
``lrc_busy`` is high or while an earlier result is requested, that the chain
never shifts and ``chain_loaded_o`` is never high after two cycles of low
power, and that every spare taken shows on ``spare_used_o`` once
``lrc_busy_o`` is low. After every load it compares the word of every
wrapper with the entries in state soft or fuse as they stood at some point
from 8 cycles before the load's first shift to its update, since an entry
may change while a load runs. A quiet point is reached once nothing has moved
on any port, the chain or the power synchronizer for 40 cycles. There the
testbench reads every register, sweeps the spare lookup over every SRAM and
compares every wrapper's active word with the entries. The tests are listed
below.

=========================  =================================================================
Test                       Drives and checks
=========================  =================================================================
``lrc_boot``               Boot with 6, 0 and 28 records at random RSP rates, chain words,
                           ``lrc_busy_o`` high from the second cycle after reset until the
                           boot is finished (also in the next test and ``lrc_regs``)
``lrc_boot_overtake``      Mailbox Protocol test 1: ``BOOT_END`` with count 2 before its
                           records, boot not finished after the first, chain holds both
``lrc_requests``           One spare, all four spares, spare 1 of each kind, two results
                           queued back to back, REQ ready at 50 %, grants after 30 cycles
``lrc_late_answer``        Mailbox Protocol test 2: answer ``n`` sent again after request
                           ``n+1``, dropped and counted, ``n+1`` outstanding until its own
                           answer
``lrc_retry_limit``        Mailbox Protocol test 12: no answer for limit 3 and timeout 60,
                           4 sends, event RETRY_LIMIT, the late answer accepted, limit 0,
                           RESTART after the limit, CLEAR of the sticky bits
``lrc_retry_cross``        Timeout 40 with grants after 100 and after 45 cycles: resends
                           cross their answers, one grant applied, the others dropped
``lrc_refuse``             Refusals with reasons POOL and CEILING, entry freed, SRAM marked,
                           event REFUSED, the next spare still requested, a grant after
``lrc_unrepairable``       Unrepairable results (event UNREPAIRABLE, SRAM marked, no
                           request) and a result without fails
``lrc_no_entry``           31 fuse records, a result of two spares: the second finds no
                           entry, event NO_ENTRY, ``no_entry`` set
``lrc_power_idle``         Three power cycles while idle, a reload after each
``lrc_power_shift``        Power falls in mid-shift of the boot load and of a RELOAD (answered
                           ABORTED), twice in a row, the chain reloaded after power returns
``lrc_power_request``      Power off with a request outstanding, the grant taken while off,
                           the chain loaded with it after power returns
``lrc_commands``           RESTART without and with a request, CLEAR, operations 0, 4 and 15,
                           RELOAD with power good (one load, OK), with power low and with
                           power falling (ABORTED, load pending), CLEAR of sticky bits
``lrc_regs``               Reset values, the retry registers, writes to every read-only
                           register, unmapped offsets, busy from the analyser, discard and
                           dropped-answer counts saturating at 255
``lrc_protocol``           ``BOOT_RECORD`` and ``BOOT_END`` after the boot, unknown types,
                           a marker below the records received (boot ends, BOOT_COUNT), a
                           33rd record that finds no entry
``lrc_first_cycle``        The load that power good after reset starts before any boot
                           message (every word zero), then a ``BOOT_END`` offered and a
                           register read in the first cycle after reset, the load that
                           follows, a request after it
``lrc_reset_request``      Reset with a request outstanding (number 0 again, boot again,
                           entries cleared), reset in mid-shift of a load
``lrc_random``             30 epochs of results, answers after random latencies that keep
                           clear of the timer, refusals, power drops, RELOAD and CLEAR,
                           stray answers and discard pulses, all rates random
``lrc_random_init``        As ``lrc_random`` from a random initial state
``lrc_requests_large``     ``lrc_requests`` with 64 SRAMs
``lrc_random_large``       ``lrc_random`` with 64 SRAMs
=========================  =================================================================

6. Repair measurement
=====================

``bira_measure`` runs 20,000 repairable fault maps on a fixed seed and
counts the share that the analyser repairs, against the requirement of at
least 99.5 %. Each map draws the spares taken (all free in 60 % of maps, a
random mix otherwise, never all taken), a geometry of 8 to 1,024 rows and 1
to 8 words a row, and one of six shapes, in equal shares:

* single cells on the chosen lines, 1 to 12 on each,
* a full row (every bit of every word of the row) and single cells,
* a full column over every row of up to 256 rows and single cells,
* clusters: adjacent rows with a group of adjacent bits, adjacent physical
  columns over a few adjacent rows,
* tight maps with exactly as many fails on each line as the list admits, 8
  when every spare is free,
* mixes of the above with occasional full lines.

The lines are drawn within the free spares, so every map is repairable by
construction, and the solver confirms it before the run. A crossing of a
chosen row and a chosen column fails in a quarter of the maps. The cells are
emitted as March elements would produce them: every cell fails in a random
non-empty set of 1 to 6 read elements, each element walks the addresses up
or down, and the words come back to back or with gaps of 1 to 3 cycles.

Every miss is printed with its shape, its verdict, its cells and the spares
taken. A share below the target fails the test, which then stays in the
suite and is listed as a known issue. The test runs with ``make test-team
ONLY=bira_measure`` in the team's simulator and with ``make test-verilator
ONLY=bira_measure`` in Verilator, through the test list. Both testbenches
run in Verilator with ``make test-verilator ONLY='^(bira_|lrc_)'``.

7. Results
==========

The results below were taken on the seeds of the test list, against the
analyser and cache RTL of this landing. The two simulators draw different
random numbers from one seed, so their random tests and the measurement run
different maps. The result of every test in each simulator is listed below,
with its run time in seconds on a loaded machine. The times leave out the
Verilator builds, about one minute for each of the three (the analyser
testbench and the cache testbench with 16 and with 64 SRAMs).

===========================  ==========  ======  ==========  ======  ========================
Test                         Team        Time    Verilator   Time    Note
===========================  ==========  ======  ==========  ======  ========================
``bira_directed``            PASS        0.2     PASS        0.1
``bira_orders``              PASS        0.2     PASS        0.1
``bira_power``               PASS        0.2     PASS        0.1
``bira_fence``               PASS        0.2     PASS        0.1
``bira_abort``               PASS        0.1     PASS        0.1
``bira_busy``                PASS        0.2     PASS        0.1
``bira_back_to_back``        PASS        0.2     PASS        0.1
``bira_reset``               PASS        0.2     PASS        0.1
``bira_random``              PASS        0.7     PASS        1.1     no miss in 1,200 runs
``bira_random_init``         PASS        0.8     PASS        1.1     no miss in 1,200 runs
``bira_measure``             PASS        5.4     PASS        11.2    100.00 % in both
``lrc_boot``                 PASS        0.3     PASS        0.1
``lrc_boot_overtake``        PASS        0.2     PASS        0.1
``lrc_requests``             PASS        0.3     PASS        0.1
``lrc_late_answer``          PASS        0.3     PASS        0.1
``lrc_retry_limit``          PASS        0.2     PASS        0.1
``lrc_retry_cross``          PASS        0.2     PASS        0.1
``lrc_refuse``               PASS        0.1     PASS        0.1
``lrc_unrepairable``         PASS        0.2     PASS        0.1
``lrc_no_entry``             PASS        0.2     PASS        0.1
``lrc_power_idle``           PASS        0.2     PASS        0.1
``lrc_power_shift``          PASS        0.2     PASS        0.1
``lrc_power_request``        PASS        0.2     PASS        0.1
``lrc_commands``             PASS        0.2     PASS        0.1
``lrc_regs``                 PASS        0.2     PASS        0.1
``lrc_protocol``             PASS        0.2     PASS        0.1
``lrc_first_cycle``          PASS        0.2     PASS        0.1
``lrc_reset_request``        PASS        0.2     PASS        0.1
``lrc_random``               PASS        0.4     PASS        0.3
``lrc_random_init``          PASS        0.4     PASS        0.2
``lrc_requests_large``       PASS        0.3     PASS        0.1
``lrc_random_large``         PASS        0.7     PASS        0.5
===========================  ==========  ======  ==========  ======  ========================

The measurement gave the figures below.

=============  ==========  ===========  =========  ==============  ===================
Simulator      Maps        Repaired     Share      Target          Failing words
=============  ==========  ===========  =========  ==============  ===================
Team           20,000      20,000       100.00 %   99.5 %          766,183
Verilator      20,000      20,000       100.00 %   99.5 %          773,470
=============  ==========  ===========  =========  ==============  ===================

The longest time from the sampled end pulse to the hand-over was 15 cycles
with ``lrc_busy`` low.

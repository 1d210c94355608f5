==============================
hw_bira redundancy analyser
==============================

1. Design
=========

hw_bira finds the spare rows and spare columns that repair the SRAM of an
MBIST run, using the spares that the local repair cache still has free for
that SRAM. It takes the failing words of the run from hw_mbist at up to one a
cycle, without back-pressure, and hands one result per usable run to hw_lrc.
The behaviour at its ports is specified in the Interface Specification,
section 8.6.

The analysis has two phases. While the run goes on, a two-stage front end
applies the must-repair rules to every failing word and keeps the remaining
fails in an 8-entry fail list. After the run it searches the list with 16
lanes in parallel, one lane for each sequence of four row-or-column choices,
and steps all lanes through the list one slot a cycle. The result is then
held for 3 cycles, so that a late fall of the synchronized power good is
seen, and offered to the LRC.

The unit is split into the modules listed below.

===================  ==============================================================
Module               Contents
===================  ==============================================================
``hw_bira``          Run control, spare snapshot, hold, offer and discard
``hw_bira_list``     Compare and update stages of the must-repair front end,
                     fail list and must-repair spares
``hw_bira_search``   Slot fetch, 16 sequence lanes, winner selection and result
``hw_bira_pkg``      Cell and spare types, states, bit-vector helpers
===================  ==============================================================

2. Ports
========

The ports of hw_bira are listed below. All are synchronous to ``clk_i``.

====================  ====  ===================  =================================================
Port                  Dir   Type                 Description
====================  ====  ===================  =================================================
``clk_i``             in    logic                Fabric clock
``rst_ni``            in    logic                Reset, asynchronous assert
``start_i``           in    logic                ``bira_start`` of hw_mbist
``sram_i``            in    logic [5:0]          ``bira_sram`` of hw_mbist
``fail_valid_i``      in    logic                ``bira_fail_valid`` of hw_mbist
``fail_i``            in    ``fail_word_t``      ``bira_fail`` of hw_mbist
``end_i``             in    logic                ``bira_end`` of hw_mbist
``usable_i``          in    logic                ``bira_usable`` of hw_mbist
``pwr_ok_i``          in    logic                Synchronized cluster power good
``fence_i``           in    logic                Fence from the scheduler
``spare_used_i``      in    logic [3:0]          Spares of ``sram_o`` taken: [1:0] rows 1 and 0,
                                                 [3:2] columns 1 and 0
``sram_o``            out   logic [5:0]          SRAM of the current or last analysis, from a flop
``lrc_busy_i``        in    logic                LRC busy with an earlier result or its boot
``result_valid_o``    out   logic                Result offered, from a flop, low in a cycle of
                                                 ``start_i``, ``fence_i`` or low ``pwr_ok_i``
``result_ready_i``    in    logic                LRC takes the result
``result_o``          out   ``bira_result_t``    Spares by spare index, or unrepairable
``discard_o``         out   logic                One-cycle pulse per analysis discarded
``busy_o``            out   logic                An analysis is running, searching, held or offered
====================  ====  ===================  =================================================

3. Operation
============

3.1 Analysis states
-------------------

An analysis starts at every ``start_i`` and passes through the states listed
below. A ``start_i`` in any state ends the analysis in progress and starts a
new one. An analysis that ends in any other way than being taken by the LRC
is discarded, and ``discard_o`` pulses once in the cycle after the one that
ended it.

===========  ======================================  ==========================================
State        Work                                    Ends the analysis with a discard
===========  ======================================  ==========================================
IDLE         None. Failing words and ends are        (no analysis)
             ignored
COLLECT      Must-repair front end takes failing     Fence or power low, also in the cycle of
             words                                   ``start_i``. ``end_i`` without
                                                     ``usable_i``
SEARCH       Lanes step through the fail list        Fence or power low
HOLD         3 cycles from the search result         Fence or power low
WAIT         Result waits while ``lrc_busy_i`` is    Fence or power low. A chosen spare marked in
             high                                    ``spare_used_i`` when the wait ends
OFFER        ``result_valid_o`` high                 Fence or power low
===========  ======================================  ==========================================

``sram_o`` takes ``sram_i`` at ``start_i``, and in the following cycle the
analyser takes ``spare_used_i`` as the spares already used for the whole
analysis. The first failing word of a run comes at least four cycles after
``start_i``, so every word is judged against that snapshot.

3.2 Must-repair front end
-------------------------

A failing word names a row, a column address and up to 32 failing bits, each
bit a cell in physical column ``{bit, col}``. The front end has two stages
and takes a word in every cycle.

The compare stage works on the word as it arrives on ``fail_i``. It compares
the row and the column address with every list slot and with the must-repair
spares, and keeps the fresh bits of the word: failing bits that are not in
the list and not covered by a spare row or spare column. It also registers,
for every slot, whether its row and its column address match, and whether
the word has the row and the column address of the word in the update
stage.

The update stage applies the word. Because the word ahead was applied at the
last edge, the compare results can be one word out of date, and the stage
corrects them as follows:

* A spare row taken by the word ahead on the same row leaves no fresh bit.
* On the same row and column address, the fresh bits of the word ahead are
  now listed or covered and are cleared. On another row with the same column
  address, the bits for which the word ahead took a spare column are
  cleared.
* Slots written at the last edge use the row and column match with the word
  ahead instead of their stale compare. Slots emptied at the last edge drop
  out by their valid bit, and a fail only ever leaves the list under a new
  spare that also covers it.

With the free spare rows ``FR`` and free spare columns ``FC`` (not marked in
the snapshot and not yet taken), the stage decides on the fresh bits as
follows:

* No fresh bit: nothing changes.
* The fresh bits and the listed fails of the row are more than ``FC``: the
  row takes the lowest free spare row, and the listed fails of the row leave
  the list. With no free spare row the SRAM is unrepairable.
* Otherwise (at most 2 fresh bits): each fresh bit whose physical column
  holds at least ``FR`` listed fails takes a spare column, the lower bit the
  lowest free index. The listed fails of those columns leave the list. The
  other fresh bits enter the list.

Once the SRAM is unrepairable the front end ignores the rest of the run.

3.3 Fail list
-------------

The list has 8 slots, each a valid bit, a row and a physical column. New
fails take the lowest free slots, the lower bit the lower slot, so the list
order is the slot order and not the arrival order. Slots emptied by a spare
of the same word are reused from the next word on. A fail that finds no free
slot makes the SRAM unrepairable.

A fail enters the list only while its row holds at most ``FC`` listed fails
and its column at most ``FR``, so no row or column ever holds more than 2.
The spares left at the end can therefore cover at most 8 listed fails, and
fewer once the analysis has taken a spare. A fail that finds the list full
belongs to an SRAM that cannot be repaired, even where a spare column taken
by its own word frees a slot. Every must-repair spare is forced and the
search is exhaustive, so every SRAM that the free spares can repair is
repaired.

3.4 Search
----------

Lane ``s`` (0 to 15) follows the sequence given by the bits of ``s``. At its
``k``-th listed fail that its own spares do not yet cover, it takes a spare
column if bit ``k`` of ``s`` is one and a spare row otherwise. A lane that
needs a spare of a kind that has none left fails. Lanes that agree on every
choice they make give the same answer, and lanes with bits beyond the last
choice are duplicates.

The search is a two-stage pipeline over the slots: a fetch stage reads one
slot a cycle into a register, and the lane stage compares it with every
lane's rows and columns and applies the choice. Empty slots pass without a
choice. After slot 7 the lowest-numbered lane that has not failed wins, and
its rows and columns take the free spare indices that the must-repair phase
left, lowest first, in the order the lane took them. The result holds the
must-repair spares and the winning lane's spares. If no lane survives, or
the front end found the SRAM unrepairable, the result is marked unrepairable
and chooses no spare. An empty list gives lane 0 with no spare, so a run
without fails returns no spare and is not unrepairable.

The schedule from the end of the run is listed below, for a run whose
``bira_end`` is high from edge ``e``. A signal high from edge ``x`` is high
in the cycle that follows ``x``.

============================================  ===========================
Event                                         Edge
============================================  ===========================
``end_i`` sampled                             ``e + 1``
SEARCH, fetch of slot 0                       from ``e + 2``
Slot ``k`` evaluated by the lanes             in the cycle after ``e + 3 + k``
Winner selection                              in the cycle after ``e + 11``
Result registered, first hold cycle           from ``e + 12``
Second and third hold cycles                  from ``e + 13`` and ``e + 14``
``result_valid_o`` high (``lrc_busy_i`` low)  from ``e + 15``
============================================  ===========================

The list is final long before the search starts. hw_mbist raises
``bira_end`` at least 5 cycles after its last failing word, and a word is in
the list 2 edges after it was on ``fail_i``.

3.5 Result and offer
--------------------

After the third hold cycle the result is offered at the next edge unless
``lrc_busy_i`` is high, in which case it waits in WAIT. In the cycle that
ends the wait, a chosen spare that ``spare_used_i`` now marks discards the
analysis, because an earlier request of the LRC has taken it since the
snapshot. ``pwr_ok_i`` and ``fence_i`` are checked in every cycle from the
cycle of ``start_i`` to the cycle in which the result is taken.

Soft repair needs nothing further from the analyser. The LRC marks in
``spare_used_i`` the spare of every entry that is not free, soft entries
included whether or not a record backs them, and holds ``lrc_busy_i`` high
while it writes the soft entries of a result. ``busy_o`` goes to the LRC,
which keeps its ``repair_ready`` low while an analysis is in progress, so the
MBIST's ``COMPL`` waits until the analysis of its run has been taken or
discarded.

``result_valid_o`` stays high with ``result_o`` stable until
``result_ready_i``. It is gated by ``start_i``, ``fence_i`` and ``pwr_ok_i``
in the same cycle, so a result is never handed over in a cycle of a fence,
of low power or of a new start. Such a cycle withdraws the result and
discards the analysis. ``result_o`` holds the last search result until the
next search ends.

The figures of the unit are listed below.

===============================================  ==================
Figure                                           Value
===============================================  ==================
Failing words taken                              1 a cycle, no stall
Edges from a word on ``fail_i`` to the list      2
Edges from ``bira_end`` to ``result_valid_o``    15 at the earliest
Sequence lanes                                   16
Fail list slots                                  8
===============================================  ==================

4. Assertions
=============

Every module carries concurrent assertions. They check that an offered
result stays valid and stable until it is taken unless a fence, a power fall
or a start withdraws it, that a withdrawn result is discarded, that a
discard never comes with an offer, that a result that is not unrepairable
covers every listed fail and chooses no spare of the snapshot, that an
unrepairable result chooses no spare, that the result names the analysed
SRAM and that no failing word comes with ``start_i``. In the front end they
check that new fails enter free slots only and never more than are free,
that the list holds no duplicate and no fail covered by a chosen spare, that
a word that takes no spare row has at most 2 fresh bits, that the
must-repair spares are free in the snapshot, and that the list and spares are
frozen once the SRAM is unrepairable. The search checks that the list is
stable while it runs, that the winning lane keeps to the free spares and
that an empty list always has a winner.

5. Implementation
=================

The update stage holds the longest path: the fresh-bit counts, the column
counts of the word's physical columns over the 8 slots, the must-repair
decision and the slot and spare write enables. Counts are saturated at what
the decisions need (three fresh bits, two listed fails on a row or a
column), and the lowest and second lowest set bits come from prefix trees.
The 16 lanes hold their chosen rows and columns as addresses, so each lane
step is four equality compares and a small update.

Synthesis of the unit alone for the slow ASAP7 corner at 2.78 ns, with
500 ps of delay on every input and output and 1,500 ps on ``spare_used_i``
for the LRC's lookup, met the clock with 399 ps of slack in 6,853 cells,
1,032 of them registers. The front end takes about half of the cells and the
search the other half.

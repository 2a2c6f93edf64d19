Formal proofs
=============

We check with SymbiYosys the properties that random simulation reaches least
often: nothing lost or duplicated in the sequence windows and the response
pool, same-line order in the tracker, exclusive ownership and the pins that
keep a way from being taken as a victim in the cache tag stage, and the flow
control of the FIFO and credit counter leaves. The two leaves and the tag
stage are proved without bound at small sizes. rfa_dedupe and rfa_tracker
have no size parameters and are checked at full size to a bounded depth
only.

Each proof lives in its own folder under ``formal/``. It holds one ``.sby``
file and one wrapper module, which instantiates the unit, constrains its
inputs to what the neighbouring units drive, and states the properties as
immediate assertions in a combinational block, because Yosys does not read
implications or sequences. Internal state is read through hierarchical
references. RAM read ports are cut (``cutpoint``), so read data is free and
no property depends on it.

Every property is written again as concurrent SVA in a bound checker
named ``<unit>_formal_sva``, placed in ``rtl/sva/`` next to the unit's own
checker, so Verilator checks it in every simulation. Where a proof follows one
symbolic index, the twin keeps shadow state for every index, or walks one
index per cycle over all of them. Most assumptions that a proof makes about another unit are assertions in the
twin, and the sections below name the ones that are not.

Running
-------

``make formal`` runs every task below, each under the
time limit of its ``.sby`` file. The tracker task has a limit of 4,000 s, because it takes about 1,100 s of process time and runs beside coverage and mutants in ``make ci``, where one run under load reached its earlier 1,500 s wall-clock limit after 605 s of process time. Work folders go to ``$(BUILD)/formal``. The
target prints one line per task with its status and wall time, and it fails
unless every status file reads PASS. A failed assertion, a time-out, an
induction that does not close, a missing tool or a missing status file all
fail it.

A bounded task (mode ``bmc``) of depth N checks every trace of cycles 0 to
N-1, where cycle 0 is in reset. It says nothing about longer traces. A
``prove`` task is unbounded, by k-induction with smtbmc.

Twins in simulation
-------------------

The twins were linted with ``verilator --lint-only -Wall --assert`` and with
slang, each with its unit and all together with ``rfa_top``. They were also
run, added to the SVA file list, with the unit testbenches of rfa_fifo (15
tests), rfa_credit_cnt (6), rfa_tracker (7) and rfa_cache (17), and every
test passed with no assertion failure. The dedupe twin has not been run in a
simulation yet, since rfa_dedupe has no unit testbench and the top-level
tests were not run with the twins.

Results
-------

The times are wall-clock seconds of one run on the 8-core build machine
shared with other jobs, so they vary between runs. The whole target takes
about 25 minutes, most of it the tracker, whose model alone takes Yosys 3 to
8 minutes to build.

.. list-table:: Proof tasks
   :header-rows: 1
   :widths: 20 22 16 14 10 9 9

   * - Task
     - Size
     - Engine
     - Mode
     - Depth
     - Result
     - Time (s)
   * - fifo_depth2
     - DEPTH 2, WIDTH 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - fifo_depth3
     - DEPTH 3, WIDTH 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - fifo_depth4
     - DEPTH 4, WIDTH 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - fifo_depth8
     - DEPTH 8, WIDTH 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - credit_cnt_init4
     - INIT 4, MAX 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - credit_cnt_init8
     - INIT 8, MAX 8
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - credit_cnt_init2_max4
     - INIT 2, MAX 4
     - smtbmc yices
     - prove
     - 4
     - PASS
     - <1
   * - dedupe_bmc
     - full size
     - smtbmc yices
     - bmc
     - 4
     - PASS
     - 257
   * - tracker_bmc
     - full size
     - smtbmc yices
     - bmc
     - 8
     - PASS
     - 1187
   * - cache_tags_prove
     - 2 sets, 2 ways
     - smtbmc yices
     - prove
     - 4
     - PASS
     - 3
   * - cache_tags_cover
     - 2 sets, 2 ways
     - smtbmc yices
     - cover
     - 16
     - PASS
     - 3

rfa_fifo
--------

The wrapper assumes the producer never pushes while the FIFO is full and the
consumer never pops while it is empty. It follows one pushed word, chosen by a
free input, together with the number of words ahead of it.

* ``a_count_range``, ``a_full_flag``, ``a_empty_flag``: the count stays within
  DEPTH and the flags agree with it.
* ``a_order``: the followed word is the head when it is popped, so no word is
  lost, duplicated or reordered.
* ``a_tracked_inside``, ``a_rd_range``, ``a_wr_range``, ``a_pointers``,
  ``a_tracked_stored``: the lemmas that make the induction close. The pointers
  stay in range, the write pointer is the read pointer plus the count modulo
  DEPTH, and the followed word sits in the slot the pointers predict. The twin
  keeps the first three.

DEPTH 3 is included because the pointer wrap is then not a power of two.

rfa_credit_cnt
--------------

The wrapper models the receiver's buffers that the sender holds no credit
for, either in use or not yet granted. There are MAX - INIT of them at reset.
It assumes a send only with a credit, and a returned credit only for one of
those buffers.

* ``a_conserved``: the count plus those buffers always equals MAX, so no
  credit is lost or invented.
* ``a_count_range``, ``a_has_credit_flag``, ``a_no_overflow``,
  ``a_no_underflow``: the counter never wraps in either direction.

rfa_dedupe
----------

The unit has no size parameters, so it is checked at its full size of 128
requesters, windows of 8 and 256 pool entries, and only to a depth of 4
cycles. The first reservation can commit in cycle 2, so the run covers a first
commit and one more request, but not a window that fills or an ack of a
completed slot. The proof follows one
symbolic (rid, slot) pair and one symbolic pool entry. The wrapper also
records the pool entry reserved when the pair commits as NEW, which is the
index rfa_resp carries and later names in a cancel.

Assumptions, each asserted by the twin or by the unit's own checker:

* ingress commits NEW only for a NEW class with ``dd_pool_ok`` and never on an
  ACK, and commits a replay only for a REPLAY class with room in the replay
  queue,
* rfa_resp captures or cancels only an in-flight slot, with the pool entry
  that slot owns, and never both for one slot in one cycle,
* a cancel of the followed pair names the entry reserved for it.

Properties:

* ``a_new_once``: a pair that committed NEW cannot commit NEW again until an
  ack has released it or rfa_resp has cancelled it. A release in the same
  cycle as the new commit is allowed.
* ``a_live_state``, ``a_state_legal``: the slot state is not FREE exactly
  while the pair is live, and it never holds the unused encoding.
* ``a_live_entry``, ``a_entry_unique``: a live pair owns the entry reserved
  for it, and any entry it owns is that one. Together these say that a DONE
  slot has exactly one pool entry whose owner is the pair, and a FREE slot has
  none.
* ``a_reserve``: a sequence other than its requester's base, counted after the
  request's own ack, is admitted only while more than 64 entries are free.
* ``a_pick_free``: the entry offered for the next reservation is free.

The ``dedupe.sby`` file also holds a ``prove`` task, an unbounded proof of
the same properties by k-induction. It is not part of ``make formal``. One run
with an induction depth of 1 ran for 10 minutes without a result and was
stopped, and an attempt with abc pdr did not get past building the AIGER
model (it reported undefined bits, and a second try was stopped while the
model was still being built). A bounded run at depth 8 reached step 4 and was
stopped there after 9 minutes, so the target runs depth 4.

The free count, that it equals the number of free entries, is not in the
proof. It needs every pair at once, so it cannot be stated on one symbolic
pair, and a bounded run with it did not get past 4 cycles in 4 minutes. The
twin checks it in every simulation as ``a_free_count``, together with
``a_pool_total``, that the free count plus the number of live pairs is 256,
and ``a_cancel_entry`` for the cancel assumption.

rfa_tracker
-----------

The tracker is proved at its full size of 64 entries and 64 chains, with one
symbolic line address. Cache lookups, cache events, holds, timeouts and issue
limits are free inputs, with these assumptions, each asserted by the twin:

* ingress allocates in I2 exactly the request that was looked up with
  ``lk_alloc`` in I1, and only with ``tr_alloc_ok``,
* rfa_resp frees an entry through ``rs_free`` only once, after it has issued,
  and never in the cycle its timeout RETRY is taken,
* no two valid chains that hold a way hold the same (set, way),
* a lookup hit names a way that no chain of another line holds, including a
  chain being started in I2, and the lookup and miss sets are taken from the
  line.

A free input picks two allocations to the line to follow, the older and the
younger.

The last two assumptions were added after counterexamples with free cache
inputs. Without them two chains can hold one (set, way), and a miss-buffer
timeout on that way clears the head of both chains but removes only the
entries of the lower-numbered one. The other chain is left with queued
entries and no head, and a request that then links behind it becomes a second
head and issues ahead of the older entry. The real tag stage gives a way to
one line at a time, but a chain that loses its way keeps its (set, way) until
the next miss is acknowledged. The RTL now drops the way on a LOST event from
a yield read-out, which was the case we suspected. The twin asserts
``a_chain_way_unique`` and ``a_lookup_way_free``, so simulation will show it
if another path leads there.

* ``a_line_order``: the younger entry never issues while the older one is
  still queued. An older entry removed by a miss-buffer timeout no longer
  counts, including one removed in the cycle it was allocated.
* ``a_head_issue``: only a valid, queued chain head issues.
* ``a_one_chain``: at most one valid chain holds the line.
* ``a_tail_youngest``: the tail of that chain is the youngest entry allocated
  to the line.
* ``a_alloc_free_entry``: allocation takes only an invalid entry.
* ``a_tret_once``, ``a_free_live``: an entry answered RETRY after a timeout
  is freed once, never after it issued, and no entry is freed twice.

The proof is bounded at 8 cycles. That reaches allocation of both followed
entries, their issue and a timeout between them, but not a chain that has
been held and refilled. In the twin every entry records the youngest older
entry of its line that it must wait for, so the order check covers every line
and every pair of entries.

rfa_cache_tags
--------------

The tag stage is proved at 2 sets of 2 ways (``NUM_SET`` and ``NUM_WAY`` of
the wrapper), by k-induction of depth 4. Lines differ only in their set bit
and one tag bit, so four lines compete for the two sets. The wrapper follows
one symbolic way and a second way of the same set, both held by assumption.
The pipeline updates (fills, read-outs, writes and scrub pins) and the
tracker requests are free inputs, with these assumptions:

* a scrub pin is never set and cleared for one way in one cycle,
* a fill completes only in a PEND way,
* the tracker asks for a line only while no way of its set holds it in a
  state other than INV or REACQ,
* a read-out is accepted only for a PEND, HELD or SNOOPED way that has no
  scrub in flight,
* a snoop or yield read-out reads a way only once it is SNOOPED,
* a scrub starts only on a VALID way that is not pinned.

The first three are asserted by the twin. The other three are asserted by
``rfa_cache_env_sva``, which is bound in ``rfa_top`` only, because the unit
testbench of rfa_cache reads lines back with read-outs of VALID ways.
The twin and ``rfa_cache_env_sva`` were run with the rfa_cache unit
testbench (17 tests, the twin only) and with top_smoke, top_basic, top_cases,
top_hold and top_targets (40 tests), and no assertion failed.

A way holds its line Unique only in VALID and HELD, and only those states
let an atomic issue to the way or write it. A way is taken from its line by a
snoop that finds no chain (IDLE), an accepted read-out of a way that is not
PEND (snoop or yield), the read-out itself, or a victim pick.

* ``a_owned_by_fill``: a way that is not VALID or HELD becomes so only
  through a fill.
* ``a_take_ends_ownership``: a take leaves the way neither VALID nor HELD.
* ``a_taken_not_owned``: a taken way stays without ownership until it is
  refilled, so no atomic can issue to it or write it in between.
* ``a_pinned_keeps_ownership``: a VALID or HELD way with a chain or scrub pin
  loses ownership only through an accepted read-out, which the pipeline
  starts only when no operation on the way is in flight.
* ``a_state_legal``: no way holds one of the two unused state codes.
* ``a_victim_no_fill_pin``, ``a_victim_no_scrub_pin``: a way with a fill or
  scrub pin is never picked for a miss.
* ``a_victim_own_line``: a way with a chain pin is picked only by a miss for
  its own line (the REACQ way after a snoop).
* ``a_victim_quarantine``: a quarantined way is picked only for the line it
  already holds.
* ``a_hit_same_cycle``: a lookup that hits and pins in the same cycle as a
  victim pick of the same way is for the line the victim pick installs.
* ``a_pinned_flag``: every pin seen from outside shows in ``way_pinned``.
* ``a_one_way``: two valid ways of one set never hold the same tag.

The induction closes with five more invariants, each proved with the rest:
the pins kept by the wrapper equal the unit's own, a fill pin is held exactly
while the way is PEND, a scrub pin only while it is VALID or HELD, a chain pin
never on an INV way, and every way that is not INV holds the tag of the line
its last victim pick installed. The cover task reaches, for the followed way,
a snoop take, a yield read-out, a victim pick of a VALID way, a pick of the
line's own REACQ way and a refill of a taken way, so the assumptions leave
those events reachable. Two planted faults were run against the prove task
and both failed it: a snoop read-out that leaves a chained way VALID instead
of REACQ, and an IDLE snoop that leaves the way VALID.

The same task at 2 sets of 4 ways and at 4 sets of 4 ways passed in 7 s and
15 s. At the full 64 sets it did not finish within 600 s and is not run.

In simulation, ``a_read_unique`` in the checker of rfa_cache asserts that an
atomic in S5, its read stage, finds its way VALID or HELD, and
``a_write_unique_granule0`` and ``a_write_unique_granule1`` do the same for
its writes. The check is not made at issue (S4), because the unit testbench
issues one cycle after the last fill beat, before the FILL_DONE event that
the tracker waits for.

Not proved
----------

* Exclusive ownership in the data pipeline. The tag stage is proved to give
  ownership only through a fill and to keep a taken way without it, but the
  rule that the issue and write stages of rfa_cache act only on an owned way
  is asserted in simulation only, as described above.
* Progress within a bound, for example that a held snoop is answered once
  the chain's budget of four operations is spent. No proof was written.
* Nothing about rfa_dedupe or rfa_tracker is proved without bound. The two
  units have no size parameters, so they run at full size, where the bounded
  runs are slow and the dedupe induction did not finish. A smaller build of
  each (fewer requesters and pool entries, fewer tracker entries) would allow
  deeper and unbounded proofs. That needs size parameters that the units do
  not have yet.
* Only the cache_tags proof has a cover task. No other proof shows by a cover
  trace that its assumptions leave the followed events reachable. The fifo ``a_order`` proof
  was checked once against a copy of rfa_fifo with the head read from the
  write pointer, and it failed as it should.

Formal proofs
=============

We check with SymbiYosys the properties that random simulation reaches least
often: nothing lost or duplicated in the sequence windows and the response
pool, same-line order in the tracker, pins that keep a way from being taken
as a victim, and the flow control of the FIFO and credit counter leaves. The
two leaves and rfa_tracker are proved without bound at small sizes.
rfa_dedupe has no size parameters and is checked at full size to a bounded
depth only, and the check of the rfa_cache_tags tag stage has not finished.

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

``make formal`` runs every task below except ``cache_tags_bmc`` one after the
other, each under the
time limit of its ``.sby`` file. Work folders go to ``$(BUILD)/formal``. The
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
shared with other jobs, so they vary between runs. The whole target has not
been timed since the tracker task changed to its 4-entry proof.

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
   * - tracker_prove
     - 4 entries, 2 lines
     - smtbmc yices
     - prove
     - 1
     - PASS
     - 56
   * - cache_tags_bmc
     - full size
     - smtbmc yices
     - bmc
     - 6
     - not finished
     - none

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

The tracker takes its entry count as the parameter ``NUM_ENTRY``, and the
chain slots, the age matrix and every entry index follow it. We prove it with
4 entries, and the wrapper lets a lookup name only two lines. That is the
smallest build in which requests to one line queue behind each other while
another line runs beside them. The task ``prove`` is unbounded, by
k-induction of depth 1, and takes 50 to 70 s of process time.

The wrapper keeps its own record of every entry: whether it still waits to
issue, the line it was allocated for, and the allocation order of all
entries as a 4 x 4 matrix (``prior_reg``). Cache lookups, cache events,
holds, timeouts and frees are free inputs, with these assumptions, each
asserted by the twin:

* ingress allocates in I2 exactly the request that was looked up with
  ``lk_alloc`` in I1, and only with ``tr_alloc_ok``,
* rfa_resp frees an entry through ``rs_free`` only once, after it has issued,
  and never in the cycle its timeout RETRY is taken,
* no two valid chains that hold a way hold the same (set, way), and a chain
  being started in I2 holds none that a valid chain holds,
* a lookup hit names a way that no chain of another line holds, and the
  lookup and miss sets are taken from the line.

The script cuts the issue requests of the pick (``cutpoint``), and the
wrapper only assumes that an entry asks to issue while it is a valid chain
head. Any head can then issue in any cycle, whatever the cache limits, the
same-granule history and the line and hold state of its chain. The proof
covers every such choice, so it also covers the choices the real eligibility
logic makes, and the induction no longer has to carry that logic.

The way assumptions come from counterexamples with free cache inputs.
Without them two chains can hold one (set, way), and a miss-buffer timeout on
that way clears the head of both chains but removes only the entries of the
lower-numbered one. The other chain is left with queued entries and no head,
and a request that then links behind it becomes a second head and issues
ahead of the older entry. The real tag stage gives a way to one line at a
time, and the RTL drops a chain's way on a LOST event from a yield read-out.
The twin asserts ``a_chain_way_unique``, ``a_start_way_unique`` and
``a_lookup_way_free``, so simulation will show it if another path leads
there.

Properties:

* ``a_line_order``: an entry is never picked while an older entry of its line
  still waits. An entry removed by a miss-buffer timeout no longer waits,
  including one removed in the cycle it was allocated.
* ``a_head_issue``: only a valid, queued chain head issues.
* ``a_release_once``: an entry answered RETRY after a timeout is released
  once and never after it issued, and no entry is freed twice.
* ``a_one_chain_per_line``: no two valid chains hold the same line.
* ``a_entry_on_line_chain``: every valid entry is on a valid chain, and a
  waiting entry is on the chain of its own line.
* ``a_chain_head``: a chain has a head exactly while it has waiting entries,
  and the head is the oldest of them, so there is only one.
* ``a_chain_tail``: the tail of a chain with waiting entries is the youngest
  of them.
* ``a_chain_links``: every waiting entry other than the tail links to the
  next younger waiting entry of its chain. With the head and tail rules, the
  links form one list without cycles from the head to the tail, and the list
  holds every waiting entry of the chain.
* ``a_chain_counts``: the queued and live counts of a chain equal its waiting
  and valid entries.
* ``a_entry_flags``, ``a_i2_alloc``, ``a_age_order``, ``a_prior_order``: the
  lemmas that make the induction close. The wrapper's record of waiting
  entries equals ``en_queued``, and the head, timeout-RETRY and issued flags
  agree. The entry allocated in I2 is free, a chain it joins is valid and holds
  its line, and a chain it starts is free while no valid chain holds the
  line. The entry and chain slot offered to the next request are free. The
  age matrix orders every two valid entries as they were allocated, and the
  wrapper's own order is a strict total order.

Two more tasks run the same wrapper to a depth of 8 and are not part of
``make formal``. The task ``cover`` shows that the assumptions leave the
interesting cases reachable: an issue while a younger entry of the same line
waits (step 4), a timeout that removes a waiting entry (step 2) and all four
entries valid (step 6). It takes a few seconds. The task ``bmc`` was used to
check that the proof sees planted faults. A copy whose chain tail is never
updated fails ``a_chain_tail`` at step 4, and a copy whose age matrix records
no older entry fails ``a_age_order`` at step 4.

Every property above is also written as concurrent SVA in the checker of the
unit, ``rfa_tracker_sva``, which keeps an allocation stamp per entry instead
of the matrix and checks all 64 entries. The environment assertions stay in
the twin ``rfa_tracker_formal_sva``.

rfa_cache_tags
--------------

The tag stage is proved at its full size of 64 sets and 4 ways, with one
symbolic way and a second symbolic way of the same set. The pipeline updates
(fills, read-outs, writes and scrub pins) and the tracker requests are free
inputs, with these assumptions, each asserted by the twin:

* a scrub pin is never set and cleared for one way in one cycle,
* a fill completes only in a PEND way,
* the tracker asks for a line only while no way of its set holds it in a state
  other than INV or REACQ.

Two more assumptions are not asserted by the twin, because the pipeline's
read-out sequence has not been checked against them: a read-out is accepted
only for a PEND, HELD or SNOOPED way, and a snoop or yield read-out reads a
way only once it is SNOOPED. If either is wrong, the proof leaves out traces
that the unit can take.

The wrapper
tracks the pins as seen from outside. A chain pin is taken by a lookup that
hits with allocation or by a miss, and dropped by the chain end or a yield
read-out. A fill pin lasts from the miss to the fill, and a scrub pin from its
set to its clear. A pin dropped in a cycle no longer protects the way from a
victim pick in that cycle, because the tag stage applies releases first.

* ``a_victim_no_fill_pin``, ``a_victim_no_scrub_pin``: a way with a fill or
  scrub pin is never picked for a miss.
* ``a_victim_own_line``: a way with a chain pin is picked only by a miss for
  its own line (the REACQ way after a snoop).
* ``a_victim_quarantine``: a quarantined way is picked only for the line it
  already holds.
* ``a_hit_same_cycle``: a lookup that hits and pins in the same cycle as a
  victim pick of the same way is for the line the victim pick installs, so a
  victim pick never takes a way that a lookup is pinning.
* ``a_pinned_flag``: every pin seen from outside shows in ``way_pinned``.
* ``a_one_way``: two valid ways of one set never hold the same tag.

The task is set to a depth of 6 but has never finished, so it is not part of
``make formal`` and nothing in this section is proved. Every run stopped in
cycle 2, the first cycle in which a pin can be held. Two runs with yices were
stopped after about 3 minutes there, and one with boolector after about 5
minutes. Earlier runs, with fewer assumptions, reached cycle 2 within a
minute and failed there, each time on an input sequence the pipeline does
not produce, which is how the assumptions above were found.

Not proved
----------

* The victim and pin rules of the tag stage. The rfa_cache_tags task has not
  finished, as described above. Its properties are checked only by the twin
  in simulation.
* Exclusive ownership at the write stage. The rule that no atomic issues to,
  or writes a row in, a way whose state is not VALID or HELD sits in the issue
  and write stages of rfa_cache, and no proof of rfa_cache was written. The
  write half is asserted in simulation by ``a_write_unique_granule0`` and
  ``a_write_unique_granule1`` in the checker of rfa_cache.
* Progress within a bound, for example that a held snoop is answered once
  the chain's budget of four operations is spent. No proof was written.
* Nothing about rfa_dedupe or rfa_cache_tags is proved without bound. The
  two units have no size parameters, so they run at full size, where the
  bounded runs are slow and the dedupe induction did not finish. A smaller
  build of each (fewer requesters and pool entries, fewer sets) would allow
  deeper and unbounded proofs. That needs size parameters that the units do
  not have yet.
* The tracker at its shipped size of 64 entries. The proof at 4 entries and
  two lines runs the same RTL with narrower indices, and the full size is
  checked only by the checker in simulation. The tracker's issue eligibility
  (cache limits, same-granule history, line and hold state) is free in the
  proof, so no property about it is proved.
* No task in ``make formal`` runs in cover mode. Only the tracker has a cover
  task, run by hand, so no other proof shows by a cover trace that its
  assumptions leave the followed events reachable. The fifo ``a_order`` proof
  was checked once against a copy of rfa_fifo with the head read from the
  write pointer, and it failed as it should.

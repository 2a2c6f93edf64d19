Formal proofs
=============

We check with SymbiYosys the properties that random simulation reaches least
often: nothing lost or duplicated in the sequence windows and the response
pool, same-line order in the tracker, exclusive ownership and the pins that
keep a way from being taken as a victim in the cache tag stage, and the flow
control of the FIFO and credit counter leaves. The two leaves, rfa_dedupe,
rfa_tracker and the tag stage are proved without bound at small sizes, and a
held snoop in rfa_coh is shown answered within its bound by bounded runs at
2 and 4 snoop slots.

Each proof lives in its own folder under ``formal/``. It holds one ``.sby``
file and one wrapper module, which instantiates the unit, constrains its
inputs to what the neighbouring units drive, and states the properties as
immediate assertions in a combinational block, because Yosys does not read
implications or sequences. Internal state is read through hierarchical
references. RAM read ports are cut (``cutpoint``), so read data is free and
no property depends on it. The rfa_dedupe and rfa_coh proofs keep their RAMs,
because the read data of the pool is what the replay property is about, and
because ``cutpoint t:$memrd_v2`` also cuts reads of register arrays that
Yosys turns into memories, such as the snoop slot states.

Every property is written again as concurrent SVA in a bound checker
named ``<unit>_formal_sva``, placed in ``rtl/sva/`` next to the unit's own
checker, so Verilator checks it in every simulation. Where a proof follows one
symbolic index, the twin keeps shadow state for every index, or walks one
index per cycle over all of them. Most assumptions that a proof makes about another unit are assertions in the
twin, and the sections below name the ones that are not.

Running
-------

``make formal`` finds its tasks in the ``.sby`` files under ``formal/`` and
runs them at most ``FORMAL_JOBS`` at a time (default ``JOBS``, the number of
cores), or on the job tokens of the calling make, longest time limit first.
Three tasks are left out of the list with their reasons in
``formal/formal.mk``: the bounded runs of the dedupe and tracker wrappers,
whose prove tasks check the same properties without a bound, and the
tracker cover task, which is run by hand. Each runs under the
time limit of its ``.sby`` file, which is wall-clock time, so on a machine
with few cores the tasks must not all share it at once. Work folders go to
``$(BUILD)/formal``. ``FORMAL_TASKS`` on the command line runs only the
tasks it names, each written as ``fifo/fifo.sby:depth2``. The target prints
one line per task with its status and wall time, and it fails unless every
status file reads PASS. A failed assertion, a time-out, an induction that
does not close, a missing tool, a ``.sby`` file that lists no task or a
missing status file all fail it.

A bounded task (mode ``bmc``) of depth N checks every trace of cycles 0 to
N-1, where cycle 0 is in reset. It says nothing about longer traces. A
``prove`` task is unbounded, by k-induction with smtbmc.

Twins in simulation
-------------------

The twins were linted with ``verilator --lint-only -Wall --assert`` and with
slang, each with its unit and all together with ``rfa_top``. They were also
run, added to the SVA file list, with the unit testbenches of rfa_fifo (15
tests), rfa_credit_cnt (6), rfa_tracker (7) and rfa_cache (17), and every
test passed with no assertion failure. The dedupe twin and the rfa_coh twin
run in every top-level bench, which builds with the SVA file list.

Results
-------

The times are wall-clock seconds on the 8-core build machine shared with
other jobs, so they vary between runs. The ``coh_bmc`` and ``coh_bmc4``
rows come from the ``.ci/run`` of 367d2dc, where every task of the list
passed beside the test run and the mutants. The two order rows and the
``tracker_prove`` row come from ``make formal`` with ``FORMAL_TASKS`` set to
those three tasks and the tracker cover task on b515c58, two at a time at a
load average near 7, and the other rows from one earlier ``make formal``
run.
Since the acquire queues, ``coh_bmc`` stops at depth 46 and both held-snoop
tasks have a limit of 1,800 s, because depth 50 ran past 1,800 s in an
earlier CI run. In an earlier ``.ci/run``, made with the earlier coh wrapper, every
task passed, and the longest were coh_bmc4 (341 s), tracker_prove
(111 s) and coh_bmc (97 s), all run side by side.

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
   * - dedupe_prove
     - 2 requesters, window 4, 4 entries
     - smtbmc yices
     - prove
     - 4
     - PASS
     - 163
   * - coh_bmc
     - 2 miss buffers, 2 snoop slots
     - abc bmc3
     - bmc
     - 46
     - PASS
     - 487
   * - coh_bmc4
     - 1 miss buffer, 4 snoop slots
     - abc bmc3
     - bmc
     - 70
     - PASS
     - 1,007
   * - coh_order_order2
     - 2 miss buffers, 2 snoop slots
     - abc bmc3
     - bmc
     - 20
     - PASS
     - 34
   * - coh_order_order4
     - 4 miss buffers, 2 snoop slots
     - abc bmc3
     - bmc
     - 16
     - PASS
     - 111
   * - tracker_prove
     - 4 entries, 2 lines
     - smtbmc yices
     - prove
     - 1
     - PASS
     - 43
   * - cache_tags_prove
     - 2 sets, 2 ways
     - smtbmc yices
     - prove
     - 4
     - PASS
     - 6
   * - cache_tags_cover
     - 2 sets, 2 ways
     - smtbmc yices
     - cover
     - 16
     - PASS
     - 6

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

The unit takes its requester count, window and pool size as parameters, and
the proof runs at 2 requesters, a window of 4 and 4 pool entries with a
reserve of 2, so the two requesters compete for the pool and the reserve
rule applies. Sequence numbers keep their full 8 bits. The proof
follows one symbolic (rid, seq). Its execution starts with the NEW commit and
ends when the cumulative ack releases the slot or rfa_resp cancels it, and
the wrapper keeps the pool entry reserved at the commit and the row written
at the capture. At this size every pool entry is checked in each step for
ownership. Replays are followed by a second symbolic value, a pool entry,
because a replay holds its entry after the ack has released the sequence.
The wrapper keeps that entry's (rid, seq) from its last commit and its row
from its capture.

Assumptions, each asserted by the twin or by the unit's own checker:

* ingress commits NEW only for a NEW class with ``dd_pool_ok`` and never on an
  ACK, and commits a replay only for a REPLAY class with room in the replay
  queue,
* rfa_resp captures or cancels only an in-flight slot, with the pool entry
  that slot owns, and never both for one slot in one cycle,
* a cancel of the followed sequence names the entry reserved for it.

Properties:

* ``a_new_once``: the followed (rid, seq) commits NEW only when it has no
  execution running, so it executes at most once until the ack releases it
  or a cancel (RETRY) undoes it.
* ``a_replay_data``, ``a_replay_owner``: a replay of the followed entry
  names the (rid, seq) of the entry's last commit, and at R2 it reads, from
  both pool copies, exactly the row written at that commit's capture. This
  holds when the ack has released the sequence and the sequence 8 later
  owns the slot.
* ``a_live_state``, ``a_captured_state``, ``a_state_legal``: an execution
  runs exactly while the sequence lies in its requester's window and its slot
  is not FREE, it has been captured exactly while the slot is DONE, and the
  slot never holds the unused encoding.
* ``a_live_entry``, ``a_entry_unique``: a running execution owns the entry
  reserved for it, and no other entry is owned by its (rid, slot) while the
  sequence is in the window.
* ``a_captured_row``, ``a_pool_row``, ``a_read_pipe``, ``a_read_stage1``: a
  captured row sits in both copies at its entry while the entry is not
  free, and the row read is the one in the RAM output register one cycle
  later.
* ``a_holds``, ``a_hold_refs``, ``a_i2_ref``, ``a_i3_ref``, ``a_queue_refs``,
  ``a_pool_live``, ``a_pool_orphan``: the hold count of every entry equals
  the number of replays in I2, I3 and the request queue that name it, a
  held entry is captured and not free, an orphan is held, and every replay
  that names the followed entry carries its (rid, seq).
* ``a_reserve``, ``a_offer_free``: a sequence other than its requester's
  base is admitted only while more than the reserve is free, and the entry
  offered for the next reservation is free.

The task is ``dedupe_prove`` in ``dedupe.sby``, k-induction at depth 4, and
it closes in about three minutes. The RAMs are not cut, so read data is what was
written. The proof stops at R2. From there the row is decoded by SECDED,
whose round trip the secded unit testbench checks at this width (131 data
bits), and it goes through the replay output FIFO, whose order the rfa_fifo
proof covers. The ``bmc`` task of the same file runs the same wrapper to
depth 12. It passed in 893 s and is not in ``make formal``.

Two copies of rfa_dedupe with a planted fault were run once. Classifying an
in-flight slot as NEW failed ``a_new_once`` in the base case at step 3, and
a replay owner match that ignores the slot failed ``a_read_stage1`` in the
induction step and in the depth-12 run at step 7. Both faults were planted
in the design before the replay holds. A copy of the current design in
which an ack frees a held entry at once fails ``a_holds`` in the induction
step.

The free count, that ``free_total`` (``free_count_reg`` with the entries
freed in the previous cycle that it has not yet taken) equals the number of
free entries, is not in the proof, because a release frees the entries of
every pair and only the followed pair is constrained. The twin checks it in
every simulation as ``a_free_count``, together with ``a_pool_total``, that
the free count plus the number of live pairs and orphan entries equals the
pool size, and
``a_cancel_entry`` for the cancel assumption. The twin also asserts
``a_live_in_window``, that a live pair's sequence lies in its window, which
makes its per-pair ``a_new_once`` the per-sequence property,
``a_replay_data`` on the decoded word at R2 for every pool entry, and
``a_replay_seq``, that every replay reads an entry last committed for its
own (rid, seq).

rfa_coh
-------

rfa_coh takes its miss-buffer and snoop-slot counts as parameters. Two
bounded tasks check the held-snoop bound, ``coh_bmc`` at 2 miss buffers and 2
snoop slots and ``coh_bmc4`` at the shipped 4 snoop slots with 1 miss buffer.
Both give each home channel 2 credits. One miss buffer is enough for the
4-slot task, because a held snoop meets the miss buffers only in the read-out
register, which takes a writeback read-out only while no snoop asks for one,
and in the fill wait, which is charged to the neighbours as described below.

The wrapper follows one symbolic snoop slot from the first cycle of its hold
(the tag stage answered CHAIN or PEND) until the slot is free again, after
its last response flit. The age of the hold counts only the cycles that
rfa_coh itself spends. Each wait on a neighbour has an allowance, and a cycle
in which the neighbour is later than that is charged to the neighbour and
does not age the hold.

.. list-table:: Allowances
   :header-rows: 1
   :widths: 20 60 20

   * - Neighbour
     - Wait
     - Cycles
   * - tracker
     - ``tr_hold_done`` of the followed hold after its hold request
     - 3
   * - cache
     - ``ca_rdo_ready`` for any read-out
     - 2
   * - cache
     - the followed slot's line after its read-out is taken
     - 3
   * - home node
     - an m_snprsp credit after the unit has run out
     - 3
   * - home node and cache
     - a miss buffer that was filling the followed way when the tag stage
       answered the snoop, while the read-out waits for it
     - 0

The wrapper keeps its own record of the miss buffers in the last row, taken
in the lookup cycle, so a buffer allocated on the way later excuses nothing.
Every other input is free, with these assumptions:

* a snoop arrives only while a snoop slot is free, and other snoops may
  arrive in every such cycle,
* the home node returns no snoop-response or ``m_hreq`` credit it is not
  owed, and sends on ``s_hgnt`` only with a credit,
* the cache takes a miss only after ``co_mb_ok`` and never in two cycles in
  a row, and returns a writeback line only for a read-out it took, in order
  (see the acquire order below).

The lines of allocations and the lines sent to snoop destinations are free.
The cache may send a line to any snoop destination in any cycle, and it may
allocate a miss buffer on the followed way while the snoop is held. The
design handles both:

* A snoop slot takes a line only after rfa_coh has seen the cache take its
  read-out, and only once. Any other line sent to a snoop destination is
  ignored.
* The fill wait of a slot covers only the miss buffers that were on its way
  in the cycle after its lookup. A buffer allocated on the way later does
  not hold the read-out back, so repeated allocations cannot keep the snoop
  read-out behind writeback read-outs.

Earlier versions of the wrapper assumed both cases away. Neither can be
reached through the ports of ``rfa_top``, so no top-level test covers them.
The tag stage never offers a PEND, HELD or SNOOPED way as a victim, and
rfa_cache_pseudo carries the destination of each read-out it takes down its
pipeline and returns one line to it. The proof without the assumptions is
the check for both.

Properties:

* ``a_hold_answered``: the followed snoop is answered, and its slot is free
  again, before its age exceeds the bound of the task.
* ``a_line_after_readout``: the followed slot leaves its read-out state only
  with a line for its own read-out, which the cache took and has not yet
  answered.

Both tasks build rfa_coh with ``WB_WAIT_LIMIT`` of 4 in place of the shipped
64, so that a writeback read-out's turn after snoop read-outs falls inside
their depth, and each bound includes one such turn.

.. list-table:: Held-snoop bound
   :header-rows: 1
   :widths: 16 28 10 10 20 16

   * - Task
     - Size
     - Bound
     - Depth
     - Holds followed to the bound
     - Time (s)
   * - coh_bmc
     - 2 miss buffers, 2 snoop slots
     - 33
     - 46
     - starting by cycle 11
     - 161
   * - coh_bmc4
     - 1 miss buffer, 4 snoop slots
     - 58
     - 70
     - starting by cycle 10
     - 229

A hold cannot start before cycle 5, because the tag stage answers a snoop
one cycle after it is presented, and a run of depth N follows a hold with
bound B to its end only if the hold starts by cycle N - B - 2. Holds that
start later, after a longer history of other snoops, are not checked to
their end. With a bound of 28 the 2-slot task failed at step 41, also on
the wrapper without the cache assumptions, and with a bound of 53 the
4-slot task failed at step 68 on the earlier wrapper. Both runs were made
before the snoop result was registered and were not repeated, so the two
bounds are known to hold but not known to be the worst case on this
revision.

The acquire order has its own wrapper, ``rfa_coh_order_formal``, in
``formal/coh/coh_order.sby``, with the tasks ``coh_order_order2`` at 2 miss
buffers and ``coh_order_order4`` at 4, both with 2 snoop slots and the
shipped 4 ``m_hreq`` credits. The home returns each ``m_hreq`` credit in the
cycle after its flit and sends on ``s_hgnt`` only with a credit, and the
cache takes a miss only after ``co_mb_ok`` and returns a writeback line only
for a read-out it took, in order. Every other input is free. Flit data and
all but the two low line bits are tied to zero at the unit's ports, because
no property reads them, which removes the registers that carry them.
The wrapper keeps a matrix of which buffer entered its state before which,
and asserts:

* ``a_acquire_in_class_order``: an acquire leaves only when no buffer of its
  class (ACQ or RESEND) that entered it earlier still waits, and a buffer
  sent in the cycle of its allocation passes no waiting first acquire,
* ``a_first_after_resends``: no first acquire leaves while a resend waits,
* ``a_resend_within_bound``: a credited ACQUIRE_UNIQUE is on ``m_hreq``
  within 9 cycles of its CREDIT_GRANT on ``s_hgnt``, the worst case derived
  in the interface specification (Response bound), which is tighter than the
  specification's ``R`` of 16,
* ``a_resend_before_writeback``, ``a_message_not_held``,
  ``a_free_owed_bounded`` and ``a_backlog_bounded`` for the rules behind
  them.

Both tasks are bounded, at depth 20 and 16, so they check resends whose
CREDIT_GRANT arrives by cycle 10 and 6. A copy of rfa_coh_mb that serves the
first-acquire queue ahead of the resend queue fails ``a_first_after_resends``
at step 9 of the 2-buffer task. The twins are ``a_acquire_in_class_order``
(rfa_coh_mb_sva), which stamps every buffer with the cycle it entered its
class, and ``a_resend_within_bound`` (rfa_coh_sva), which asserts the
specification's ``R`` of 16 in every top-level bench and does not count
cycles in which the home holds back an ``m_hreq`` credit.

The order wrapper also asserts ``a_first_passed_once``. A first acquire seen at
the head of its queue stays there, behind any resends, until a first
acquire commits, and at most one writeback start, direct or from the RAM,
may pass it in that time. A copy of rfa_coh_wb without the strict turns of
first acquires and writeback starts, a deliberate test bug outside the
product, fails it at step 16 of ``coh_order_order2`` and step 15 of
``coh_order_order4``. The trace shows an owed RAM start pass the head, a
resend go out, and then a direct writeback start before the first acquire.
Both tasks pass with the turns (Results). The twin is
``a_first_passed_once`` of rfa_coh_wb_sva, which is asserted for any credit
timing in every bench that builds rfa_coh.

The wait of a first acquire at the head of its queue (microarchitecture
note, Requests on m_hreq) comes from bounded runs (abc bmc3) of rfa_coh_wb
alone. Their wrapper has 4 writeback slots and a home that returns every
``m_hreq`` credit in the cycle after its flit. The acquire and resend queues
are free counters, and allocations, yields, read-out returns, WB_ACKs and
snoop reads of the RAM are free within the unit's handshakes. The smallest
bound that held was ``6 + 3r`` cycles at 3 credits and ``6 + 2r`` at 4 and at
8, with ``r`` resends sent meanwhile, at depths of 32 to 45 and up to 3 or 4
resends. The same runs showed that the wait left from any cycle of the wait
keeps that form, and that at most one start passes the acquire. At 4
credits the wrapper found a second start passing a first acquire at step 13
on the RTL without the turns. These 3-, 4- and 8-credit runs were scratch
runs outside the repository. Their wrapper is not in the tree, and they are
not part of ``make formal``. No ``coh_order`` task runs at 3 or 8 credits,
and no credit count above 8 was run.

The wrapper of ``coh_bmc`` and ``coh_bmc4`` got the same cache assumptions
when the acquire queues came in. With an acknowledge that found no free
buffer, or a writeback line for a slot that asked for none, a queue held a
buffer twice and the followed snoop waited for a fill that never came
(``coh_bmc`` failed at step 36). The checker of rfa_coh asserts both rules in
simulation (``a_alloc_after_ok``, and ``a_rdo_line_expected`` in the checker
of rfa_coh_wb). Its home now sends on ``s_hgnt`` only with a credit and
returns no ``m_hreq`` credit it is not owed, flit data and all but three
line bits are tied to zero at the unit's ports, and ``coh_bmc`` got the 900 s
limit of ``coh_bmc4``. Without the ties and the credit assumptions
``coh_bmc`` passed step 47 after 380 s and timed out in step 48 on the shared
machine. With them the two tasks passed in 880 s and 849 s, close to their
900 s limit, against 97 s and 341 s in the last ``.ci/run`` before the
acquire queues. In the next ``.ci/run`` ``coh_bmc`` took 1,619 s to pass
step 48 and timed out at 1,800 s, so it now stops at depth 46 (487 s in the
``.ci/run`` of 367d2dc) and both tasks have a limit of 1,800 s.

Neither bound is proved without a depth limit. An unbounded run with
``abc pdr`` on an earlier form of the 2-slot wrapper, which assumed the
allowances instead of charging them, had not converged after 14 minutes, and
no induction invariants have been written. The 4-slot task stops at depth 70
because each further step costs more than the one before. A run with a bound
of 60 took about 300 s to pass step 77, and step 78 had not finished five
minutes later. On the shared build machine the 4-slot task has taken up to
442 s to pass step 69, and 1,007 s with the acquire queues, so its time
limit is 1,800 s. The
times in the table are from runs of the two tasks side by side on that
machine while other jobs ran.

Two copies of rfa_coh with a planted fault were run against ``coh_bmc``. A
snoop slot that takes any line sent to its destination, as the RTL did
before, fails ``a_line_after_readout`` at step 4. A fill wait that covers
every miss buffer on the slot's way, as before, fails ``a_hold_answered`` at
step 34, because the wrapper lets miss buffers be allocated on the followed
way while the snoop waits.

The snoop-response sender, the read-out register and the writeback-slot read
pick among the snoop slots round-robin, starting after the slot served last.
With the earlier lowest-slot pick the property held only while the wrapper
allowed at most 2 other snoops during the hold. Without that limit, the
followed slot 1 waited with its answer ready while snoops that miss kept
arriving in slot 0 and the home node returned each credit while slot 0 was
ready to answer, and the wrapper of that time, run against that RTL, failed
with a bound of 40 at step 46. A copy of rfa_coh_snp in which only the
m_snprsp sender goes back to the lowest-slot pick fails ``coh_bmc4`` at step
60.
``top_snoop_fair::test_held_snoop_beside_miss_stream`` drives that stimulus at full
size and checks the held answer against ``T``.

The twin, ``rfa_coh_formal_sva``, follows every hold of every snoop slot in
simulation at full size, with the same allowances and the same charging, and
asserts a bound of 54 cycles and ``a_line_after_readout``
for every slot. ``c_hold_judged`` covers a hold followed to its end. The twin
still asserts the two cache cases that the proof no longer assumes, a line
sent to a snoop slot without a taken read-out (``a_rdo_data_due``, with
``a_rdo_snoop_dest`` for a destination that names no slot) and a miss buffer
allocated on a held way
(``a_no_fill_while_held``), so simulation shows it if the cache ever does
either. It charges fill waits through the slot's own fill wait, which names
the same miss buffers as the proof's record while ``a_no_fill_while_held``
holds. The checker of rfa_coh_snp asserts the snoop-slot assumption
(``a_slot_for_snoop``), and the checker of the credit counter asserts the
credit assumption (``a_no_overflow``).

An earlier twin dropped a hold from the check as soon as a neighbour broke
its allowance, and so it never judged a hold in any bench. At full size the
tracker reports the end of a hold only after the chain's budget of up to four
operations has gone through the pipeline, which takes more than 3 cycles,
and the line of a snoop read-out often comes back later than 3 cycles. Once
the read-out is taken, a miss buffer that acquires the line again may fill
the same way while the slot still waits to send its answer, and the earlier
twin counted that as a fill wait and dropped the hold as well. With the
waits charged instead, the twin judged every hold in top_basic, top_hold and
top_snoop_fair, and the largest age seen was 14 cycles. top_snoop holds no
snoop.

A first version of the twin followed every hold without a fill wait and
asserted the ``T = 2L + 64`` of one ownership in the specification's
response bound (304 cycles at ``L = 120``). It failed in
``top_cases::test_dr11_stream_with_bank_conflicts``, where all four snoop
slots were held at once and slot 1 (set 44, way 0) waited more than 300
cycles for ``tr_hold_done``. We logged the tracker and the issue stage in
that test. Each held chain has one operation left, a 64-bit ADD on bank 0 of
its line and the first operation on its granule, so it needs a read of bank 0
two cycles after issue. The one-word stream writes bank 0 in every cycle, and
its operations skip the read, so the reservation register holds a bank 0
write in every slot and ``ca_rd_ok[0]`` stays low for as long as the stream
runs (about 1,280 cycles in that test). The held heads never raise an issue
request, and the stream is picked in nearly every cycle. The bank claim of a
blocked access covered fills and read-outs only, so the oldest blocked
atomic never got its read slot, and the 64 cycles that the specification
gives the held operations were not met there. The twin charges that wait to
the tracker, so it did not fail in that test. The RTL now holds the banks of
the oldest ready head that the bank slots keep back (design review RT3), and
``a_blocked_head_issues`` bounds that wait in simulation.

rfa_tracker
-----------

The tracker takes its entry count as the parameter ``NUM_ENTRY``, and the
chain slots, the age matrix and every entry index follow it. We prove it with
4 entries, and the wrapper lets a lookup name only two lines. That is the
smallest build in which requests to one line queue behind each other while
another line runs beside them. The task ``prove`` is unbounded, by
k-induction of depth 1, and took 43 s on b515c58.

The wrapper keeps its own record of every entry: whether it still waits to
issue, the line it was allocated for, and the allocation order of all
entries as a 4 x 4 matrix (``prior_reg``). Cache lookup records, cache
events, holds, timeouts, frees and the miss acknowledge are free inputs, with
these assumptions, each asserted by the twin:

* ingress admits a request in I2 (``lk_admit``) only with ``tr_alloc_ok``,
  or with ``tr_alloc_two_ok`` when the request ahead is allocated in that
  cycle, and allocates in I3 exactly the request it admitted,
* the cache acknowledges only a miss that was shown and not new in the
  cycle before, never in two cycles in a row, and names the set of that
  miss's line,
* rfa_resp frees an entry through ``rs_free_valid`` only once, after it has issued,
  and never in the cycle its timeout RETRY is taken,
* no two valid chains that hold a way hold the same (set, way), and the
  lookup record of a chain started in I3 names a way that no valid chain
  holds, in the set of its line.

The two first assumptions state the request stage and miss handshake of the
timing redesign, as the microarchitecture note gives them under Request stage
(I1 to I3) and Miss handshake. They replace the earlier ones for an
allocation in I2 and an acknowledge in the cycle of the presentation.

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
The twin asserts ``a_chain_way_unique`` and ``a_lookup_way_free``, so
simulation will show it if another path leads there. The tracker reads a
lookup record only for a chain it starts in I3, so only that record is
constrained. The earlier stage read the lookup of I1, and its twin needed an
allowance for lookups without allocation, which no longer arise.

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
  of them, and of its waiting entries only the tail has its tail flag
  (``en_tail_reg``) set.
* ``a_chain_links``: every waiting entry other than the tail links to the
  next younger waiting entry of its chain. With the head and tail rules, the
  links form one list without cycles from the head to the tail, and the list
  holds every waiting entry of the chain.
* ``a_chain_counts``: the queued and live counts of a chain equal its waiting
  and valid entries.
* ``a_lookup_chain_live``: a lookup carried into I2 that hit a chain that is
  still valid names a chain of its line. Otherwise no valid chain holds its
  line, so a request whose chain ended while it was in I1 can start one.
* ``a_join_live_chain``: the entry allocated in I3 is free, a chain it joins
  is valid and holds its line, and a chain it starts is free while no valid
  chain holds the line.
* ``a_room_flags``: ``tr_alloc_ok`` and ``tr_alloc_two_ok`` equal one and two
  free entries and chain slots, and the entry and chain slot offered to the
  next allocation are free.
* ``a_miss_ack_needs_line``: an acknowledge names the chain shown in the
  cycle before, which still asks for a line.
* ``a_fill_chain_kept``: a chain that waits for its fill is never released,
  also when a miss timeout has answered every entry RETRY, so a snoop on its
  acquire still finds the chain.
* ``a_end_wait_bounded``: a chain that is a candidate for the chain end is
  passed over at most ``N - 1`` times in a row, 3 at 4 entries.
* ``a_end_wait_order``: a chain passed over ``p`` times in a row lies ``d``
  slots after the last ended chain, counted upwards with wrap, and
  ``p + d`` is at most ``N - 1``. Every pass moves the last end towards the
  chain, so this invariant makes the pass bound inductive.
* ``a_entry_flags``, ``a_miss_shown``, ``a_age_order``, ``a_prior_order``:
  the lemmas that make the induction close. The wrapper's record of waiting
  entries equals ``en_queued``, and the head, timeout-RETRY and issued flags
  agree. The miss shown asks for a line and has live entries, and
  ``tr_miss_new`` says whether it differs from the one shown before. The
  age matrix orders every two valid entries as they were allocated, and the
  wrapper's own order is a strict total order.

Two more tasks run the same wrapper and are not part of ``make formal``. The
task ``cover`` runs to a depth of 14 and shows that the assumptions leave
the interesting cases reachable: a timeout that removes a waiting entry
(step 3), an allocation that joins the chain started one cycle before (step
4), an issue while a younger entry of the same line waits (step 5), all four
entries valid and an acknowledged miss (step 7), and an end pick that wraps
past the last ended chain while another chain waits (``c_end_wrap``, step
12), which needs the depth of 14. It passed in 8 s on b515c58. The task
``bmc`` runs to a depth of 8. It
was used on an earlier revision to check that the proof sees planted faults
(a chain tail never updated, an age matrix that records no older entry).

A scratch copy of rfa_tracker_end with the lowest-first end pick, a
deliberate test bug outside the product, fails the induction of ``prove``
on ``a_end_wait_order`` (status UNKNOWN). The ``bmc`` task finds no trace on
it, because three passes at 4 entries need more than 8 steps.

Every property above other than ``a_end_wait_order``, which only serves the
induction, is also written as concurrent SVA in the checker of the unit,
``rfa_tracker_sva``, which keeps an allocation stamp per entry instead
of the matrix and checks all 64 entries. The environment assertions, the room
flags and the acknowledge rule stay in the twin ``rfa_tracker_formal_sva``.

rfa_cache_tags
--------------

The tag stage is proved at 2 sets of 2 ways (``NUM_SET`` and ``NUM_WAY`` of
the wrapper), by k-induction of depth 4. Lines differ only in their set bit
and one tag bit, so four lines compete for the two sets. The wrapper follows
one symbolic way and a second way of the same set, both held by assumption.
The pipeline updates (fills, read-outs, writes and scrub pins), the lookup and
its ``lk_alloc``, and the tracker requests including ``tr_miss_new`` are free
inputs, with these assumptions, each on the way state that the tag stage
gives the pipeline (the state registers with the update records applied):

* a scrub pin is never set and cleared for one way in one cycle,
* a fill completes only in a PEND way,
* the tracker asks for a line only while no way of its set holds it in a
  state other than INV or REACQ, or in the cycle after its acknowledge,
* a read-out is accepted only for a PEND, HELD or SNOOPED way that has no
  scrub in flight (no scrub pin and no scrub pin set record),
* a snoop or yield read-out reads a way only once it is SNOOPED,
* a scrub starts only on a VALID way that is not pinned,
* a bit of ``er_quarantine`` never clears, except in the first cycle after
  reset,
* a scrub never starts on the set of the miss shown in its cycle,
* a miss shown without ``tr_miss_new`` was shown in the cycle before, for the
  same set,
* a bit of ``er_quarantine`` is set only in the cycle after ``ca_qrt_valid``
  names its way.

The first three are asserted by the twin, the fill and tracker assumptions
on the state registers rather than on the state with the records applied.
The next three are asserted by
``rfa_cache_env_sva``, which is bound in ``rfa_top`` only, because the unit
testbench of rfa_cache reads lines back with read-outs of VALID ways. The
second half of the tracker assumption and the scrub pin set record in the
read-out assumption come with the registered update records and the
registered acknowledge, and both only widen what the environment may do.

The quarantine assumption is needed because an open eviction yield keeps its
way out of the victim pick only while the way stays quarantined. rfa_err
never clears a bit before reset (interface specification, Quarantine), and
``a_quarantine_sticky`` of rfa_err asserts this in the top-level benches. The
unit bench has no rfa_err, so no checker asserts it there, and its stand-in
map only sets bits. The twin does not assert it either.

The last three carry the proof that the victim pick needs no veto for a
quarantined way, a scrub start or a read-out accept of its cycle or the one
before, or a yield take of its cycle. They are asserted in the top-level
benches by ``rfa_cache_env_sva`` (``a_scrub_not_on_miss_set``,
``a_miss_shown_before`` and ``a_quarantine_requested``), from rfa_cache_issue,
the tracker and rfa_err in turn. Without the scrub rule the induction step
fails on ``a_victim_not_on_scrub_start``. Without either of the other two the
base case fails on ``a_victim_quarantine``: a map bit that rises with no
request, or a pick in the first cycle after reset, when the candidate
registers still hold their reset value.

A way holds its line Unique only in VALID and HELD, and only those states
let an atomic issue to the way or write it. A way is taken from its line by a
snoop that finds no chain (IDLE), an accepted read-out of a way that is not
PEND (snoop or yield), the read-out itself, or a victim pick. The wrapper keeps
its own copy of the pins from the update ports of the cycle before and the
decisions of the cycle, as the tag stage applies them.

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
  scrub pin, or with a scrub starting in the cycle, is never picked for a
  miss.
* ``a_victim_own_line``: a way with a chain pin is picked only by a miss for
  its own line (the REACQ way after a snoop).
* ``a_victim_quarantine``: a quarantined way is picked only for the line it
  already holds.
* ``a_victim_not_on_lookup``: the way of an allocated I3 lookup record is
  picked only as the line's own REACQ way.
* ``a_snoop_sees_new_pin``: a snoop match on the way pinned in I3 reports
  CHAIN.
* ``a_ack_spacing``: no acknowledge in the cycle after one, and none while
  ``tr_miss_new``.
* ``a_pinned_flag``: every pin seen from outside shows in ``way_pinned``.
* ``a_one_way``: two valid ways of one set never hold the same tag.
* ``a_one_take``: an IDLE or CHAIN snoop match and a victim pick never name
  one way in one cycle.
* ``a_victim_not_held``: a victim pick takes only an INV, VALID or REACQ way.
* ``a_freed_way_held_back``: a way whose yield read-out record is applied in
  a cycle is not acknowledged to a miss in that cycle.
* ``a_victim_not_quarantine_due``: no victim pick names a way in the cycle its
  quarantine request is presented (``ca_qrt_valid``) or in the cycle before.
* ``a_rdo_record_not_on_usable``, ``a_yield_take_not_on_usable``: a read-out
  accept record, or a yield taken in the cycle, never names the candidate of
  a usable set while a miss of the set could be acknowledged.
* ``a_victim_not_on_accept``, ``a_victim_not_on_yield_take``,
  ``a_victim_not_on_scrub_start``, ``a_victim_not_quarantined``: a pick that
  takes the candidate (not the line's own REACQ way) never takes a way named
  by a read-out accept or its record, a yield take of the cycle, a scrub
  start or its record, or ``er_quarantine``. The pick has no veto for any of
  these. The checker of rfa_cache asserts the same in every bench
  (``a_pick_not_on_accept``, ``a_pick_not_on_yield_take``,
  ``a_pick_not_on_scrub_start``, ``a_pick_not_quarantined``).
* ``a_victim_line_out``: with an acknowledge, ``ca_vic_valid`` is high
  exactly when the picked way was VALID in its corrected state.
* ``a_keep_not_on_pick``: while a yield is open or opens, no victim pick takes
  the way whose keep flag is loaded as kept. Its concurrent form is in the
  checker of rfa_cache, not in the twin.

The induction closes with these invariants, each proved with the rest: the
pins kept by the wrapper equal the unit's own (a chain end one cycle after a
yield read-out of its way drops no pin in either), a fill pin is held exactly
while the way is PEND, a scrub pin only while it is VALID or HELD, a chain pin
never on an INV way (``a_pin_not_on_empty_way``), every way that is not INV
holds the tag of the line its last victim pick installed, a read-out read
record names a SNOOPED way, a yield take record a VALID or HELD way, a fill
done record a PEND way, the registered candidate of a usable set is an
INV, VALID or REACQ way without pins, and the way of an open eviction yield
was quarantined in the cycle before (``a_evict_yield_quarantined``, which has
no simulation form because it reads the wrapper's copy of the map). The
record and candidate invariants have no simulation form either. The cover
task reaches, for the followed way, a snoop take, a yield read-out, a victim
pick of a VALID way, a pick of the line's own REACQ way, a refill of a taken
way and a snoop on a way pinned in I3. It also reaches a miss on the
registered candidate in the cycle after a snoop took it
(``c_pick_after_snoop_take``), under the scan pointer
(``c_pick_under_scan``) and in the cycle after a pick
(``c_pick_after_pick``), and a pick in a cycle in which the keep flag is
loaded as kept for an open or opening yield (``c_pick_beside_kept_yield``).

Both tasks passed in about 6 s each on the registered tag stage. With the
vetoes above removed from the pick, they passed in 28 s and 37 s on a loaded
machine. While the
proof was brought up, its induction step failed on three same-cycle meetings
that the plan had left open, each now handled in the RTL: a snoop match in the cycle a scrub
starts on its way left the way SNOOPED with a scrub pin (the match now counts
the scrub), a yield taken in the cycle of an IDLE snoop match made a SNOOPED
way HELD (the match now counts the yield), and a yield take of a way whose
quarantine bit dropped met a victim pick (the pick now gives way to a yield
of its cycle). The last needs a quarantine bit that clears, which rfa_err
never does, and the quarantine assumption now leaves it out of the proof.
The veto is kept in the RTL. The runs at 2 sets of 4 ways and 4 sets of 4
ways were not repeated on this tag stage.

Both tasks also pass on the tag stage whose keep flag is taken before the
victim pick (``make formal``, tasks cache_tags_prove and cache_tags_cover).
The first form of ``a_keep_not_on_pick`` also checked the flag while no yield
was open, when it reads a stale yield index, and its induction did not close
until the assertion was limited to an open or opening yield and
``a_evict_yield_quarantined`` was added.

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
  is asserted in simulation only (``a_write_unique_granule0`` and
  ``a_write_unique_granule1`` in the checker of rfa_cache).
* The acquire order, the resend bound and the single pass of a first
  acquire in rfa_coh are shown by bounded runs only, to depth 20 at 2 miss
  buffers and 16 at 4, so only resends whose CREDIT_GRANT arrives early in a
  run are followed to the bound. The wait of a first acquire at the head
  rests on scratch bounded runs outside the repository. The writeback wait
  ``W`` of the interface specification is derived and not checked by any
  proof or test.
* Progress within a bound is proved without a depth limit only for the
  chain end pick of the tracker, at 4 entries. It is shown for a held snoop
  in rfa_coh by bounded runs, and only for the cycles that rfa_coh itself
  spends. The waits
  of the tracker, the cache and the home node beyond their allowances, and
  the fill of a held way on an outstanding acquire, are charged to those
  units, and no proof bounds them.
* The tracker at its shipped size of 64 entries. The proof at 4 entries and
  two lines runs the same RTL with narrower indices, and the full size is
  checked only by the checker in simulation. The tracker's issue eligibility
  (cache limits, same-granule history, line and hold state) is free in the
  proof, so no property about it is proved.
* Only the cache_tags proof has a cover task in ``make formal``. The tracker
  has a cover task run by hand, and no other proof shows by a cover trace
  that its assumptions leave the followed events reachable. The fifo ``a_order`` proof
  was checked once against a copy of rfa_fifo with the head read from the
  write pointer, and it failed as it should.

Microarchitecture
=================

This note fixes what passes between the ten units of ``rfa_top``: the
signals, the cycle in which each is valid, and who owns which state. Unit
internals are left to each unit. The port-level behaviour is specified in the
interface specification, and this note never overrides it.

Every signal below is named from the point of view of the unit that drives
it, with a prefix naming the path (``lk_`` for the line lookup, ``al_`` for
allocation, ``is_`` for issue, and so on). A signal marked *comb* is valid in
the same cycle it is computed and may be used combinationally by the
receiver. Every other signal is a register output.

Instance names in ``rfa_top`` are ``u_ingress``, ``u_dedupe``, ``u_tracker``,
``u_cache``, ``u_alu``, ``u_coh``, ``u_sync``, ``u_resp``, ``u_err`` and
``u_regs``.

Stage numbering
---------------

Cycle 0 is the cycle in which ``s_req`` presents a flit. The stages of an
uncontended hit are:

=====  =========  ===============================================================
stage  unit       work
=====  =========  ===============================================================
I0     ingress    flit captured in the head register (FIFO bypassed when empty)
I1     ingress    decode from the head register. Dedupe applies the ack and
                  registers its answer, the tracker and the cache register
                  their lookups.
I2     ingress    admission from registers, decision registered
I3     ingress    allocation, barrier operation, dedupe commit and ``lk_alloc``
                  driven from registers. Entry and operands written, chain pin
                  set.
S3     tracker    pick (oldest eligible ready head)
S4     cache      issue register, bank reservation, operand RAM read starts
S5     cache      data SRAM read presented (skipped when forwarding)
S6     cache      SRAM read in flight, operand read data
S7     cache      SECDED correct, write-history forwarding, operands arrive
S8     alu        integer stage one (low half), FP stage one
S9     alu        integer stage two (high half)
S10    cache      integer write, completion to rfa_resp
S11    resp       pool capture, m_rsp flit registered out
=====  =========  ===============================================================

The S stages keep the names they had when the request stage ended in I2, so
for an uncontended hit stage Sn falls in cycle n + 1. The response flit is
on ``m_rsp`` in cycle 13.

FADD runs four ALU stages (S8 to S11), writes in S12 and completes in S12.
CAS128 is an integer-class operation on two granules (banks ``b`` and
``b+1``, ``b`` even).

Every decision of the request stage reads registers. A request one or two
cycles behind another sees the other's outcome through a compare with a
stage register or a bypass of the commit of the cycle, as given under
Request stage (I1 to I3).

Ownership of state
------------------

=====================================  ==========
state                                  owner
=====================================  ==========
input FIFO, s_req credits, SYNC        rfa_ingress
count, request stage registers,
immediate queue
window base and slot states, pool      rfa_dedupe
owners, both pool RAM copies
entries, line CAM, chains, age         rfa_tracker
matrix, operand RAM, hold budgets
tags, way state, pins, data banks,     rfa_cache
reservation shift register, write
history, scrub pointer
miss buffers, writeback slots, snoop   rfa_coh
slots, m_hreq credits, timeouts
completion queue, m_rsp credits,       rfa_resp
m_rsp SYNC
barrier table, monitors, wake          rfa_sync
vector, m_evt credits, m_evt SYNC
counters, logs, quarantine map, irq    rfa_err
configuration registers                rfa_regs
=====================================  ==========

Tag states
----------

Each way holds a 40-bit tag, a state, a dirty bit and three pin bits (chain,
fill, scrub). The snoop pin is the state ``SNOOPED``.

=========  ===================================================================
state      meaning
=========  ===================================================================
INV        empty, usable as a victim unless pinned or quarantined
PEND       tag written for an acquire, fill due, fill pin set
VALID      line held Unique, atomics may run
HELD       VALID under a snoop or yield hold, the chain runs out its budget
SNOOPED    line being read out for a snoop or yield, no new atomic may start
REACQ      line lost with its chain still queued, way kept with its tag
=========  ===================================================================

A way is pinned while its chain pin, fill pin or scrub pin is set, or while
it is SNOOPED. The chain pin is set by an allocating lookup that hits the
way, and cleared by ``tr_chain_end``. A set and a clear in one cycle leave it
set.

A victim candidate is an INV, VALID or REACQ way that is neither pinned nor
quarantined. A PEND, HELD or SNOOPED way is never a candidate, whatever its
pins, so a chain that ends while its way is under a hold leaves the way out
of the pick until the read-out. An empty way (INV, or REACQ without a chain)
is taken first, then the least recently used.

Same-set decisions of one cycle take effect in this order, and each later
one sees the result of the earlier: the pipeline updates (chain ends,
writes, scrub pins, read-outs, yield takes and, last, fill completion), the
snoop match, the request lookup and the victim pick. The tag-stage pipeline
below says how this order is kept without the three decisions reading each
other.

Cache modules
-------------

rfa_cache is split along its stages. It keeps the atomic pipeline registers
(S5 to S12), the bank ports and the data banks, so the banks stay at
``u_cache.gen_bank[b]``.

=================  ============================================================
module             contents
=================  ============================================================
rfa_cache          pipeline wiring, miss-buffer allocation registers, data banks
rfa_cache_stages   atomic stage registers S5 to S9, in-flight way check for
                   read-outs and scrub
rfa_cache_port     bank port choice for the S5 read, fill, scrub rewrite and ALU
                   write, read tracking to S7
rfa_cache_done     write event, completion and event outputs of S10 and S12, the
                   MON_ARM hold
rfa_cache_tags     tags, way states, pins, next state, replacement tree, hold arm
rfa_cache_view     pipeline updates of the cycle applied to every way
rfa_cache_match    snoop match and request lookup, inside the tag stage
rfa_cache_victim   victim candidate of each set and the victim pick
rfa_cache_yield    set-pressure yield and quarantine scan, inside the tag stage
rfa_cache_issue    bank-slot reservations, issue limits, pseudo-operation choice
rfa_cache_pseudo   fill, read-out and scrub stages (pick to S8), read-out return
rfa_cache_correct  S7 correction, write-history forwarding, SRAM error report
=================  ============================================================

The tag-stage modules and rfa_cache_issue take ``NUM_SET`` and ``NUM_WAY``
(powers of two, at least 2), with the shipped 64 and 4 as defaults, and
derive every width from them. The replacement tree then has ``NUM_WAY`` - 1
bits per set. The tag-stage proof builds them at 2 sets of 2 ways. rfa_cache
takes ``NUM_SET`` and passes it down, so the layout flow can build it with
fewer sets. Its bound checker assumes the shipped size.

The quarantine scan counts the way it asked for in the previous cycle as
quarantined, because rfa_err shows a taken request in ``er_quarantine`` one
cycle later. Without this, two ways of one set that come up in consecutive
cycles would both be asked for, and rfa_err would have to refuse the second.

The following arrays stay in flops rather than behind the RAM wrappers:

* tags (256 x 40 bits), because a lookup, a snoop match and a victim pick
  compare every way of three sets in one cycle, and the hit path has no room
  for the two-cycle read of the wrapper,
* way states and the per-way pin, dirty, victim-dirty, read-out-due,
  uncorrectable-seen (``poison_reg``, set only by an uncorrectable read, never
  by poison from the grant), yield and snoop-wait bits (256 x 12 bits) and the
  replacement trees (64 x 3 bits), because the usable-set flags, the victim
  pick, the scrub and the yield checks read many ways in every cycle,
* the fill beat in the pseudo pipeline (three stages of 256 bits), the scrub
  rows of S8 (520 bits) and the write history (two results of 128 bits),
  because they are pipeline registers, each read in the cycle after it is
  written.

Tag-stage pipeline
~~~~~~~~~~~~~~~~~~

Every tag decision of a cycle is still taken in that cycle (DR2), but no
decision reads the result of another. In the earlier RTL the snoop match,
the victim pick and the lookup each brought their set forward through the
decisions ahead of them, so ``co_snp_line`` reached ``ca_lk_state`` through
all three. rfa_cache missed its port-to-port budget by 505.6 ps on that path
(``make synth SYN_DESIGN=rfa_cache``), and we aim for about 235 ps of setup
margin at full size.

The stage works in three layers:

* Each way applies the pipeline updates of the cycle that name it, in the
  order given under tag states. We call the result the cycle view. No
  update port depends on a tag decision of the same cycle, so the cycle
  view is computed once for every way (rfa_cache_view), before any
  decision.
* The snoop match and the request lookup read the four ways of their own
  set from the cycle view, side by side (rfa_cache_match). The victim pick
  (rfa_cache_victim) selects the candidate way that each set registered in
  the previous cycle, by the set of ``tr_miss_line``. Only the search for
  the miss line's own REACQ way compares tags in the pick cycle.
* Each way applies the decisions that name it, in the order snoop match,
  lookup pin, victim pick, to form its next state. From the next state
  every set chooses its candidate for the following cycle (an empty way
  first, then the replacement tree) and its ``ca_set_usable`` flag. This
  layer ends in registers.

Where two decisions, or a decision and an update, name one way, the rules
below decide which result stands:

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Meeting
     - Rule
     - Cost
   * - snoop match and request lookup
     - One line sits in at most one way of its set, so they name one way
       exactly when ``co_snp_line`` equals ``lk_line``. The lookup then folds
       in the snoop's result, which it computes from its own copy of the
       way: ``ca_lk_state`` is SNOOPED after an IDLE match, HELD after a
       CHAIN match, and unchanged otherwise. The pin is applied after the
       snoop's state write, as before.
     - none
   * - snoop match and victim pick
     - The snoop wins. If an IDLE or CHAIN match names the candidate,
       ``ca_miss_ack`` stays low and the tracker asks again in the next
       cycle, when the way is SNOOPED or HELD and no longer a candidate.
     - one cycle on that miss
   * - request lookup and victim pick
     - An allocating hit wins. If it names the candidate and its line is not
       the miss line, ``ca_miss_ack`` stays low. In the next cycle the way
       carries the chain pin and the set has chosen another candidate. A hit
       without allocation pins nothing, and no unit reads its result, so it
       never blocks a pick.
     - one cycle on that miss
   * - scrub start, read-out accept or yield take, and victim pick
     - The update wins, and ``ca_miss_ack`` stays low for that cycle.
     - one cycle on that miss
   * - quarantine request and victim pick
     - A way is no candidate from the cycle in which the scan asks for it
       until ``er_quarantine`` shows it, two cycles later, and the quarantine
       keeps it out from then on.
     - none, the way is lost to the set either way
   * - a way freed in cycle C (by a read-out or a chain end) and victim
       pick
     - The way is offered from C+1, when the registered candidate includes
       it. For a yield read-out (or a snoop read-out turned into one) this
       is also the cycle in which the LOST event reaches the tracker, so
       the old chain drops the way at the same clock edge at which the new
       chain takes it.
     - none beyond ``ca_set_usable``, which is registered already

Only the order of the lookup and the victim pick differs from the earlier
RTL, in which the victim pick came first and a lookup that hit the way it
took in the same cycle missed. The lookup sits in I1 and cannot retry
without stalling rfa_ingress, which would cost hit latency, and folding the
pick into the lookup would bring the victim pick's path into ``ca_lk_*``.
The victim pick can retry, and the hit keeps a line that its chain wants. A
lookup of the miss line itself in the cycle of its ``ca_miss_ack`` now
reports the cycle view (a miss, or the line's own REACQ way) rather than the
new PEND way. The tracker's CAM finds the miss's chain then, so the request
joins that chain and does not read ``ca_lk_*``.

The pipeline model runs this order, with the registered victim candidate
and both retry rules, in ``pipe_1way_victim_last`` and
``pipe_2way_victim_last`` (see the model-checking note for what those runs
leave out).

A hit without allocation does not block the pick, because the lookups of
requests answered RETRY could otherwise hold back a miss for as long as the
tracker stays full. ``lk_alloc`` is therefore on the path to
``ca_miss_ack``, through one AND.

The replacement tree takes the lookup's touch and then the victim's touch,
and the candidate of the next cycle is chosen from the updated tree.

What is left between ports:

* ``co_snp_line`` to ``ca_snp_kind`` and ``ca_snp_way`` through the snoop
  match, and to ``ca_lk_state`` only through the 46-bit line compare and a
  3-bit mux,
* ``lk_line`` to ``ca_lk_*`` through the tag compare,
* ``tr_miss_line`` to ``ca_miss_way`` through the own-REACQ tag compare, to
  ``ca_vic_line`` through a 256-way tag mux on {set, registered way}, and to
  ``ca_miss_ack`` through the same compare, the 2-bit way compares against
  the snoop's and the lookup's way, and an AND.

The targets hold as follows:

* Hit latency (at most 14 cycles). No stage is added, and the lookup stays
  in I1.
* Contended ADD (at least 0.9 per cycle). The line is hit and pinned, and
  no victim pick or snoop names it, so nothing changes.
* Distinct-line misses (at least 0.12 per cycle). The rate is set by
  miss-buffer occupancy (126 to 131 of the 133 cycles allowed). A retry
  happens before ``ca_miss_ack`` takes the miss buffer, so it delays an
  acquire by a cycle without lengthening any occupancy. Back-to-back misses
  to one set find a new candidate in every cycle, because it is chosen from
  the next state. In that test every request is for a new line, so no
  lookup hits a candidate, and the home node sends no snoop while the rate
  is measured.

The bench top_targets, which the three ``make perf-*`` targets run, gives
the same figures before and after the change: 12 cycles, 1.000 per cycle
and 0.126 per cycle. No synthesis of the new stage has been run, so the
paths above have no timing figure yet.

Worked cases
~~~~~~~~~~~~

* DR2, a hit on an idle line in the cycle a snoop takes the way. The snoop
  match finds VALID with no chain and moves the way to SNOOPED. The lookup
  sees the same line and reports SNOOPED, so the tracker waits for LOST. Its
  pin is set behind the snoop's state write, and the read-out then leaves
  the way REACQ for the new chain, as before. If the way is its set's
  candidate, a miss in that cycle retries on the snoop rule, and in the
  next cycle the way is pinned.
* DR2, a hit in the cycle a victim pick takes the way. The hit stands and
  pins the way, and the miss retries in the next cycle on another way or
  waits for a usable one. The earlier RTL let the victim pick win and the
  lookup miss, after which the line was written back and acquired again.
* A chain that ends while its way is HELD (design review TR1). The way
  stays out of the pick because HELD is never a candidate, and after its
  read-out it is offered from the next cycle.
* RT7, a chain end in the cycle of a yield read-out. The read-out in cycle
  C makes the way INV, and it is offered from C+1. The chain end picked in
  C arrives in C+1 and is dropped, as before. Even an undropped chain end
  would be applied ahead of the victim pick's chain pin in the way's order.
  The tracker does not send a chain end for the way from C+1 on, because
  it applies the LOST event of C+1 to the chain end it picks there.
* A snoop between the read and the write of an atomic. The atomic's chain
  keeps the way pinned, so the snoop match finds CHAIN, makes the way HELD
  and arms the hold a cycle later. A chain end in the snoop's cycle is part
  of the cycle view, so the match finds IDLE instead and the way goes
  SNOOPED. In both cases the read-out waits until no atomic on the line is
  in flight. In the second case the way may be its set's candidate, and a
  miss in the snoop's cycle retries.
* A yield and a new miss on one way. While the yield waits, the way is
  VALID and either chain-pinned (a set-pressure yield) or quarantined (the
  eviction of a quarantined way), so it is no candidate. The take makes it
  HELD, the accepted read-out SNOOPED, and the read-out itself INV. A miss
  in the read-out cycle C cannot take it, and a miss in C+1 can, because
  the tracker drops the old chain's way at the end of C+1 and the new chain
  holds it from C+2.

Coherence agent modules
-----------------------

rfa_coh is split along its channels, and the writeback RAM stays at
``u_coh.u_wb_ram``.

=============  ================================================================
module         contents
=============  ================================================================
rfa_coh        yield accept, writeback-slot match of a snoop, writeback RAM,
               home-channel error log
rfa_coh_grant  s_hgnt receiver and queue, grant head decode, fill register
rfa_coh_mb     miss buffers, acquire order, timeouts, fill wait of snoop slots
rfa_coh_snp    snoop slots, s_snp receiver, m_snprsp sender
rfa_coh_rdo    hold request register, read-out request register
rfa_coh_wb     writeback slots, read-out data queue, writeback RAM ports,
               m_hreq sender
=============  ================================================================

rfa_coh takes ``NUM_MB`` and ``NUM_SNP_SLOT`` and passes them down, so it can
be built as a top at a reduced size. ``NUM_SNP_SLOT`` must be at least 2,
because the slot index needs a bit. As a top, rfa_coh passes Verilator -Wall
and slang at ``NUM_MB`` of 2, 3, 4, 8 and 16 with ``NUM_SNP_SLOT`` of 2, 3, 4
and 8, and at 4 and 2 also with the checkers. It passes the checks of ``make
elab`` at the same sizes and at ``NUM_MB`` = 1. At ``NUM_MB`` = 1 both linters
report the writeback RAM address as one bit too wide.

Request stage (I1 to I3)
------------------------

A request spends three cycles between the head register and its tracker
entry, and no decision in them reads a signal that another unit computes in
the same cycle. rfa_dedupe, rfa_tracker and rfa_cache register their answers
at the end of I1, rfa_ingress decides in I2 from those registers and its own,
and every command to another unit leaves an ingress register in I3.

For a request R we call R' the request one cycle ahead of it and R'' the one
two cycles ahead. In R's I1, R' is in I2 and R'' is in I3.

* I0. The flit enters the head register from the input FIFO, or straight
  from ``s_req`` when the FIFO is empty. rfa_ingress loads the head register
  only when the immediate queue and the replay queue have room for this flit
  and for every flit in I1 and I2 (see Launch rule below).
* I1. The head register drives ``dq_*``, ``lk_valid`` and ``lk_line``
  through the decode alone. The flit moves on to I2 in every cycle it is
  valid, so ``dq_valid`` is the head valid register and the flit's ``s_req``
  credit is returned as it leaves. rfa_dedupe applies the ack at the end of
  I1 and registers its answer.
* I2. rfa_ingress holds the flit in its I2 register with the decode
  registered in I1 and decides from registers (see Admission). The decision
  is registered into I3. A RETRY or PROTOCOL_ERROR goes into the immediate
  queue at the end of I2.
* I3. The I3 registers drive ``al_*``, ``bo_*``, ``lk_alloc`` and the
  dedupe commit with the (rid, seq, pool entry) it applies to. rfa_dedupe
  applies the commit at the end of I3, the tracker writes the entry and the
  cache sets the chain pin.

The request stage adds one cycle to every request, so the uncontended hit
takes 13 cycles against the limit of 14. The head still moves once per
cycle, so the contended ADD keeps its rate of one request per cycle.

Dedupe answer
~~~~~~~~~~~~~

rfa_dedupe takes ``dq_valid`` as "a flit leaves I1". For every such flit,
ACK included and whatever the outcome in I2, it applies the ack at the end of
I1: DONE slots from ``base`` on are released, their pool entries freed and
``base`` advanced. The request's own classification and reserve rule see its
ack applied, as the interface specification orders it.

The class is taken from the window registers, with two changes made in the
same cycle:

* the release of the request's own ack (a released slot reads FREE),
* the commit of this cycle (R'' in I3). A NEW commit of the request's
  (rid, slot) makes the slot read IN_FLIGHT.

The commit of R' arrives in the next cycle and is not seen. rfa_ingress
corrects for it in I2.

rfa_dedupe offers a pool entry and registers it as ``dd_pool_idx``. The
offer reads registers and the commit of the cycle only. In order of
preference it is:

#. the lowest free entry other than the entry offered in the previous cycle
   (R' may take it) and the entry committed in this cycle,
#. the lowest entry freed by the request's own ack. Without this choice a
   request whose ack frees the last entries of an empty pool would be
   answered RETRY.
#. the entry offered in the previous cycle, if it is not the entry committed
   in this cycle. The request can use it only when R' does not commit.

The room flags count the pool exactly. With ``A`` the free entries, plus the
entries the request's own ack frees, less one when this cycle commits a NEW
request, and with the reserve of 64:

================  ===========================  ===========================
flag              sequence at ``base``         other sequence
================  ===========================  ===========================
dd_pool_ok        ``A >= 1``                   ``A > 64``
dd_pool_ok_taken  ``A >= 2``                   ``A > 65``
================  ===========================  ===========================

``dd_pool_ok`` is the room when R' takes no entry and ``dd_pool_ok_taken``
the room when it takes one. In either case the offered entry is free at the
request's commit. The first two choices differ from every entry that R'' and
R' can commit. The third is taken only when the first two are empty, which
leaves ``A`` at 1 at most, so ``dd_pool_ok_taken`` is low and the request
uses the entry only if R' does not. Entries freed by a cancel
(``rs_cancel_*``) are offered from the next cycle.

Admission (I2)
~~~~~~~~~~~~~~

rfa_ingress takes the registered dedupe answer and corrects it against its own
I3 register, which holds R' and its decision. A request that dedupe called
NEW and whose (rid, seq) equals that of a NEW commit in I3 is a MERGE.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - outcome
     - condition in I2
   * - MERGE, flit dropped
     - class MERGE, or class NEW with the (rid, seq) of a NEW commit in I3
   * - REPLAY, committed in I3
     - class REPLAY
   * - PROTOCOL_ERROR
     - class OUTSIDE, or class NEW and not a legal request
   * - RETRY
     - class NEW, legal, and the pool flag, or the tracker flag for an
       atomic, or ``sy_bar_ready`` for a barrier operation, is low
   * - admitted
     - class NEW, legal, and the flags are high

The pool flag is ``dd_pool_ok_taken`` when I3 commits a NEW request and
``dd_pool_ok`` otherwise. The tracker flag is ``tr_alloc_two_ok`` when I3
allocates (``al_valid``) and ``tr_alloc_ok`` otherwise. An ACK flit has its
ack applied in I1 and does nothing in I2 but raise ``ig_ack_err`` when
``dd_ack_err`` is set.

The decision for an atomic is also sent in I2 as ``lk_admit``, so that the
cache and the tracker count only requests that will be allocated when they
keep a way or a chain for a request in I2. A lookup record of a request
answered RETRY or merged must not hold a way, because a stream of such
requests could otherwise keep a miss waiting for as long as it lasts (review
finding TP2). ``lk_admit`` is a decode of ingress registers and of
registered flags of rfa_dedupe and rfa_tracker: the class compare, the
(rid, seq) compare with I3, legality and two 2:1 flag selects. The flags of
the other units enter last. With flags that arrive 470 ps after the edge, as
a register output does, ``make synth SYN_DESIGN=rfa_ingress`` meets a share of
700 ps for ``lk_admit`` with more than 120 ps to spare. ``lk_alloc`` in I3 is
``lk_admit`` registered.

Launch rule
~~~~~~~~~~~

A flit in I1 or I2 never stalls, so the room it may need in I2 and I3 is
taken before it enters the head register. rfa_ingress loads the head
register in cycle t only when both of the following hold:

* immediate queue: its 4 entries hold at least one free entry for every
  flit in I1 and I2 other than an ACK, plus one for the new flit,
* replay queue: ``dd_rpl_free`` is at least the replay commit in I3, plus
  one for a flit in I2 of class REPLAY, plus one for a flit in I1 other than
  an ACK, plus one for the new flit.

Both counts come from registers. ``dd_rpl_free`` is a register of rfa_dedupe
that holds the free entries of its replay request queue, which now has 8
entries, so a replay waiting in it does not slow the head. A queue that
empties in cycle t is seen in t+1, which can hold the head one cycle.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - signal
     - width
     - from, kind
     - meaning
   * - ``dq_valid``
     - 1
     - ingress, register
     - a flit leaves I1 (the head valid register)
   * - ``dq_rid``, ``dq_seq``, ``dq_ack``
     - 7, 8, 8
     - ingress, register
     - fields of the head register
   * - ``dd_class``
     - 2
     - dedupe, register
     - NEW, MERGE, REPLAY or OUTSIDE, valid in I2
   * - ``dd_pool_idx``
     - 8
     - dedupe, register
     - the offered entry, valid in I2
   * - ``dd_pool_ok``, ``dd_pool_ok_taken``
     - 1, 1
     - dedupe, register
     - pool room when R' takes no entry and when it takes one, reserve rule
       included, valid in I2
   * - ``dd_ack_err``
     - 1
     - dedupe, register
     - the ack stopped at a FREE or IN_FLIGHT slot or past the window, valid
       in I2
   * - ``dd_rpl_free``
     - 4
     - dedupe, register
     - free entries of the replay request queue
   * - ``dq_commit_new``
     - 1
     - ingress, register
     - in I3: mark the slot IN_FLIGHT and take the pool entry
   * - ``dq_commit_replay``
     - 1
     - ingress, register
     - in I3: queue a replay of the DONE slot
   * - ``dq_commit_rid``, ``dq_commit_seq``, ``dq_commit_pool``
     - 7, 8, 8
     - ingress, register
     - the request and pool entry of the commit
   * - ``lk_valid``
     - 1
     - ingress, decode
     - in I1: a legal atomic, LOAD or MON_ARM that needs a line
   * - ``lk_line``
     - 46
     - ingress, register
     - in I1: line address
   * - ``lk_admit``
     - 1
     - ingress, decode
     - in I2: the request in I2 is admitted and allocates in I3
   * - ``lk_alloc``
     - 1
     - ingress, register
     - in I3: the request is allocated (equal to ``al_valid``)
   * - ``tr_alloc_ok``, ``tr_alloc_two_ok``
     - 1, 1
     - tracker, register
     - in I2: an entry is free for the request when the I3 request does not
       allocate, and when it does (two free)
   * - ``al_*``
     -
     - ingress, register
     - in I3: the allocation, as listed under Allocation (I3)
   * - ``bo_*``
     -
     - ingress, register
     - in I3: a barrier operation
   * - ``sy_bar_ready``
     - 1
     - sync, register
     - read in I2

The two tracker flags are registered at the end of I1 from the free entries
after the allocation of that cycle, and rfa_ingress selects between them by
its I3 register in I2. An entry freed in I2 is seen a cycle late, so the
check can be short by an entry, never generous.
``sy_bar_ready`` is read one cycle before ``bo_valid``, as it was in the
earlier pipeline, so the room rfa_sync keeps for two uncounted operations
still covers it.

Hazards
~~~~~~~

Every case below is a decision that sees state one or two cycles old. Each
is handled as given and checked by the named assertion, in rfa_ingress_sva
or rfa_dedupe_sva unless the row says otherwise. The tests are those of the
unit bench ``rfa_request`` unless a bench is named. Where a row adds a
guard, its tests fail on a copy of the RTL with the guard removed. A copy
three cycles behind, a capture and a cancel need no guard.

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - case
     - handling
     - assertion
     - test
   * - copy of a NEW request one cycle behind it
     - dedupe sees the slot FREE, and rfa_ingress turns the NEW into a MERGE
       by the compare with its I3 register
     - ``a_copy_behind_merged``, ``a_commit_slot_free``
     - copy_behind_at_gaps, ``top_cases::test_copy_gaps_and_covering_ack``
   * - copy two cycles behind
     - the commit of R'' is bypassed into the classification, so the copy
       reads IN_FLIGHT and is a MERGE
     - ``a_commit_slot_free``, ``a_i2_free`` (dedupe proof)
     - copy_behind_at_gaps, ``top_cases::test_copy_gaps_and_covering_ack``
   * - copy three or more cycles behind
     - the commit is in the window registers
     - ``a_commit_slot_free``
     - copy_behind_at_gaps
   * - a later sequence of the same requester with an ack that covers the
       NEW sequence ahead
     - the ack stops at the slot, which reads FREE until its commit (IN_FLIGHT
       in the earlier pipeline). Either way the release stops there and the
       ack is a protocol error, and ``base`` never passes a slot with a
       commit pending.
     - ``a_commit_slot_free`` (the committed slot is FREE and inside the
       window)
     - ack_covers_sequence_ahead, ``top_cases::test_copy_gaps_and_covering_ack``
   * - an ack behind a REPLAY that covers the replayed sequence
     - the slot is released before the replay is queued in I3, or while it
       waits. The replay read sends only a sequence that is inside the
       window with its slot DONE. A released sequence is below ``base``, so
       its replay is dropped even when the slot is DONE again for the
       sequence 8 later (review finding TP3). The requester has
       acknowledged the response.
     - ``a_replay_in_window``, ``a_replay_seq`` (rfa_dedupe_formal_sva)
     - replay_after_release_and_reuse
   * - two NEW requests in consecutive cycles that both need the last pool
       entries
     - two flags selected by the I3 commit, an offer that excludes the
       previous offer and the commit of the cycle, and the previous offer as
       the last choice
     - ``a_commit_entry_free``, ``a_pool_flags_exact``,
       ``a_pool_flag_selected``, ``a_offer_free``
     - last_pool_entries
   * - two atomics in consecutive cycles that both need the last tracker entry
     - two tracker flags selected by ``al_valid``
     - ``a_alloc_flag_selected``, and the tracker's own check that it never
       allocates a busy entry
     - last_tracker_entry
   * - the request's own ack frees entries of an empty pool
     - the second choice of the offer
     - ``a_pool_flags_exact``, ``a_offer_backs_room``
     - last_pool_entries
   * - capture in the cycle of a copy's I1
     - the copy reads IN_FLIGHT and is merged. The original's response leaves
       after the capture, so it answers the copy.
     - ``a_capture_in_flight``
     - random_few_requesters, random_one_requester
   * - cancel in the cycle of a copy's I1
     - the copy reads IN_FLIGHT and is merged, and the RETRY of the cancel
       answers it. The freed entry is offered from the next cycle.
     - ``a_cancel_in_flight``
     - random_few_requesters, random_one_requester
   * - replay or immediate response needing room in I2 or I3
     - reserved by the launch rule
     - ``a_replay_room``, ``a_imm_room``, ``a_imm_reserved``, ``a_head_moves``
     - immediate_queue_full, replay_queue_full
   * - a request in I2 that will not be allocated, seen by the cache or the
       tracker
     - ``lk_admit`` tells them in I2, and ``lk_alloc`` follows it in I3
     - ``a_admit_sent``, ``a_alloc_follows_admit``
     - not reached before the cache and the tracker take ``lk_admit``

Worked cases
~~~~~~~~~~~~

* DR2, a hit on an idle line in the cycle a snoop takes the way. The snoop
  match finds VALID with no chain and moves the way to SNOOPED. The lookup
  sees the same line and reports SNOOPED, so the tracker waits for LOST. Its
  pin is set behind the snoop's state write, and the read-out then leaves
  the way REACQ for the new chain, as before. If the way is its set's
  candidate, a miss in that cycle retries on the snoop rule, and in the
  next cycle the way is pinned.
* DR2, a hit in the cycle a victim pick takes the way. The hit stands and
  pins the way, and the miss retries in the next cycle on another way or
  waits for a usable one. The earlier RTL let the victim pick win and the
  lookup miss, after which the line was written back and acquired again.
* A chain that ends while its way is HELD (design review TR1). The way
  stays out of the pick because HELD is never a candidate, and after its
  read-out it is offered from the next cycle.
* RT7, a chain end in the cycle of a yield read-out. The read-out in cycle
  C makes the way INV, and it is offered from C+1. The chain end picked in
  C arrives in C+1 and is dropped, as before. Even an undropped chain end
  would be applied ahead of the victim pick's chain pin in the way's order.
  The tracker does not send a chain end for the way from C+1 on, because
  it applies the LOST event of C+1 to the chain end it picks there.
* A snoop between the read and the write of an atomic. The atomic's chain
  keeps the way pinned, so the snoop match finds CHAIN, makes the way HELD
  and arms the hold a cycle later. A chain end in the snoop's cycle is part
  of the cycle view, so the match finds IDLE instead and the way goes
  SNOOPED. In both cases the read-out waits until no atomic on the line is
  in flight. In the second case the way may be its set's candidate, and a
  miss in the snoop's cycle retries.
* A yield and a new miss on one way. While the yield waits, the way is
  VALID and either chain-pinned (a set-pressure yield) or quarantined (the
  eviction of a quarantined way), so it is no candidate. The take makes it
  HELD, the accepted read-out SNOOPED, and the read-out itself INV. A miss
  in the read-out cycle C cannot take it, and a miss in C+1 can, because
  the tracker drops the old chain's way at the end of C+1 and the new chain
  holds it from C+2.

Coherence agent modules
-----------------------

rfa_coh is split along its channels, and the writeback RAM stays at
``u_coh.u_wb_ram``.

=============  ================================================================
module         contents
=============  ================================================================
rfa_coh        yield accept, writeback-slot match of a snoop, writeback RAM,
               home-channel error log
rfa_coh_grant  s_hgnt receiver and queue, grant head decode, fill register
rfa_coh_mb     miss buffers, acquire order, timeouts, fill wait of snoop slots
rfa_coh_snp    snoop slots, s_snp receiver, m_snprsp sender
rfa_coh_rdo    hold request register, read-out request register
rfa_coh_wb     writeback slots, read-out data queue, writeback RAM ports,
               m_hreq sender
=============  ================================================================

rfa_coh takes ``NUM_MB`` and ``NUM_SNP_SLOT`` and passes them down, so it can
be built as a top at a reduced size. ``NUM_SNP_SLOT`` must be at least 2,
because the slot index needs a bit. As a top, rfa_coh passes Verilator -Wall
and slang at ``NUM_MB`` of 2, 3, 4, 8 and 16 with ``NUM_SNP_SLOT`` of 2, 3, 4
and 8, and at 4 and 2 also with the checkers. It passes the checks of ``make
elab`` at the same sizes and at ``NUM_MB`` = 1. At ``NUM_MB`` = 1 both linters
report the writeback RAM address as one bit too wide.

Request stage (I1 to I3)
------------------------

A request spends three cycles between the head register and its tracker
entry, and no decision in them reads a signal that another unit computes in
the same cycle. rfa_dedupe, rfa_tracker and rfa_cache register their answers
at the end of I1, rfa_ingress decides in I2 from those registers and its own,
and every command to another unit leaves an ingress register in I3.

For a request R we call R' the request one cycle ahead of it and R'' the one
two cycles ahead. In R's I1, R' is in I2 and R'' is in I3.

* I0. The flit enters the head register from the input FIFO, or straight
  from ``s_req`` when the FIFO is empty. rfa_ingress loads the head register
  only when the immediate queue and the replay queue have room for this flit
  and for every flit in I1 and I2 (see Launch rule below).
* I1. The head register drives ``dq_*``, ``lk_valid`` and ``lk_line``
  through the decode alone. The flit moves on to I2 in every cycle it is
  valid, so ``dq_valid`` is the head valid register and the flit's ``s_req``
  credit is returned as it leaves. rfa_dedupe applies the ack at the end of
  I1 and registers its answer.
* I2. rfa_ingress holds the flit in its I2 register with the decode
  registered in I1 and decides from registers (see Admission). The decision
  is registered into I3. A RETRY or PROTOCOL_ERROR goes into the immediate
  queue at the end of I2.
* I3. The I3 registers drive ``al_*``, ``bo_*``, ``lk_alloc`` and the
  dedupe commit with the (rid, seq, pool entry) it applies to. rfa_dedupe
  applies the commit at the end of I3, the tracker writes the entry and the
  cache sets the chain pin.

The request stage adds one cycle to every request, so the uncontended hit
takes 13 cycles against the limit of 14. The head still moves once per
cycle, so the contended ADD keeps its rate of one request per cycle.

Dedupe answer
~~~~~~~~~~~~~

rfa_dedupe takes ``dq_valid`` as "a flit leaves I1". For every such flit,
ACK included and whatever the outcome in I2, it applies the ack at the end of
I1: DONE slots from ``base`` on are released, their pool entries freed and
``base`` advanced. The request's own classification and reserve rule see its
ack applied, as the interface specification orders it.

The class is taken from the window registers, with two changes made in the
same cycle:

* the release of the request's own ack (a released slot reads FREE),
* the commit of this cycle (R'' in I3). A NEW commit of the request's
  (rid, slot) makes the slot read IN_FLIGHT.

The commit of R' arrives in the next cycle and is not seen. rfa_ingress
corrects for it in I2.

rfa_dedupe offers a pool entry and registers it as ``dd_pool_idx``. The
offer reads registers and the commit of the cycle only. In order of
preference it is:

#. the lowest free entry other than the entry offered in the previous cycle
   (R' may take it) and the entry committed in this cycle,
#. the lowest entry freed by the request's own ack. Without this choice a
   request whose ack frees the last entries of an empty pool would be
   answered RETRY.
#. the entry offered in the previous cycle, if it is not the entry committed
   in this cycle. The request can use it only when R' does not commit.

The room flags count the pool exactly. With ``A`` the free entries, plus the
entries the request's own ack frees, less one when this cycle commits a NEW
request, and with the reserve of 64:

================  ===========================  ===========================
flag              sequence at ``base``         other sequence
================  ===========================  ===========================
dd_pool_ok        ``A >= 1``                   ``A > 64``
dd_pool_ok_taken  ``A >= 2``                   ``A > 65``
================  ===========================  ===========================

``dd_pool_ok`` is the room when R' takes no entry and ``dd_pool_ok_taken``
the room when it takes one. In either case the offered entry is free at the
request's commit. The first two choices differ from every entry that R'' and
R' can commit. The third is taken only when the first two are empty, which
leaves ``A`` at 1 at most, so ``dd_pool_ok_taken`` is low and the request
uses the entry only if R' does not. Entries freed by a cancel
(``rs_cancel_*``) are offered from the next cycle.

Admission (I2)
~~~~~~~~~~~~~~

rfa_ingress takes the registered dedupe answer and corrects it against its own
I3 register, which holds R' and its decision. A request that dedupe called
NEW and whose (rid, seq) equals that of a NEW commit in I3 is a MERGE.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - outcome
     - condition in I2
   * - MERGE, flit dropped
     - class MERGE, or class NEW with the (rid, seq) of a NEW commit in I3
   * - REPLAY, committed in I3
     - class REPLAY
   * - PROTOCOL_ERROR
     - class OUTSIDE, or class NEW and not a legal request
   * - RETRY
     - class NEW, legal, and the pool flag, or the tracker flag for an
       atomic, or ``sy_bar_ready`` for a barrier operation, is low
   * - admitted
     - class NEW, legal, and the flags are high

The pool flag is ``dd_pool_ok_taken`` when I3 commits a NEW request and
``dd_pool_ok`` otherwise. The tracker flag is ``tr_alloc_two_ok`` when I3
allocates (``al_valid``) and ``tr_alloc_ok`` otherwise. An ACK flit has its
ack applied in I1 and does nothing in I2 but raise ``ig_ack_err`` when
``dd_ack_err`` is set.

The decision for an atomic is also sent in I2 as ``lk_admit``, so that the
cache and the tracker count only requests that will be allocated when they
keep a way or a chain for a request in I2. A lookup record of a request
answered RETRY or merged must not hold a way, because a stream of such
requests could otherwise keep a miss waiting for as long as it lasts (review
finding TP2). ``lk_admit`` is a decode of ingress registers and of
registered flags of rfa_dedupe and rfa_tracker: the class compare, the
(rid, seq) compare with I3, legality and two 2:1 flag selects. The flags of
the other units enter last. With flags that arrive 470 ps after the edge, as
a register output does, ``make synth SYN_DESIGN=rfa_ingress`` meets a share of
700 ps for ``lk_admit`` with more than 120 ps to spare. ``lk_alloc`` in I3 is
``lk_admit`` registered.

Launch rule
~~~~~~~~~~~

A flit in I1 or I2 never stalls, so the room it may need in I2 and I3 is
taken before it enters the head register. rfa_ingress loads the head
register in cycle t only when both of the following hold:

* immediate queue: its 4 entries hold at least one free entry for every
  flit in I1 and I2 other than an ACK, plus one for the new flit,
* replay queue: ``dd_rpl_free`` is at least the replay commit in I3, plus
  one for a flit in I2 of class REPLAY, plus one for a flit in I1 other than
  an ACK, plus one for the new flit.

Both counts come from registers. ``dd_rpl_free`` is a register of rfa_dedupe
that holds the free entries of its replay request queue, which now has 8
entries, so a replay waiting in it does not slow the head. A queue that
empties in cycle t is seen in t+1, which can hold the head one cycle.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - signal
     - width
     - from, kind
     - meaning
   * - ``dq_valid``
     - 1
     - ingress, register
     - a flit leaves I1 (the head valid register)
   * - ``dq_rid``, ``dq_seq``, ``dq_ack``
     - 7, 8, 8
     - ingress, register
     - fields of the head register
   * - ``dd_class``
     - 2
     - dedupe, register
     - NEW, MERGE, REPLAY or OUTSIDE, valid in I2
   * - ``dd_pool_idx``
     - 8
     - dedupe, register
     - the offered entry, valid in I2
   * - ``dd_pool_ok``, ``dd_pool_ok_taken``
     - 1, 1
     - dedupe, register
     - pool room when R' takes no entry and when it takes one, reserve rule
       included, valid in I2
   * - ``dd_ack_err``
     - 1
     - dedupe, register
     - the ack stopped at a FREE or IN_FLIGHT slot or past the window, valid
       in I2
   * - ``dd_rpl_free``
     - 4
     - dedupe, register
     - free entries of the replay request queue
   * - ``dq_commit_new``
     - 1
     - ingress, register
     - in I3: mark the slot IN_FLIGHT and take the pool entry
   * - ``dq_commit_replay``
     - 1
     - ingress, register
     - in I3: queue a replay of the DONE slot
   * - ``dq_commit_rid``, ``dq_commit_seq``, ``dq_commit_pool``
     - 7, 8, 8
     - ingress, register
     - the request and pool entry of the commit
   * - ``lk_valid``
     - 1
     - ingress, decode
     - in I1: a legal atomic, LOAD or MON_ARM that needs a line
   * - ``lk_line``
     - 46
     - ingress, register
     - in I1: line address
   * - ``lk_admit``
     - 1
     - ingress, decode
     - in I2: the request in I2 is admitted and allocates in I3
   * - ``lk_alloc``
     - 1
     - ingress, register
     - in I3: the request is allocated (equal to ``al_valid``)
   * - ``tr_alloc_ok``, ``tr_alloc_two_ok``
     - 1, 1
     - tracker, register
     - in I2: an entry is free for the request when the I3 request does not
       allocate, and when it does (two free)
   * - ``al_*``
     -
     - ingress, register
     - in I3: the allocation, as listed under Allocation (I3)
   * - ``bo_*``
     -
     - ingress, register
     - in I3: a barrier operation
   * - ``sy_bar_ready``
     - 1
     - sync, register
     - read in I2

The two tracker flags are registered at the end of I1 from the free entries
after the allocation of that cycle, and rfa_ingress selects between them by
its I3 register in I2. An entry freed in I2 is seen a cycle late, so the
check can be short by an entry, never generous.
``sy_bar_ready`` is read one cycle before ``bo_valid``, as it was in the
earlier pipeline, so the room rfa_sync keeps for two uncounted operations
still covers it.

Hazards
~~~~~~~

Every case below is a decision that sees state one or two cycles old. Each
is handled as given and checked by the named assertion, in rfa_ingress_sva
or rfa_dedupe_sva unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - case
     - handling
     - assertion
   * - copy of a NEW request one cycle behind it
     - dedupe sees the slot FREE, and rfa_ingress turns the NEW into a MERGE
       by the compare with its I3 register
     - ``a_copy_behind_merged``, ``a_commit_slot_free``
   * - copy two cycles behind
     - the commit of R'' is bypassed into the classification, so the copy
       reads IN_FLIGHT and is a MERGE
     - ``a_commit_slot_free``
   * - copy three or more cycles behind
     - the commit is in the window registers
     - ``a_commit_slot_free``
   * - a later sequence of the same requester with an ack that covers the
       NEW sequence ahead
     - the ack stops at the slot, which reads FREE until its commit (IN_FLIGHT
       in the earlier pipeline). Either way the release stops there and the
       ack is a protocol error, and ``base`` never passes a slot with a
       commit pending.
     - ``a_commit_slot_free`` (the committed slot is FREE and inside the
       window)
   * - an ack behind a REPLAY that covers the replayed sequence
     - the slot is released before the replay is queued in I3, or while it
       waits. The replay read sends only a sequence that is inside the
       window with its slot DONE. A released sequence is below ``base``, so
       its replay is dropped even when the slot is DONE again for the
       sequence 8 later (review finding TP3). The requester has
       acknowledged the response.
     - ``a_replay_in_window``, ``a_replay_seq`` (rfa_dedupe_formal_sva)
   * - two NEW requests in consecutive cycles that both need the last pool
       entries
     - two flags selected by the I3 commit, an offer that excludes the
       previous offer and the commit of the cycle, and the previous offer as
       the last choice
     - ``a_commit_entry_free``, ``a_pool_flags_exact``,
       ``a_pool_flag_selected``
   * - two atomics in consecutive cycles that both need the last tracker entry
     - two tracker flags selected by ``al_valid``
     - ``a_alloc_flag_selected``, and the tracker's own check that it never
       allocates a busy entry
   * - the request's own ack frees entries of an empty pool
     - the third choice of the offer
     - ``a_pool_flags_exact``
   * - capture in the cycle of a copy's I1
     - the copy reads IN_FLIGHT and is merged. The original's response leaves
       after the capture, so it answers the copy.
     - ``a_capture_in_flight``
   * - cancel in the cycle of a copy's I1
     - the copy reads IN_FLIGHT and is merged, and the RETRY of the cancel
       answers it. The freed entry is offered from the next cycle.
     - ``a_cancel_in_flight``
   * - replay or immediate response needing room in I2 or I3
     - reserved by the launch rule
     - ``a_replay_room``, ``a_imm_room``, ``a_head_moves``
   * - a request in I2 that will not be allocated, seen by the cache or the
       tracker
     - ``lk_admit`` tells them in I2, and ``lk_alloc`` follows it in I3
     - ``a_admit_sent``, ``a_alloc_follows_admit``

Worked cases
~~~~~~~~~~~~

* DR1, an original and its copy back to back. In cycle c the original R is
  in I1 and dedupe registers NEW. In c+1 the copy is in I1 and also gets NEW,
  because R's commit is applied at the end of c+2. In c+2 R commits from I3,
  and the copy in I2 matches R's (rid, seq) in the I3 register and is
  dropped as a MERGE. With one flit between them the copy is in I1 in c+2,
  when R's commit is bypassed, and with two or more it reads the window
  registers.
* DR1, two requests for one line back to back. rfa_ingress takes no part.
  The line compare is made by the tracker in I2 against the I3 allocation,
  as given under Request lookup (I1).
* DR2. ``lk_alloc`` is now the I3 register, so the chain pin is set at the
  end of I3 from a lookup record that the cache keeps current through I2.
  ``lk_alloc`` no longer reaches ``ca_miss_ack`` from a decision of the same
  cycle.
* RT7, TR1 and TR2 do not involve the request stage.
* TP2, a full tracker and a request stream answered RETRY to the line of
  the last usable way of a set. The requests leave I2 with ``lk_admit``
  low, so their lookup records hold no way and keep no chain.
* TP3, a replay queued for sequence s while the next flit releases s and
  s+8 is admitted and captured into the same slot. The replay read finds
  s outside the window and drops it.

Request lookup (I1)
-------------------

rfa_ingress drives the lookup in I1 from the head register and ``lk_alloc``
in I3 from its I3 register. The tracker and the cache register their results
at the end of I1.

==================  ======  =====================  =====================================
signal              width   from, kind             meaning
==================  ======  =====================  =====================================
lk_valid            1       ingress, decode        in I1: a decoded request that needs a
                                                   line
lk_line             46      ingress, register      in I1: line address
lk_admit            1       ingress, decode        in I2: the request is admitted
lk_alloc            1       ingress, register      in I3: the request is allocated
ca_lk_hit           1       cache, register        in I3: a way holds the tag
ca_lk_set           6       cache, register        in I3: set
ca_lk_way           2       cache, register        in I3: way when hit
ca_lk_state         3       cache, register        in I3: tag state of that way
==================  ======  =====================  =====================================

rfa_cache sets the chain pin at the end of I3 when ``lk_alloc`` is set and
its I3 lookup record hits. The tracker gives the new entry its (set, way) and
readiness from the lookup when it starts a chain: VALID makes the head ready,
PEND waits for ``ca_ev_kind == FILL_DONE``, HELD starts the entry as queued
behind a hold, SNOOPED waits for ``LOST``, REACQ and a miss ask for a line.

Allocation (I3)
---------------

============  ======  ==========  ==============================================
signal        width   from        meaning
============  ======  ==========  ==============================================
al_valid      1       ingress     allocate an entry
al_rid        7       ingress
al_seq        8       ingress
al_opc        5       ingress
al_size       2       ingress
al_addr       52      ingress
al_opnd       256     ingress     operands, written to the operand RAM
al_pool       8       ingress     pool entry offered to the request in I1
============  ======  ==========  ==============================================

Barrier operations take no entry. They go from the ingress I3 register to
rfa_sync on ``bo_valid``, ``bo_rid``, ``bo_seq``, ``bo_opc``, ``bo_opnd``
(16 bits) and ``bo_pool``. ``sy_bar_ready`` (rfa_sync) is low while the
clearing walk runs, and rfa_ingress answers RETRY then.

Capture, cancel and replay
--------------------------

Capture and release, from rfa_resp:

=================  ======  ===============================================
signal             width   meaning
=================  ======  ===============================================
rs_cap_valid       1       write a pool entry and mark the slot DONE (comb)
rs_cap_rid         7       (comb)
rs_cap_seq         8       (comb)
rs_cap_pool        8       (comb)
rs_cap_status      3       (comb)
rs_cap_value       128     (comb)
dd_cap_ready       1       dedupe: the pool port is free this cycle (comb)
rs_cancel_valid    1       RETRY after a miss timeout: slot FREE, entry freed
rs_cancel_rid      7
rs_cancel_seq      8
rs_cancel_pool     8
=================  ======  ===============================================

A capture, a cancel, the release of one flit's ack and a commit can land on
one requester's window in one cycle. They change different slots (a capture
or cancel an IN_FLIGHT slot, a release a DONE slot, a commit a FREE slot), so
their order does not matter.

Replays, from rfa_dedupe to rfa_resp, valid and ready: ``dd_rpl_valid``,
``dd_rpl_rid``, ``dd_rpl_seq``, ``dd_rpl_status``, ``dd_rpl_value``,
``rs_rpl_ready``. Replay reads take the pool port ahead of captures. Both
pool copies are written by every capture. A replay uses copy 0 unless it has
an uncorrectable error, then copy 1, and answers POISONED only if both fail.

Issue (S3 to S7)
----------------

rfa_cache works out the issue limits one cycle ahead and drives them from
registers, so the pick of a cycle reads limits that were registered at the
end of the cycle before. They account for fills, read-outs and scrub
accesses that issue in the next cycle and for slots that blocked
higher-priority accesses have reserved (DR11).

================  ======  ====================================================
signal            width   meaning (cache to tracker)
================  ======  ====================================================
ca_rd_ok          8       bank ``b`` may be read in S5 by an op picked now
ca_wr_ok_int      8       bank ``b`` may be written in S10 by an op picked now
ca_wr_ok_fp       8       bank ``b`` may be written in S12 by an op picked now
ca_cmp_ok_int     1       the S10 completion slot and the completion queue
                          have room (comb)
ca_cmp_ok_fp      1       the same for S12 (comb)
================  ======  ====================================================

An entry is eligible when it is a ready chain head, its hold budget is not
spent, and the limits allow it: the write slot of its class on its bank (both
banks for CAS128), the read slot unless it skips the read, and the completion
slot of its class. The tracker owns the same-granule rules, because
same-granule operations are always on one chain:

- An op picked at most five cycles after a same-granule op of its chain sets
  ``is_skip_read`` and takes its row by forwarding. From six cycles on it
  reads the SRAM.
- An op on the granule of an FADD is picked no earlier than four cycles
  after the FADD.
- An op on the granule of an SMIN, SMAX, UMIN or UMAX is picked no earlier
  than two cycles after it.
- The successor of an issued head is eligible in the next cycle.

A one-word stream that forwards its reads writes its bank in every slot, so
the limits alone would keep out a head that must read that bank for as long
as the stream runs. The tracker therefore reports the oldest ready head, one
that meets every rule above except the read and write slots, whenever the
limits hold it back. The report is registered, so it reaches the cache in
the cycle after the pick that found the head held back:

==============  ======  ==================================================
signal          width   meaning (tracker to cache, register, S4)
==============  ======  ==================================================
tr_claim_valid  1       the oldest ready head was held back by the limits
tr_claim_entry  6       its entry, read only by the bound checker
tr_claim_mask   8       its banks, two for CAS128
tr_claim_fp     1       it is an FADD
==============  ======  ==================================================

When the head has been held back in four picks in a row, rfa_cache holds
the head's banks in the next cycle for the pick eight cycles later. It does
so whether or not the head is still held back in that cycle. The hold
covers the read slot, the write slot of the
head's class and its completion slot. It lies beyond every slot that an
earlier pick or pseudo-operation can reach, so it is always free when it is
made. Atomics, fills, read-outs and scrub all treat the held slots as taken,
and the slots are opened only in the cycle the hold was made for. The head is
then the oldest eligible head unless an older one has become ready in the
meantime. One hold is kept at a time, and the next can be made in the cycle
the last one opens. A fill or read-out that meets a held slot claims its own
slot as before, so it waits for at most one hold. Each hold costs a stream on
the held bank one write slot and one pick.

The oldest ready head issues at most 15 cycles after the first cycle in which
the limits held it back (``a_blocked_head_issues`` in rfa_bank_claim_sva).

Issue register, tracker to cache, valid in S4:

==============  ======  ==============================================
signal          width   meaning
==============  ======  ==============================================
is_valid        1
is_entry        6
is_set          6
is_way          2
is_bank         3       addr[5:3] (the lower bank for CAS128)
is_skip_read    2       per granule, [1] only for CAS128
is_opc          5
is_size         2
is_offset       6       addr[5:0]
is_rid          7
is_seq          8
is_pool         8
==============  ======  ==============================================

The tracker reads the operand RAM in S4 and delivers ``op_valid``,
``op_opnd`` (256) and ``op_dbe`` (uncorrectable) in S7, aligned with the
operation it belongs to.

Tracker pipeline
~~~~~~~~~~~~~~~~

The tracker must meet 2.35 ns at the slow corner with about 235 ps of setup
margin at full size. Two paths crossed the boundary with the cache late in
the cycle. The issue limits ran through the issue pick into a chain's queued
count, and the miss acknowledge ran through the miss pick into the miss line
register. We keep every age pick in one cycle and move what feeds it to
registers, so no stage is added and every pick sees the values it saw
before. The two cache signals that stay combinational, the miss
acknowledge and the lookup result, meet only a few gates in the tracker.

.. list-table::
   :header-rows: 1

   * - signal
     - driven from
     - tracker logic behind it
   * - ``ca_rd_ok``, ``ca_wr_ok_int``, ``ca_wr_ok_fp``
     - register of rfa_cache_issue
     - issue pick, bank claim pick
   * - ``ca_cmp_ok_int``, ``ca_cmp_ok_fp``
     - registers, then a 2:1 select by ``is_valid`` and an AND
     - issue pick, bank claim pick
   * - ``ca_set_usable``
     - register of the tag stage
     - miss, wait and yield picks
   * - ``ca_miss_ack``, ``ca_miss_way``
     - victim pick (comb)
     - a 2:1 select in front of the miss registers, next state of the
       acknowledged chain
   * - ``ca_lk_hit``, ``ca_lk_set``, ``ca_lk_way``, ``ca_lk_state``
     - tag lookup in I1 (comb)
     - way state decode, compare with the FILL_DONE and LOST events, I2
       registers
   * - ``ca_ev_*``, ``ca_ev_lost_yield``, ``ca_hold_*``
     - registers
     - chain update
   * - ``tr_claim_*``
     - register of the tracker
     - (in the cache) hold count and held slots
   * - ``is_*``, ``tr_miss_*``, ``tr_press_*``, ``tr_rdo_wait``,
       ``tr_chain_end_*``, ``tr_hold_done_*``
     - registers of the tracker
     -

The two combinational groups have a budget of 300 ps of tracker logic each,
including the setup of the register they end in. A unit run alone gives
each signal between units the sender's share of the period, so the limits
and the claim take the share of a register output and ``ca_miss_ack`` keeps
the late share of a signal that crosses the victim pick.

On the cache side, the whole victim pick once lay between ``tr_miss_line``
and ``ca_miss_ack``, about 1.4 ns in the tag stage run alone and more than
the cache's share of that path in a unit layout of rfa_cache. The tag stage
now registers a victim candidate for each set (see the tag-stage pipeline),
which leaves a tag compare and a few gates on that path. The tracker side
does not depend on how the cache produces the acknowledge, because a victim
retry only leaves ``ca_miss_ack`` low, and the tracker then shows the
oldest miss again.

Issue limits one cycle ahead
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Counted from the pick cycle, an atomic reads its banks in slot 2 and writes
them in slot 7 (integer) or 9 (FADD), and it takes completion slot 7 or 9.
Seen from the next pick, the op picked one cycle earlier sits in slots 1, 6
and 8, which that pick never reads. The pick of a cycle therefore never
changes the bank and completion limits of the pick after it, which is also
why a chain's successor can issue in the cycle after its head. Everything
else that the limits of cycle t+1 depend on is known in cycle t:

- the reservation, claim and hold shift registers after this cycle's shift,
- the fill, read-out or scrub chosen in cycle t, which reads or fills in
  slot 2 of cycle t+1 (a scrub rewrites in slot 5),
- the bank hold made in cycle t, which is now made from the registered
  claim.

rfa_cache_issue computes the limits of cycle t+1 from these next-state
values with the same expressions as before and registers them. The
completion-queue room is the one term that depends on the pick of cycle t,
because ``inflight`` counts it. The cache registers two room flags, room for
one more atomic and room for two, and ``is_valid`` (the pick of cycle t, a
tracker register) selects between them in cycle t+1. Both flags compare
``rs_cq_free`` of cycle t with the atomics in flight in cycle t, the one in
the issue register included. A completion of cycle t leaves the count and
enters the queue, so it changes neither side of the compare. An entry that
rfa_resp frees in cycle t is seen one cycle late, so the room check can be
one entry short for a cycle. It is never generous.

Bank claim one cycle late
^^^^^^^^^^^^^^^^^^^^^^^^^

``tr_claim_valid`` came from the fifth age pick and ran port to port into
the cache's hold logic and back into the limits. It is now a tracker
register, and the cache counts three registered claims in a row and makes
the hold with the fourth. The hold is made in the same cycle as before,
counted from the first pick that held the head back, and
``a_blocked_head_issues`` keeps its bound of 15 cycles.

Miss pick for both acknowledge values
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The miss pick must not name the chain that the cache acknowledges in the
same cycle, and ``ca_miss_ack`` comes from the victim pick. Two age picks
run side by side on registered requests: the oldest head that needs a line,
and the oldest one on a chain other than the chain named by ``tr_miss_*``.
``ca_miss_ack`` selects the second. This is the pick the tracker made
before, cycle for cycle, with one more age pick over 64 entries.

Stale-cycle hazards
^^^^^^^^^^^^^^^^^^^

Each split leaves a cycle in which one side acts on older information. We
handle and assert them as follows:

- The registered bank and completion limits miss the pick of the cycle in
  which they are computed. That pick never takes a slot the next pick
  reads, as shown above. ``a_limits_exact`` (rfa_cache_sva) compares every
  registered limit with the limit computed from the reservation state of
  its own cycle, and the existing slot checks stay in place.
- The room flags miss a completion-queue entry freed in the cycle they are
  registered. The check is then one entry short, never one too generous.
  ``a_cq_room`` (rfa_cache_sva) asserts that the atomics in flight never
  exceed ``rs_cq_free``.
- The cache makes a bank hold from a claim one cycle old. If the head
  issues in the hold cycle, or an older head becomes ready, the hold opens
  for whichever head is eligible eight cycles later, at the usual cost of
  one write slot and one pick of a stream on the held bank, and
  ``a_blocked_head_issues`` bounds the wait.
- The miss pick has no stale cycle, because both outcomes are computed.
  ``a_miss_not_repeated`` (rfa_tracker_sva) asserts that a miss
  acknowledged in one cycle is not presented again in the next.

Same-cycle cases
^^^^^^^^^^^^^^^^

We worked the following cases through the new pipeline:

- DR2, a request that hits a way while a snoop or a victim pick takes it.
  Every tag decision stays in the one tag stage, and the lookup result still
  reaches I2 in the same cycle, so the new entry's readiness is unchanged.
- RT7, a chain end picked in the cycle of a yield read-out. The chain end
  is registered as before and the tag stage still drops a chain end that
  names the way of the previous cycle's yield read-out. The tag stage now
  holds a freed way back for one cycle, so a new miss can take it at the
  earliest in the cycle in which LOST reaches the tracker. The old chain
  drops the way at the end of that cycle and the new chain takes it at the
  same edge, so no cycle has two chains on the way.
- A snoop between the read and the write of an atomic. The hold is armed
  and counted as before, and the read-out waits for the atomic in flight.
  The read-out's bank slots enter the registered limits through the
  pseudo-operation chosen in the cycle before, as they entered the
  combinational limits.
- A request that joins a chain while the chain ends. A chain end is picked
  only when no request joins the chain in I1 or I2, and the chain leaves the
  line CAM at the edge that registers the end. A request in the next cycle
  starts a new chain from the lookup, which pins the way in the cycle the
  end clears it, and a pin and a clear in one cycle leave the pin set.
- A yield and a new miss on one way. The read-out in cycle R frees the way,
  the tag stage offers it to a victim pick from R+1, and LOST with
  ``ca_ev_lost_yield`` reaches the tracker in R+1. An acknowledge in R+1
  gives the new chain the way at the edge that takes it from the old one.

Messages after a yield read-out
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The old chain still names a yielded way in the cycle after its read-out
(RT7). We checked every tracker message that names a set and way against
that cycle. The checks named below are bound to ``rfa_top``.

.. list-table::
   :header-rows: 1

   * - message
     - in the cycle after the read-out
     - check
   * - ``tr_chain_end_*``
     - A chain end picked in the read-out cycle arrives then, and the tag
       stage drops it. In that cycle the tracker applies the LOST event to
       the end it picks, so it sends none for the way.
     - ``rfa_cache::chain_end_after_yield_read``
   * - ``tr_press_*``
     - Cannot name the way. The yielding chain runs a hold from the take
       to the read-out, and the yield pick needs a chain with no hold. The
       cache also checks that the way is VALID and chain-pinned.
     - ``a_press_after_yield_read``
   * - ``is_*``
     - Cannot name the way. The chain's hold is spent, so it issues nothing.
     - ``a_issue_after_yield_read``
   * - ``tr_hold_done_*``
     - A done goes back only after a hold request matches the chain, and the
       yield's own done went back before the read-out. A snoop of the old
       line after the take is answered from the yield's writeback slot, and
       the freed way is INV in that cycle, so no hold request names it.
     - ``a_done_after_yield_read``, over three cycles
   * - ``tr_rdo_wait``, ``tr_miss_*``, ``tr_claim_*``
     - name a set, a line or banks only
     -

Cycle targets
^^^^^^^^^^^^^

No pick moves to another stage. We ran the bench ``top_targets``, which
holds the tests of ``make perf-hit-latency``, ``make perf-contended-add``
and ``make perf-distinct-miss``, on the new RTL merged with the new tag
stage.

.. list-table::
   :header-rows: 1

   * - target
     - before
     - after
     - why
   * - hit latency, at most 14 cycles
     - 12 cycles
     - 12 cycles
     - the pick stays in S3
   * - contended 64-bit ADD, at least 0.9 per cycle
     - 1.000
     - 1.000
     - the limits are exact and the successor is eligible in the next cycle
   * - distinct-line misses, at least 0.12 per cycle
     - 0.126
     - 0.126
     - the miss pick is cycle for cycle the same, and miss-buffer occupancy
       does not change
   * - fault seeds, no lost or duplicated update
     - all pass
     - not run
     - no change is expected, the benches ``top_faults_seed1`` to
       ``top_faults_seed8`` were not run for this change

The completion-queue room can be one entry short for a cycle. The queue
holds 64 completions and at most nine atomics are in flight, so the
contended ADD does not meet that limit.

ALU (S8 to S12)
---------------

rfa_cache drives the ALU from its S7 register. ``al_`` signals are not
reused here: the ALU inputs use the prefix ``ax_``.

==============  ======  ========================================================
signal          width   meaning (cache to alu, valid in S8)
==============  ======  ========================================================
ax_valid        1
ax_opc          5
ax_size         2
ax_offset       4       addr[3:0]
ax_gran         22      two granule ids {set, way, bank} of 11 bits, [21:11]
                        only for CAS128
ax_old_data     128     the rows as SRAM or the write history gave them
ax_old_poison   2       poison per row, set also for an uncorrectable read
ax_opnd         256
ax_opnd_dbe     1
ax_tag          40      carried to the result untouched: {mon_arm, pool, seq,
                        rid, entry, spare}
==============  ======  ========================================================

rfa_alu forwards from its own stages and its result register (operations
one and two cycles older, and an FADD four cycles older). rfa_cache forwards
from its write history into ``ax_old_data`` (operations three to five cycles
older). The most recent older write of a granule wins.

==============  ======  =====================================================
signal          width   meaning (alu to cache, S10 for integer, S12 for FADD)
==============  ======  =====================================================
xr_valid        1
xr_gran         22
xr_wr_en        2       write the row of each granule
xr_row          128     new rows, the old rows where unchanged
xr_row_poison   2
xr_status       3       OK, CMP_FAIL or POISONED
xr_value        128     old value, zero-extended
xr_tag          40
==============  ======  =====================================================

rfa_cache also writes a corrected row back when the S7 check corrected a
single-bit error, and writes the poison bit into a row whose read had an
uncorrectable error.

Completion (S10, S12)
---------------------

================  ======  ==================================================
signal            width   meaning (cache to resp)
================  ======  ==================================================
cp_valid          1       (comb)
cp_entry          6       (comb)
cp_rid            7       (comb)
cp_seq            8       (comb)
cp_pool           8       (comb)
cp_status         3       (comb)
cp_value          128     (comb)
rs_cq_free        7       resp to cache: free completion-queue entries
================  ======  ==================================================

rfa_cache counts the atomics it has issued and not completed and issues one
more only while ``rs_cq_free`` exceeds that count. Barrier operations complete
from rfa_sync on ``sy_cp_*`` with their own valid and ready. rfa_resp frees a
tracker entry after its capture with ``rs_free_valid`` and ``rs_free_entry``.

Misses
------

================  ======  ======================================================
signal            width   meaning
================  ======  ======================================================
tr_miss_valid     1       tracker: oldest head that needs a line, on a set with a
                          usable way or with its own REACQ way
tr_miss_line      46
ca_set_usable     64      cache: the set has a victim candidate (register)
co_mb_ok          1       coh: a miss buffer with a free writeback slot exists,
                          and no writeback of tr_miss_line is outstanding (comb)
ca_miss_ack       1       cache: victim picked and MB taken (comb)
ca_miss_set       6
ca_miss_way       2       (comb)
ca_mb_alloc       1       cache to coh, with the victim: ca_vic_valid,
                          ca_vic_line, and the new line
================  ======  ======================================================

On ``ca_miss_ack`` the way becomes PEND with the new tag and its fill pin,
rfa_coh takes its lowest free miss buffer, sends ACQUIRE_UNIQUE and, for a
valid victim, asks for the victim's read-out into that buffer's writeback
slot. The fill of a way waits until the read-out of its victim has read
every bank (second review, SR2).

The tracker presents a miss from its registers every cycle in which a head
needs a line, and it never presents the chain the cache acknowledges in the
same cycle. It picks the next miss for both values of ``ca_miss_ack`` and
lets the acknowledge select, as given under the tracker pipeline above.

Fills and read-outs
-------------------

rfa_coh drives fills (``co_fill_valid``, ``co_fill_set``, ``co_fill_way``,
``co_fill_beat``, ``co_fill_data`` 256, ``co_fill_poison`` 4, with
``ca_fill_ready``) and read-out requests (``co_rdo_valid``, ``co_rdo_set``,
``co_rdo_way``, ``co_rdo_dest`` with a writeback-or-snoop flag and a slot
id, with ``ca_rdo_ready``). A read-out waits until the way is filled and no
atomic on the line is in flight. It returns the whole line in one cycle on
``ca_rdo_data_valid``, ``ca_rdo_dest``, ``ca_rdo_data`` (512),
``ca_rdo_poison`` (8) and ``ca_rdo_dirty``. A read-out for a snoop or yield
then makes the way REACQ when its chain pin is set, INV otherwise.

Cache events
------------

rfa_cache sends three event channels, one event per cycle each, to
rfa_tracker, rfa_coh and rfa_sync: FILL_DONE, LOST and WRITE. At the top they
are packed as ``ca_ev_valid`` (3 bits), ``ca_ev_set`` (18) and ``ca_ev_way``
(6), with FILL_DONE in the low slice, then LOST, then WRITE. FILL_DONE follows the second fill beat's
write. LOST follows a snoop or yield read-out and an eviction read-out. WRITE
marks a completed write by an atomic. A MON_ARM answered OK arms its
requester's monitor through the separate ``ca_mon_*`` group (rid, set and way),
one cycle after its S10.

rfa_sync takes an event in the cycle of an arm as ordered before the MON_ARM,
and every later event as ordered after it. That event can still wake the
monitor that the arm replaces. Integer writes (S10) and read-outs, which wait
for every atomic on the line, fall on the right side without help. An FADD
issued one cycle ahead of a MON_ARM on the same line writes in S12, one cycle
after the MON_ARM completes, so rfa_cache holds the arm back one cycle whenever
an FADD is in S11. No integer operation completes in that cycle, because the
FADD holds the completion slot.

Snoops and holds
----------------

rfa_coh presents a snoop to the tag stage on ``co_snp_valid`` and
``co_snp_line`` and gets, in the same cycle, ``ca_snp_kind`` (MISS, IDLE,
CHAIN, PEND, GONE), ``ca_snp_set`` and ``ca_snp_way``. The
tag stage moves IDLE to SNOOPED and CHAIN to HELD in that cycle. GONE (REACQ
or SNOOPED) is answered as a miss.

One cycle after the tag stage makes a way HELD, rfa_cache arms the hold in
the tracker on ``ca_hold_valid`` (bit 0 for a snoop, bit 1 for a yield) with
``ca_hold_set`` and ``ca_hold_way``. The tracker sets the chain's budget to
min(4, entries queued and not yet issued) in that cycle, so an operation
picked in the cycle of the match is charged to it. A chain still waiting for
its fill is counted when FILL_DONE arrives. For CHAIN and PEND, rfa_coh also
sends ``co_hold_valid`` with (set, way), which only says that it waits. A
checker bound to ``rfa_top`` asserts that a ``co_hold_valid`` with the same
(set, way) follows every arm within 8 cycles. The
tracker answers ``tr_hold_done`` with (set, way) once the budget is spent (or
the chain is empty) and ``co_hold_valid`` has arrived, and rfa_coh then asks
for the read-out. Entries removed by a miss timeout come off the budget
(SR6). Counting the budget when ``co_hold_valid`` arrived, two registers
after the match, let up to six operations run (model-checking finding MC12).

The set-pressure yield (DR5) uses the same hold. The tracker finds the oldest
chain head that has no way on a set with no usable way, and in the next cycle
names on ``tr_press_valid``, ``tr_press_set`` and ``tr_press_way`` the way of
the oldest chain on that set that holds its line with no hold running, the
oldest chain being the one whose oldest unissued entry is oldest. rfa_cache
checks that way again and raises the yield to rfa_coh on ``ca_yld_valid``,
withdrawing it if the way leaves VALID. The yield read-out makes the way INV,
clears its chain pin and flags the LOST event with ``ca_ev_lost_yield``, and
the tracker then drops the chain's (set, way), so the chain waits for a way
like any other and never ends on the old one.

The LOST event reaches the tracker one cycle after the read-out, so the old
chain still names the way in the cycle after the read-out. A miss that took
the freed way in the read-out cycle would be named by its own chain in that
cycle too, and two chains would name one way. The victim pick therefore
offers a freed way only from the next cycle (see the tag-stage pipeline). A
chain end picked in the read-out cycle also still names the way. It arrives
in the next cycle, and the tag stage drops a chain end that names the way of
the previous cycle's yield read-out (RT7).

A snoop read-out also frees its way, as a yield does, when a chain of its
set waits for a way. The tracker compares ``co_rdo_set`` with the set of
every chain that has a head to issue and no way, and returns the result a
cycle later on ``tr_rdo_wait``. rfa_cache then turns the snoop read-out into
a yield read-out, so the way becomes INV instead of REACQ. We need this
because lines that are snooped after every GRANT go from PEND to HELD,
SNOOPED and REACQ without ever being VALID on a quiet set, so the
set-pressure yield can never take a way from them. A checker bound to
``rfa_top`` asserts that while a chain waits, at most ``NUM_TRK + NUM_WAY``
(68) ways of its set go to other chains. Each operation older than the
waiting head can take one, each way kept REACQ before the wait began can be
taken back once, and one more can already be picked when the wait begins.

A snoop slot in the read-out state takes a line on ``ca_rdo_data_valid``
only after rfa_coh_rdo has seen the cache take its read-out
(``ca_rdo_ready`` with the slot's destination), and it takes one line per
read-out. Any other line sent to a snoop destination is ignored.

A held snoop on a PEND way asks for its read-out only after the miss buffer
that fills the way has been freed (the fill wait). The buffers that a slot waits
for are fixed in the cycle after its lookup, from the slot's registered
(set, way), and each drops out when it frees. A buffer allocated on the way
later is not waited for. The tag stage never offers a PEND, HELD or SNOOPED
way as a victim, so this does not happen in the design, but without the rule
every new allocation on the way would hold the snoop read-out back while
writeback read-outs went ahead.

The four snoop slots of rfa_coh share the m_snprsp sender, the read-out
request register and the writeback RAM read. Each of the three picks is
round-robin, starting after the slot it served last. With a fixed pick, a
stream of missing snoops in slot 0 kept a held snoop in slot 1 from being
answered for as long as the stream ran (found by the small-size rfa_coh
proof).

Timeouts go from rfa_coh to the tracker on ``co_tmo_valid`` with (set, way).
The tracker answers every waiting entry of that chain RETRY through rfa_resp
(``tr_tret_valid``, entry, rid, seq, pool, with ``rs_tret_ready``).

Immediate responses
-------------------

RETRY and PROTOCOL_ERROR from rfa_ingress go to rfa_resp on ``ig_imm_valid``,
``ig_imm_rid``, ``ig_imm_seq`` and ``ig_imm_status`` with ``rs_imm_ready``.
They leave the head of a 4-entry immediate queue in rfa_ingress, which the
I2 decision fills and whose room the launch rule reserves, so a full queue
holds flits in the input buffer and never a flit in I1 or I2.
m_rsp priority is completions, then timeout retries, then replays, then
immediate responses, then a SYNC flit. An immediate response that has waited
32 cycles goes ahead of all of them, so a stream of completions cannot hold
back a RETRY for longer. rfa_resp and rfa_sync drive m_rsp and m_evt through
one shared sender, rfa_link_tx, which keeps the channel's credit counter, SYNC
timer and running count and registers the flit with its parity. Each unit
picks its own credited flit and builds its SYNC flit from the running count.
rfa_coh drives m_snprsp through the same sender built with ``SYNC_FLITS`` = 0,
which leaves out the SYNC timer and the running count. m_hreq keeps its own
credit counter and output register in rfa_coh_wb, because its writebacks
take two credits up front.

The three input channels share one receiver, rfa_link_rx, which checks parity
as the flit arrives and, where returns can meet in one cycle, keeps a balance
of credits owed, paying one back per cycle. The units differ only in its
parameters:

- ``s_req`` (rfa_ingress) drops a flit with a parity error without returning
  its credit, and keeps the SYNC count. The balance is signed, so a SYNC count
  that is behind withholds credits. The receiver also keeps the owed count of
  the interface specification (Corrupted SYNC on ``s_req``), bounds each SYNC
  step by it, and drops a flit that arrives while every credit is owed. The
  head register frees its buffer in every cycle it is valid, so the freed
  buffer is the head valid register. The owed count register takes a credit
  off when the credit register returns it, and the count that the SYNC
  bounds and the overfill check read is that register less the credit
  register. The owed count is then updated from registers only, where it
  used to wait for the credit decision of the cycle and, through the freed
  buffer, for the admission decision.
- ``s_hgnt`` (rfa_coh) drops nothing and keeps no balance
  (``KEEP_BALANCE`` = 0), so each freed grant queue entry returns its credit
  directly. The slice errors are queued with the flit, and the head logic
  judges them, because a GRANT beat with bad data slices is still filled,
  with every granule poisoned.
- ``s_snp`` (rfa_coh) drops a flit with a parity error and returns its credit
  at once.

In every case a credit also goes back when the unit frees the buffer (the
input FIFO head, the grant queue head or the snoop slot).

Errors and configuration
------------------------

Every unit reports to rfa_err on pulses: ``*_ce`` and ``*_ue`` with a RAM id,
syndrome and row, ``ig_par_err``, ``ig_prot_err``, ``co_home_err`` with a
code, ``co_tmo``. rfa_err keeps the quarantine map and drives
``er_quarantine`` (256, one bit per way, index {set, way}) to rfa_cache.
rfa_regs drives ``cfg_*`` registers to every unit and reads counters from
rfa_err and status from the others.

RAM instances
-------------

The testbench flips stored bits through each behavioral model's injection
registers. Row numbering is given for each RAM.

==========================================  ======================  ======================
instance                                    words x bits            row
==========================================  ======================  ======================
u_cache.gen_bank[b].u_ram (b = 0 to 7)      256 x 73                {set, way}, bank = granule
u_tracker.u_opnd.u_opnd_ram                 64 x 266                entry
u_dedupe.u_pool_ram0, u_dedupe.u_pool_ram1  256 x 140               pool entry
u_coh.u_wb_ram                              32 x 270                {slot, beat}
gen_sync.u_sync.u_bar_ram                   256 x 40                barrier id
==========================================  ======================  ======================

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
I0     ingress    flit captured in the input register (FIFO bypassed when empty)
I1     ingress    parity, decode, legality, dedupe classification, line CAM,
                  tag lookup and pin, allocation decision, window state update
I2     tracker    entry written, operands written, entry ready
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

FADD runs four ALU stages (S8 to S11), writes in S12 and completes in S12.
CAS128 is an integer-class operation on two granules (banks ``b`` and
``b+1``, ``b`` even).

The dedupe window state is updated at the end of I1, so the request behind
needs no bypass for (rid, seq). The line CAM does need one, because the entry
is written in I2: the request in I1 compares its line with the I2 allocation
as well as with the stored entries (design-review finding DR1).

Ownership of state
------------------

=====================================  ==========
state                                  owner
=====================================  ==========
input FIFO, s_req credits, SYNC count  rfa_ingress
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

Request lookup (I1)
-------------------

rfa_ingress drives the lookup in I1 from its head register. rfa_tracker and
rfa_cache each register what they find, and the tracker writes the entry at
the end of I3 from those registers and the allocation.

==================  ======  ==================  ==========================================
signal              width   from, kind          meaning
==================  ======  ==================  ==========================================
lk_valid            1       ingress, decode     a request that needs a line is in I1
lk_line             46      ingress, register   line address
lk_admit            1       ingress, decode     the request in I2 is admitted
lk_alloc            1       ingress, register   the request in I3 is allocated (cache only)
ca_lk_hit           1       cache, register     the lookup record of the request in I3 hits
ca_lk_set           6       cache, register     set of the line
ca_lk_way           2       cache, register     way when hit
ca_lk_state         3       cache, register     tag state of that way, kept up to date
                                                through I2
ca_lk_snoop_wait    1       cache, register     the way is PEND and a snoop waits for
                                                its fill
==================  ======  ==================  ==========================================

The tracker no longer takes ``lk_alloc``. It learns of an admission from
``lk_admit`` in I2 and of the allocation from ``al_valid`` in I3.

Tracker stages
~~~~~~~~~~~~~~

We follow one request R, with R' one cycle behind it and R'' two cycles
behind it.

* I1. The line CAM compares ``lk_line`` with the line of every valid chain.
  When the allocation of the same cycle (R'' ahead, in I3) starts a chain,
  its line is compared too, and a match names that chain. The hit, the
  chain and the line are registered.
* I2. The registered result is compared with the allocation of this cycle
  (R in I3). When R starts a chain for the same line, R' names R's chain.
  The outcome, join or start, and the chain are registered into I3.
* I3. With ``al_valid`` the entry is written at the end of the cycle into
  the slot of the entry pick register, with its operands. A joining entry
  links behind its chain's tail. A starting entry takes the slot of the
  chain pick register and its line state from ``ca_lk_*`` and the events of
  I3 (below). The entry can be picked for issue in the next cycle.

Where the request behind finds the chain of the request ahead:

==========================  ========================================
distance from R to R'       where R' finds R's chain
==========================  ========================================
1 cycle                     I2 compare with the I3 allocation
2 cycles                    I1 compare with the I3 allocation
3 cycles or more            line CAM
==========================  ========================================

Only an allocation that starts a chain is compared. An allocation that joins
a chain leaves it in the CAM, where the request behind finds it directly. If
R is not allocated (``al_valid`` low in its I3), no compare matches, and R'
starts its own chain or joins the one it found. A request that joins a chain
never reads ``ca_lk_*``.

The entry pick and chain pick registers hold the lowest free entry and the
lowest free chain slot after the allocation, the frees and the chain end of
the cycle. The I3 allocation takes them as they are, because an entry or
slot taken in I3 is marked at the same edge at which the next pick is
registered.

Allocation room
~~~~~~~~~~~~~~~

The tracker registers two room flags at the end of every cycle, from the
entries and chain slots that are free after that cycle's allocation, frees
and chain end.

================  =========  ===================================================
signal            kind       meaning (tracker to ingress)
================  =========  ===================================================
tr_alloc_ok       register   at least one entry and one chain slot are free
tr_alloc_two_ok   register   at least two entries and two chain slots are free
================  =========  ===================================================

In the next cycle rfa_ingress admits the request in I2 with
``tr_alloc_two_ok`` when its own I3 register holds an allocation, and with
``tr_alloc_ok`` otherwise. Frees of the cycle in which the flags are read
are not counted, so the check can be one cycle late but is never generous.
Two requests to one line share a chain slot, and the flags still count two.
That costs a RETRY only while the tracker has a single chain slot left.

Chain end and joining requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A chain is released on ``tr_chain_end`` when its live count is zero, no hold
done is owed, no hold waits for a fill and no hold request matches it, as
before. It is now also released only when no admitted request names it:

* in I2, the registered result of a lookup that hit it, with ``lk_admit``,
* in I3, the allocation that joins it.

A request in I1 holds no chain, because its admission is not known yet. If
its chain ends in that cycle, the request finds the chain slot invalid in I2
(a compare of its registered chain with ``ch_valid_reg``) and starts a new
chain, unless the allocation in I3 starts one for the same line, which it
then joins. The end is picked in I1 and sent in I2, and the tag stage
applies it in I3 ahead of the lookup pin of I3, so the new chain's pin
stands. Its record still hits the way.

Requests answered RETRY or merged never hold a chain, so a stream of them
cannot keep an empty chain and the pin of its way (design review TP2). An
empty chain has no head and is never named by the set-pressure yield, and
with this rule it never needs to be.

The chain leaves the CAM at the edge that registers its end, so a lookup in
the next cycle starts a new chain, whose pin is set at the end of its I3,
after the tag stage has applied the end. ``a_end_not_joined``
(rfa_tracker_sva) asserts that no chain ends while an admitted request in
I2 or the allocation of I3 names it, ``a_lookup_chain_live`` that a lookup
in I2 whose chain is valid names a chain of its line, and
``a_join_live_chain`` that a joining allocation finds its chain valid.

Lookup record and events
~~~~~~~~~~~~~~~~~~~~~~~~

The tracker reads ``ca_lk_*`` only in I3 and only for an entry that starts a
chain. An update produced in cycle t is applied to the way in t+1, and its
event (FILL_DONE, LOST) reaches the tracker in t+1. A snoop match or yield
take of t is armed on ``ca_hold_valid`` in t+1. The record and the events of
I3 split every change to the record's way as follows, and the tag-stage
pipeline must give the same split:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - change to the way
     - reaches the tracker
     - tracker in I3
   * - update produced in I1 or earlier, decision of I2 or earlier
     - in ``ca_lk_state``
     - state decode below
   * - fill done produced in I2
     - FILL_DONE in I3, not in the record (PEND)
     - applied to the starting chain
   * - read-out read produced in I2
     - LOST in I3, not in the record (SNOOPED), and the lookup pin of I3 is
       not set
     - takes the way from the starting chain, yield or not
   * - read-out accept produced in I2
     - not in the record (HELD), no event
     - none, HELD and SNOOPED decode alike
   * - yield take produced in I2
     - arm on ``ca_hold_valid[1]`` in I3, not in the record (VALID)
     - applied, the budget is counted with no entry queued
   * - snoop match of I2
     - in the record (HELD, SNOOPED, or PEND with ``ca_lk_snoop_wait``),
       and its arm in I3
     - the arm finds a hold already set and changes nothing
   * - snoop match of I3
     - arm in I4 as CHAIN, because the tag stage counts the allocating
       record as a pin in I3
     - none, the chain takes the arm in I4
   * - update produced in I3 or later
     - events and arms from I4 on
     - none, the chain is in the table then

The tracker applies the FILL_DONE, LOST and arm events of I3, and
``co_hold_valid`` and ``co_tmo_valid`` of I3, to the starting chain by
(``ca_lk_set``, ``ca_lk_way``), as it does for chains in the table. FILL_DONE
only moves a chain that waits for its fill, LOST only a chain that holds its
line or waits for LOST, and an arm only a chain with no hold.

A LOST event of I3 takes the way from a starting chain whether or not it was
a yield. Its read-out came before the end of I3, when no chain pin was set
on the way (the line had no chain, and the pin of a chain that ended is
cleared before the lookup's I2), so it left the way INV. The tag stage must
then not set the lookup pin of I3 on that way, or the way would stay INV and
pinned with no chain naming it (design review TP1). A yield LOST of I3 takes
the way from a joined chain as from any chain, and the same rule keeps the
pin off.

The state of a starting chain comes from the record:

=====================  =============================================  =======
``ca_lk_state``        chain line state and hold                      own way
=====================  =============================================  =======
VALID                  line held, the head is ready                   yes
PEND                   waits for FILL_DONE                            yes
PEND with snoop wait   waits for FILL_DONE, hold counted at the fill  yes
HELD, SNOOPED          waits for LOST, no budget (hold done)          yes
REACQ                  asks for a line                                yes
INV or a miss          asks for a line                                no
=====================  =============================================  =======

``ca_lk_snoop_wait`` carries a snoop that matched the PEND way before the
chain existed, for example after a miss timeout emptied the line's last
chain (design review TP6). Its arm and hold request found no chain, so the
new chain starts with its hold waiting for the fill, and FILL_DONE counts a
budget of at most four from the entries queued then. A hold request that
rfa_coh sends after the chain starts is matched as usual. One that came
earlier was answered as for an empty chain, and the chain then sends no done
of its own but still stops issuing when its budget is spent.

A record whose line has a miss acknowledged while the request is in I1 to
I3 is never read, because the line's chain is then in the CAM. It needs a
queued head to ask for a line, and after the acknowledge it keeps its
entries at least until the fill or a miss timeout, far longer than three
cycles.

Allocation (I2)
---------------

rfa_ingress decides in I1 from ``tr_alloc_ok`` (at least one entry is free
after the I2 allocation), the dedupe answer and legality, and drives the
allocation from its I2 register.

============  ======  ==========  ==============================================
signal        width   from        meaning
============  ======  ==========  ==============================================
tr_alloc_ok   1       tracker     an entry can be allocated in the next I2
al_valid      1       ingress     allocate an entry
al_rid        7       ingress
al_seq        8       ingress
al_opc        5       ingress
al_size       2       ingress
al_addr       52      ingress
al_opnd       256     ingress     operands, written to the operand RAM
al_pool       8       ingress     pool entry reserved in I1
============  ======  ==========  ==============================================

Barrier operations take no entry. They go from the ingress I2 register to
rfa_sync on ``bo_valid``, ``bo_rid``, ``bo_seq``, ``bo_opc``, ``bo_opnd``
(16 bits) and ``bo_pool``. ``sy_bar_ready`` (rfa_sync) is low while the
clearing walk runs, and rfa_ingress answers RETRY then.

Deduplication (I1)
------------------

=================  ======  ==========  ===============================================
signal             width   from        meaning
=================  ======  ==========  ===============================================
dq_valid           1       ingress     classify (comb)
dq_rid             7       ingress
dq_seq             8       ingress
dq_ack             8       ingress     cumulative ack, applied first
dq_ack_only        1       ingress     ACK opcode, no classification (comb)
dd_class           2       dedupe      NEW, MERGE, REPLAY or OUTSIDE (comb)
dd_pool_ok         1       dedupe      a pool entry may be reserved, reserve rule
                                       included (comb)
dd_pool_idx        8       dedupe      the entry that would be reserved
dd_ack_err         1       dedupe      the ack covered an IN_FLIGHT or FREE slot (comb)
dq_commit_new      1       ingress     mark IN_FLIGHT and reserve dd_pool_idx (comb)
dq_commit_replay   1       ingress     start a replay of the DONE slot (comb)
=================  ======  ==========  ===============================================

``dq_commit_new`` is asserted only with ``dd_class == NEW``, ``dd_pool_ok``
and (for non-barrier operations) ``tr_alloc_ok``. Every update lands at the
end of I1.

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
margin at full size. Every signal it sends to another unit leaves a tracker
register, and every signal it receives leaves a register of its sender or a
small decode of registers, so no decision of another unit reaches a tracker
register in the same cycle. The request stage is described under the
request lookup above. The two picks that once met late cache signals now
meet registers: the issue limits (below) and the miss acknowledge (see the
miss handshake).

Inputs and the tracker logic behind them:

.. list-table::
   :header-rows: 1

   * - signal
     - driven from
     - tracker logic behind it
   * - ``lk_valid``, ``lk_line``
     - ingress head register, through a small decode for ``lk_valid``
     - line CAM, I1 compare with the I3 allocation, I2 registers
   * - ``lk_admit``
     - decode of ingress registers and registered room flags, about 300 ps
     - join guard of the chain end
   * - ``al_*``
     - ingress I3 registers
     - entry write, operand RAM write, I1 and I2 compares
   * - ``ca_lk_hit``, ``ca_lk_set``, ``ca_lk_way``, ``ca_lk_state``
     - registers of the tag stage, valid in I3
     - state decode, compare with the events of I3, next state of a
       starting chain
   * - ``ca_rd_ok``, ``ca_wr_ok_int``, ``ca_wr_ok_fp``
     - register of rfa_cache_issue
     - issue pick, bank claim pick
   * - ``ca_cmp_ok_int``, ``ca_cmp_ok_fp``
     - registers, then a 2:1 select by ``is_valid`` and an AND
     - issue pick, bank claim pick
   * - ``ca_set_usable``
     - register of the tag stage
     - miss, wait and yield picks
   * - ``ca_miss_ack``, ``ca_miss_set``, ``ca_miss_way``
     - registers of the tag stage, one cycle after the acknowledge
     - a 2:1 select in front of the miss registers, next state of the
       chain presented in the previous cycle
   * - ``ca_ev_*``, ``ca_ev_lost_yield``, ``ca_hold_*``
     - registers of rfa_cache
     - chain update

Outputs, all of them registers. Each takes the default share of 470 ps for
the clock to output and the wire, so none needs its own entry in the share
list of the synthesis constraints.

.. list-table::
   :header-rows: 1

   * - signal
     - kind
     - share
   * - ``tr_alloc_ok``, ``tr_alloc_two_ok``
     - register
     - 470 ps
   * - ``tr_miss_valid``, ``tr_miss_line``, ``tr_miss_new``
     - register
     - 470 ps
   * - ``is_*`` (``is_bank`` is a slice of the offset register)
     - register
     - 470 ps
   * - ``tr_claim_*``
     - register
     - 470 ps
   * - ``op_valid``, ``op_opnd``, ``op_dbe``
     - register after the operand RAM check
     - 470 ps
   * - ``tr_press_*``, ``tr_rdo_wait``, ``tr_chain_end_*``,
       ``tr_hold_done_*``, ``tr_tret_*``
     - register
     - 470 ps
   * - ``tr_ce``, ``tr_ue``, ``tr_err_syndrome``, ``tr_err_row``
     - register
     - 470 ps

The tracker no longer receives the late shares of ``lk_alloc`` (1850 ps),
``ca_lk_hit``, ``ca_lk_way``, ``ca_lk_state`` (2000 ps), ``ca_miss_ack`` and
``ca_miss_way`` (1950 ps). Their senders give the new figures.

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

Miss handshake
^^^^^^^^^^^^^^

The tracker presents a miss from registers and keeps the one it presented
in the previous cycle, so that it knows which chain a late acknowledge
names.

==================  ============================================================
register            contents
==================  ============================================================
miss valid, line    the presented miss (``tr_miss_valid``, ``tr_miss_line``)
miss chain          its chain
miss new            ``tr_miss_new``, the chain differs from the one presented
                    in the previous cycle, or none was presented then
last valid, chain   the miss presented in the previous cycle
==================  ============================================================

In every cycle the tracker picks the oldest head that needs a line, on a set
with a usable way or with its own REACQ way (MC11), from registered chain
state and ``ca_set_usable``. Two age picks run side by side, the oldest of
all and the oldest other than the last chain. ``ca_miss_ack`` is the cache's
acknowledge of the miss presented in the previous cycle. It selects the
second pick and applies the acknowledge to the last chain, which then waits
for its fill on (``ca_miss_set``, ``ca_miss_way``). That chain is never
presented again from the next cycle on. Its presentation in the cycle of the
acknowledge is ignored by the cache, which never acknowledges two cycles in
a row.

A miss presented with ``tr_miss_new`` is presented again in the next cycle
while its chain still needs a line, even when an older head has become
eligible. The cache acknowledges only a miss that is not new. Without this
rule two heads whose sets are usable in alternate cycles could swap places
in every cycle and never be acknowledged.

Two misses A and B waiting together run as follows:

=====  ===============  ===================================================
cycle  presented        event
=====  ===============  ===================================================
t0     A, new
t1     A                the cache acknowledges A and registers it
t2     A                the tracker sees the acknowledge, A waits for its
                        fill, the pick leaves A out
t3     B, new
t4     B                the cache acknowledges B
=====  ===============  ===================================================

That is one acknowledge every three cycles while misses wait, against 0.12
per cycle needed. A miss that finds a free miss buffer is acknowledged at
the earliest in the second cycle it is presented, one cycle later than
before.

The acknowledged chain cannot change between its presentation and the
acknowledge. A chain that needs a line has a queued head and live entries,
so it is neither released nor reused. A timeout names a way with a fill
pending, a LOST event changes only a chain that holds its line or waits for
LOST, and an arm only a chain on a way that a snoop or yield can take, none
of which is a chain that asks for a line. An allocation in I3 can link an
entry into it in the same cycle, which adds to its queue and leaves its line
state alone.

Stale-cycle hazards
^^^^^^^^^^^^^^^^^^^

Each register on the boundary leaves a cycle in which one side acts on older
information. We handle and assert them as follows (checks in rfa_tracker_sva
unless another checker is named):

.. list-table::
   :header-rows: 1

   * - hazard
     - handling
     - check
   * - two requests to one line in consecutive cycles, or two cycles apart
     - I2 compare and I1 compare with the I3 allocation
     - ``a_one_chain_per_line``, ``a_line_order``
   * - a chain end while a request to its line is in I1, I2 or I3
     - the join guard of the chain end for admitted requests in I2 and I3, a
       new chain for a request in I1
     - ``a_end_not_joined``, ``a_lookup_chain_live``, ``a_join_live_chain``
   * - the lookup record one cycle older than the entry write
     - I3 events applied to the starting chain, allocating record counted as
       a pin in I3 by the tag stage
     - ``a_ready_chain_owns_way`` (rfa_way_wait_sva, bound to ``rfa_top``)
   * - room flags registered a cycle before the admission
     - two flags, the second for an allocation ahead in I3
     - ``a_alloc_free_entry``, ``a_room_flags_nested``, ``a_room_flags``
       (rfa_tracker_formal_sva)
   * - the acknowledge seen one cycle after the presentation
     - the last chain register, two picks selected by the acknowledge
     - ``a_miss_ack_rule``, ``a_miss_ack_needs_line``, ``a_miss_not_repeated``
   * - a new miss replaced before it could be acknowledged
     - a new miss is kept for one more cycle
     - ``a_miss_new_exact``, ``a_new_miss_kept``
   * - a yield and a new miss on one way
     - LOST reaches the old chain two cycles before the acknowledge reaches
       the new one
     - ``a_chain_way_unique`` (rfa_tracker_formal_sva), ``a_yield_way_dropped``
   * - a read-out read of I2 against the lookup pin of I3
     - LOST of I3 takes the way from the new chain, the tag stage sets no pin
     - ``a_yield_way_dropped``, ``a_ready_chain_owns_way`` and
       ``a_pinned_way_owned`` (rfa_way_wait_sva)
   * - a snoop on a PEND way before its chain starts
     - ``ca_lk_snoop_wait`` starts the chain with its hold counted at the fill
     - ``a_ready_chain_owns_way``
   * - issue limits and the bank claim, as before
     - registered limits, claim one cycle late
     - ``a_limits_exact``, ``a_cq_room`` (rfa_cache_sva),
       ``a_blocked_head_issues``

Worked cases in the tracker
^^^^^^^^^^^^^^^^^^^^^^^^^^^

We worked the following cases through the new pipeline:

- DR1, two requests for one line. One cycle apart, R' in I2 compares its
  registered CAM result with R in I3 and names R's new chain. Two cycles
  apart, R'' in I1 compares with R in I3. From three cycles on R's chain is
  in the CAM. If R joined an old chain, the CAM finds that chain for both.
  If R is answered RETRY, R' starts its own chain. A copy of one sequence
  is classified by rfa_dedupe and rfa_ingress and takes no entry when it is
  a MERGE.
- DR2, a request that hits an idle line while a snoop or victim pick takes
  the way. A snoop in I1 or I2 is in the record, which then reads SNOOPED,
  and the new chain waits for LOST. A snoop in I3 finds CHAIN through the
  allocating record and the way goes HELD, so the new chain counts a budget
  from the arm of I4 and the read-out waits for its atomics. A victim pick
  in I1 that takes the way turns the record into a miss, and the chain asks
  for the line again. A victim pick in I2 or I3 never takes a way named by
  a hitting record.
- A chain end and a request to its line. The end is not picked while an
  admitted request in I2 or I3 names the chain. A request in I1 whose chain
  ends, and a lookup after the end, start a new chain, and its pin is set
  after the tag stage has applied the end.
- A chain end and a victim pick on one way. The tracker sends an end only
  for a chain with no live entry and no joining request, and the tag stage
  applies the pin clear one cycle after it arrives, as an update record
  (see the tag-stage pipeline for the pick).
- RT7, a chain end picked in the cycle C in which a yield read-out reads
  its banks. The read-out record is applied in C+1, where LOST reaches the
  tracker and the chain end arrives at the tag stage, which drops it. In
  C+1 the tracker applies the LOST event to the end it picks, so it sends
  none for the way. The freed way is offered to the victim pick from C+2,
  and an acknowledge made then reaches the tracker in C+3, two cycles after
  the old chain dropped the way.
- A yield and a new miss on one way. As in RT7, the old chain drops the way
  at the end of C+1 and the new chain takes it at the end of C+3 at the
  earliest, so no cycle has two chains on the way.
- A read-out read in the I2 of a request for the line (design review TP1).
  LOST of I3 takes the way from the starting or joined chain, and the tag
  stage sets no lookup pin on the emptied way.
- A snoop that waits on a PEND way before the line's chain starts (design
  review TP6). The record carries the snoop wait, and the chain counts its
  budget at FILL_DONE.
- TR1, a chain that ends while its way is HELD. A HELD way is no victim
  candidate. A request that starts a new chain on the line reads HELD in
  its record and waits for LOST with no budget.
- TR2, the miss path. ``tr_miss_line`` and ``tr_miss_new`` leave tracker
  registers, the cache decides against its registered candidate and
  registers the acknowledge, and in the tracker ``ca_miss_ack`` only
  selects between two picks.
- A snoop between the read and the write of an atomic. The atomic's chain
  pins the way, the snoop finds CHAIN, and the hold is armed and counted
  one cycle after the match as before.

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

The request stage adds one cycle, I3, and the pick and everything after it
are unchanged. We ran the bench ``top_targets``, which holds the tests of
``make perf-hit-latency``, ``make perf-contended-add`` and ``make
perf-distinct-miss``, on this tracker merged with the registered request
stage, tag stage and coherence agent.

.. list-table::
   :header-rows: 1

   * - target
     - before
     - after
     - why
   * - hit latency, at most 14 cycles
     - 12 cycles
     - 13 cycles
     - the entry is written at the end of I3 and picked in the next cycle
   * - contended 64-bit ADD, at least 0.9 per cycle
     - 1.000
     - 1.000
     - each request links behind the one ahead through the I2 compare, and a
       successor is eligible in the cycle after its head
   * - distinct-line misses, at least 0.12 per cycle
     - 0.126
     - 0.127
     - one acknowledge every three cycles is far above the rate, and
       miss-buffer occupancy still sets it
   * - fault seeds, no lost or duplicated update
     - all pass
     - not run
     - the benches ``top_faults_seed1`` to ``top_faults_seed8`` were not run
       for this change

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
                          usable way or with its own REACQ way (register)
tr_miss_line      46      (register)
tr_miss_new       1       tracker: the presented miss differs from the one of the
                          previous cycle (register)
ca_set_usable     64      cache: the set has a victim candidate (register)
co_mb_ok          1       coh: a miss buffer with a free writeback slot exists,
                          and no writeback of the line presented in the previous
                          cycle is outstanding (register)
ca_miss_ack       1       cache: victim picked and MB taken (register, one cycle
                          after the acknowledge)
ca_miss_set       6       (register)
ca_miss_way       2       (register)
ca_mb_alloc       1       cache to coh, with the victim: ca_vic_valid,
                          ca_vic_line, and the new line
================  ======  ======================================================

On ``ca_miss_ack`` the way becomes PEND with the new tag and its fill pin,
rfa_coh takes its lowest free miss buffer, sends ACQUIRE_UNIQUE and, for a
valid victim, asks for the victim's read-out into that buffer's writeback
slot. The fill of a way waits until the read-out of its victim has read
every bank (second review, SR2).

The tracker presents a miss from its registers in every cycle in which a
head needs a line. It applies ``ca_miss_ack`` to the miss it presented in
the previous cycle and never presents that miss again from the cycle after
the acknowledge. A new miss is kept for one more cycle, so that the cache
has a cycle in which it may acknowledge it. The tracker pipeline gives the
registers and an example.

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
  step by it, and drops a flit that arrives while every credit is owed.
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

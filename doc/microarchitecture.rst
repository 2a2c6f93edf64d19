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
S10    cache      integer write, completion of every atomic to rfa_resp
S11    resp       pool capture, m_rsp flit registered out
=====  =========  ===============================================================

The S stages keep the names they had when the request stage ended in I2, so
for an uncontended hit stage Sn falls in cycle n + 1. The response flit is
on ``m_rsp`` in cycle 13.

FADD runs four ALU stages (S8 to S11) and writes in S12. It completes in S10
like an integer operation, because its answer is the old value, which S9
already has, so the FADD response is also on ``m_rsp`` in cycle 13.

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
it is SNOOPED. The chain pin is set at the end of I3 for an allocated request
whose lookup record hits the way, and cleared by ``tr_chain_end`` in the
cycle after the chain end arrives. A clear and a set applied in one cycle
leave it set. A victim pick also sets it for the chain of the new line, and
a yield read-out clears it.

A victim candidate is an INV, VALID or REACQ way that is neither pinned nor
quarantined. A PEND, HELD or SNOOPED way is never a candidate, whatever its
pins, so a chain that ends while its way is under a hold leaves the way out
of the pick until the read-out. An empty way (INV, or REACQ without a chain)
is taken first, then the least recently used.

Changes to one way take effect in this order within a cycle: the update
records registered in the cycle before (chain ends, writes, scrub pins,
read-outs, yield takes and, last, fill completion), then the lookup pin, the
snoop match and the victim pick. The tag-stage pipeline below says what each
decision sees.

Cache modules
-------------

rfa_cache is split along its stages. The top module keeps the pipeline
wiring and the data banks with their SECDED encoders and decoders, so the
banks stay at ``u_cache.gen_bank[b]``.

=================  ============================================================
module             contents
=================  ============================================================
rfa_cache          pipeline wiring, data banks
rfa_cache_stages   atomic stage registers S5 to S12, in-flight way check for
                   read-outs, scrub and victim read-outs
rfa_cache_port     bank port choice for the S5 read, fill, scrub rewrite and ALU
                   write, read tracking to S7
rfa_cache_done     completion output of S10, write event and MON_ARM arm of S10
                   and S12, the MON_ARM hold
rfa_cache_tags     tags, way states, pins, next state, replacement tree, hold arm
rfa_cache_update   update records of the tag stage, stale chain end drop
rfa_cache_match    snoop match and its registered result
rfa_cache_lookup   lookup records of I1 to I3, ``ca_lk_*``
rfa_cache_victim   victim candidate of each set, the victim pick and the registered
                   acknowledge
rfa_cache_yield    set-pressure yield and quarantine scan, inside the tag stage
rfa_cache_issue    bank-slot reservations, issue limits, pseudo-operation choice
                   for the next cycle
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

Every tag decision reads registers, the ports of its own request, and a few
decodes of registers of its own cycle (the pseudo-operation and the yield
taken in the cycle, and the lookup pin of I3). The pipeline updates of a cycle
are registered as update records at the end of the cycle in which they are
produced, and they meet the decisions only in the next cycle. The earlier
stage applied all nine update ports to all 256 ways ahead of the decisions,
and the ports were themselves decided late in the cycle by the issue logic,
so ``make synth`` found paths from the fill-done register through the
read-out acceptance and that view into the victim candidate registers
(-993 ps) and into the tracker's chain end (-1020 ps).

Update records
^^^^^^^^^^^^^^

The tag stage (rfa_cache_update) keeps one record per update port, each a
valid bit, the (set, way) index and the few data bits the update needs.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - record
     - produced by
     - effect on the way, applied in this order
   * - chain end
     - ``tr_chain_end_*`` (tracker register)
     - chain pin cleared
   * - write, write1
     - S10 or S12 write of an atomic
     - dirty (status OK), uncorrectable-seen bit
   * - scrub pin set
     - scrub taken by the pseudo pipeline
     - scrub pin set
   * - scrub pin clear
     - S8 scrub rewrite
     - scrub pin cleared, uncorrectable-seen bit
   * - read-out accept
     - read-out taken by the pseudo pipeline
     - PEND: read-out-due cleared, otherwise SNOOPED
   * - read-out read
     - S5 of a snoop or yield read-out
     - INV (yield, chain pin cleared) or REACQ/INV by the chain pin
   * - yield take
     - ``ca_yld_valid`` with ``co_yld_ready``
     - HELD, yield bit set
   * - fill done
     - second fill beat written
     - VALID, or HELD after a snoop wait, fill pin cleared

An update produced in cycle t is registered at the end of t. In t+1 the
next-state logic of the way it names applies it first, in the order of the
table, and then the decisions of t+1 that name the way, in the order lookup
pin, snoop match, victim pick. The state registers therefore show an update
produced in t from t+2 and a decision made in t from t+1. The cache events
(``ca_ev_*``) are registered from the same update signals, so an event
reaches the tracker in the cycle its record is applied.

A decision of t+1 reads the state registers of the four ways of its own set
and compares the registered records with those four ways. We call the result
the corrected state of the set. Only the next-state logic applies the records
to all 256 ways, and it ends in registers. The record layout and the update
functions are shared by the tag-stage modules through one header
(``rfa_cache_way.vh``).

A chain end that arrives in the cycle after a yield read-out of its way comes
from the old chain and is dropped when it is registered (RT7).

Decisions
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - decision (cycle t)
     - reads
     - seen by others
   * - snoop match
     - ``co_snp_line``, corrected state of its set, the lookup pin of I3, the
       scrub and the yield taken in t
     - state from t+1, ``ca_snp_kind``, ``ca_snp_set``, ``ca_snp_way``
       registers in t+1, hold arm in t+1
   * - request lookup (I1)
     - ``lk_line``, tags and corrected state of its set
     - lookup record, ``ca_lk_*`` registers in I3
   * - lookup pin (I3)
     - I3 lookup record, ``lk_alloc``, read-out read record
     - chain pin from I3+1
   * - victim pick
     - ``tr_miss_line``, ``tr_miss_new``, ``co_mb_ok``, ``ca_miss_ack``,
       ``ca_set_usable``, registered candidate of the miss set, corrected
       state and tags of that set, records, the I3 record, ``co_snp_line``,
       the registered snoop take and quarantine request of t-1, the scan
       pointer, ``er_quarantine``, and the scrub, read-out accept and yield
       take of t
     - way PEND from t+1, ``ca_miss_*``, ``ca_vic_*``, ``ca_mb_*`` registers
       in t+1
   * - candidate
     - corrected state of t with the lookup pin of t, replacement tree after
       the lookup touch of t, I2 record, ``er_quarantine``, the registered
       quarantine request of t-1
     - register, used in t+1
   * - ``ca_set_usable``
     - next state of t, ``er_quarantine``, the quarantine requests of t-1
       and t
     - register, used in t+1
   * - yield load
     - ``tr_press_*``, ``ca_set_usable``, corrected state of the named set
       or scan way
     - ``ca_yld_set``, ``ca_yld_way``, ``ca_yld_line`` registers
   * - yield keep
     - next state before the victim pick, of the way that the yield names in
       the next cycle, formed from that way's registers
     - ``ca_yld_valid``, the AND of the open yield and its keep flag
   * - quarantine scan
     - corrected state of the scan way, ``er_quarantine``
     - ``ca_qrt_*`` registers

The scrub start and the read-out accept of t are the pseudo-operation that
rfa_cache_issue chose in t-1 and the pseudo pipeline takes in t, so they are
decodes of registers when the tag stage reads them. A yield is taken in a
cycle in which ``ca_yld_valid`` (a decode of tag-stage registers) and the
register ``co_yld_ready`` are both high.

The way state that rfa_cache_issue and rfa_cache_pseudo read
(``way_state``, ``way_pinned``, ``way_rdo_due``, ``way_dirty``,
``way_victim_dirty``, ``way_yield``) is the state registers with the update
records applied, which is the state at the start of t without the decisions
and updates of t. The dirty flag of a read-out (``ca_rdo_dirty``, and the
victim-dirty flag of a victim read-out) is taken from it in S5 of the
read-out. A read-out is taken only when no atomic on the line is in flight,
and an atomic leaves that check after its write in S10, so S5 of the
read-out comes at least three cycles after the write record was applied.

Same-cycle meetings
^^^^^^^^^^^^^^^^^^^

An update produced in t is not seen by a decision of t through the records,
and it is applied after that decision. In the earlier stage it came first. For
every update and decision that can name one way in one cycle, the outcome is:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - meeting in t
     - outcome
     - check
   * - chain end and snoop match
     - The match still sees the chain pin, so it reports CHAIN, makes the
       way HELD and arms the hold in t+1 for a chain that has ended. The end
       clears the pin in t+1, and the tracker answers the hold as for an
       empty chain (TR1). Before, the match saw the end and took the way as
       IDLE.
     - ``a_snoop_arm_way``
   * - chain end and hold done
     - An end picked in t and the direct done of a hold on that chain can
       both reach their ports in t+1. rfa_coh matches the done by set and
       way and the read-out is loaded one cycle after the done at the
       earliest, while the end record is applied in t+2, so the read-out
       finds the pin cleared, as after a hold on no chain.
     - none needed
   * - chain end and lookup pin in I3
     - Cannot happen. The chain end of t was picked in t-1, when a request
       in I3 in t was in I2 and had found the chain in its CAM lookup, and
       the tracker picks no end for a chain that a request in I1 or I2
       joins.
     - ``a_chain_end_not_on_new_pin``
   * - chain end and victim pick
     - A chain-pinned way is no candidate. The only chain end for an
       unpinned way is the stale one after a yield read-out (RT7). It is
       dropped, and a record is applied ahead of the pick anyway.
     - ``a_victim_own_line``
   * - write and victim pick
     - Cannot happen. A chain ends only after rfa_resp has freed its last
       entry, which follows the entry's write, so a written way is chain
       pinned until after the write record is applied.
     - ``a_write_not_on_victim``
   * - scrub start and snoop match
     - The match counts the scrub pin of the scrub taken in t, reports CHAIN
       and makes the way HELD, as the earlier stage did. The read-out waits
       for the scrub.
     - ``a_scrub_pin_owned``
   * - scrub start, read-out accept or yield take and victim pick
     - A scrub is dropped at its take when ``tr_miss_valid`` names its set
       (Pseudo-operation choice), and a miss is picked only in its second
       cycle shown, so a scrub start never meets a pick of its set in that
       cycle or the next (TP5). A read-out is accepted only on a PEND, HELD
       or SNOOPED way, which is no candidate. A yield takes only a
       chain-pinned or quarantined way, but its keep flag misses a chain end
       of the cycle before the take. The candidate chosen in the take cycle
       then sees the way free and not the take, and the yield take record
       vetoes it in the next cycle, and the tracker asks again.
     - ``a_victim_no_scrub_pin``, ``a_pick_not_on_scrub_start``,
       ``a_pick_not_on_accept``, ``a_pick_not_on_yield_take``
   * - scrub clear and snoop match
     - The match sees the scrub pin and reports CHAIN with a hold for a way
       without a chain, as the earlier stage did for a snoop in the cycle a
       scrub started. The tracker answers it as an empty chain.
     - none needed
   * - read-out accept and snoop match
     - The match finds HELD and reports CHAIN without an arm, as it does one
       cycle before the accept.
     - none needed
   * - read-out read and snoop match
     - The match finds SNOOPED and reports GONE, which rfa_coh answers as a
       miss, as it answered MISS before.
     - none needed
   * - read-out read and lookup pin in I3
     - The read-out record empties the way in t, and LOST takes the way from
       the starting or joining chain in t, so the pin of I3 is not applied.
       A read-out read in t (applied in t+1) finds the pin and leaves the way
       REACQ, and LOST of t+1 reaches the chain in the table (TP1).
     - ``a_pin_not_on_empty_way``
   * - yield take and snoop match
     - The match counts the yield taken in t, so it finds the way HELD with
       its yield bit and reports CHAIN without an arm. The way goes HELD once,
       and only the yield arms the hold. rfa_coh gets CHAIN on a way under a
       yield, as when the snoop came one cycle later, and answers the snoop
       from the yield's writeback slot (Set-pressure yield).
     - ``a_one_arm_per_way``
   * - fill done and snoop match
     - The match finds PEND, sets the snoop wait and arms the hold. The fill
       then makes the way HELD.
     - none needed
   * - chain end or scrub start and yield keep
     - The keep flag of ``ca_yld_valid`` is registered from the next state
       before the victim pick, so it misses the records of its cycle. A
       yield can then be taken on a way whose chain has just ended, which
       empties an idle line, or whose scrub has just started, and the
       yield's read-out waits for the scrub.
       A snoop match of the cycle before is in the next state and withdraws
       the yield.
     - ``a_yield_on_valid_way``
   * - victim pick and yield keep
     - The keep flag does not see the pick of its cycle, and no pick takes
       the way whose flag is loaded as kept for a yield that is open or
       opens. A pressure yield's way holds a chain pin. The pick takes only
       unpinned ways, it vetoes the I3 pin of its cycle, and no update
       record sets a chain pin. An eviction yield's way is quarantined, and
       a quarantine bit never clears (interface specification, Quarantine).
       The pick takes a quarantined way only as the REACQ way of its own
       line, and the flag keeps only a VALID way. With no yield open the
       flag is not read.
     - ``a_keep_not_on_pick``
   * - fill done or read-out read and victim pick
     - Cannot happen. These name PEND or SNOOPED ways only, and a candidate
       is INV, VALID or REACQ in the corrected state it was chosen from.
     - ``a_victim_not_held``

Decisions of t+1 then see the records of t. The victim pick vetoes its
candidate when a scrub pin set, read-out accept or yield take record names
it, because the candidate was chosen before the record existed. The snoop
match and the yield checks read the corrected state and need no rule. The
victim pick and the candidate have rules of their own, given next.

The keep flag was taken from the next state after the pick until the
whole-block ``make synth`` of 48d8f22 missed 2.35 ns by 119.0 ps (slow
corner, before placement). The path ran from the update record register
(``u_update.upd_index``) through the next way state, the issue and
pseudo-operation logic, the victim pick and the pick's write into the next
way state, into ``u_yield/yield_keep_reg``. The next paths had +4.4 ps (to
``ca_lk_hit``) and +27.6 ps (``ca_lk_state``). With the flag taken before the
pick, ``make synth`` of 453120f gives +5.0 ps on the same path, which is the
worst of the block, and +28.8 ps into ``ca_lk_hit``.

One-way reads
^^^^^^^^^^^^^

The yield keep flag and the I2 lookup record each need the next state of one
way whose index comes from registers (the way of the open yield, the press
way or the scan way, and the way of the I2 record). They form it from that
way's own registers instead of selecting it from the next state of all 256
ways:

* the way's record is selected from the state registers by its index,
* the update records that name the way are applied in the order of the
  record table,
* the lookup pin and the snoop match of the cycle, and for the lookup record
  also the victim pick, are applied when their index equals the way.

The result equals the next state of that way in every cycle, so no decision
and no port changes. The 256-to-1 selects now read registers, and a decision
of the cycle meets only an index compare. Before, the snoop match and the
victim pick ran through the select, and on 453120f these were the three
worst paths of the block: +5.0 ps into ``yield_keep_reg``, +28.8 ps into
``ca_lk_hit`` and +52.1 ps into ``ca_lk_state``. The unit run after the
change is given in Implementation, Tag-stage timing.

Victim candidate
^^^^^^^^^^^^^^^^

Each set registers one candidate way at the end of every cycle, and the pick
of the next cycle selects it by the set bits of ``tr_miss_line``. Only the
way is registered. Whether the candidate holds a line to read out (a VALID
way, ``ca_vic_valid``) is read in the pick cycle from the corrected state of
the four ways of the miss set, from which the pick also finds the line's own
REACQ way. The records of the pick cycle cannot turn a candidate into a VALID
way or out of one without a veto below, so this gives the flag that the next
state of the cycle before would have given.

The candidate chosen in t is an INV, VALID or REACQ way without a pin in the
corrected state of t, with the lookup pin of t applied. An empty way (INV, or
REACQ without a chain) goes first, then the replacement tree after the lookup
touch of t picks among the others, and the way of the I2 record is left out
when the set has another. A way quarantined in ``er_quarantine`` or named by
the quarantine request of t-1 (``ca_qrt_valid`` in t) is never a candidate.

``ca_set_usable`` is registered from the next state of t, which is the
corrected state with every decision of t applied (lookup pin, snoop match,
victim pick and quarantine request). A decision only takes ways out of use,
so the usable ways of the next state are a subset of those the candidate was
chosen from. When ``ca_set_usable`` of a set is high in t+1, its candidate
was therefore a legal candidate in the corrected state of t. In t+1 it is
still one, unless the pick of t (``ca_miss_ack`` in t+1), the registered snoop take,
``ca_qrt_valid`` or the yield take record names it, and each of these vetoes
the pick. A scrub pin set or read-out accept record can name it too, but
never while a miss of the set can be acknowledged (below). The proof of the
tag stage carries this as its candidate invariant.

Three decisions of t are not seen by the candidate of t, so that the
candidate does not wait for the latest logic of the cycle. The pick of t+1
covers each:

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - decision of t
     - handled in t+1
     - check
   * - victim pick
     - No pick is made in t+1, because no acknowledge follows another. The
       candidate chosen in t+1 reads the way as PEND.
     - ``a_ack_spacing``, ``a_victim_no_fill_pin``
   * - snoop match that takes a way (IDLE or CHAIN)
     - The take and its way are registered at the end of t, and the pick of
       t+1 vetoes a candidate that the snoop took. From t+1 the state
       register shows the way SNOOPED or HELD.
     - ``a_victim_not_held``
   * - quarantine request
     - ``ca_qrt_valid`` and its way are registers in t+1, and the pick vetoes
       that way. From t+2 rfa_err shows the way in ``er_quarantine``, and the
       candidate chosen in t+1 already leaves it out.
     - ``a_victim_not_quarantine_due``

The victim pick of t vetoes its candidate when any of the following holds.
Each is a register, a decode of registers or an update record, and none is a
decision of t.

- ``ca_set_usable`` of the miss set is low.
- The way is named by ``ca_qrt_valid``, or is the way under the quarantine
  scan pointer in t with the uncorrectable-seen bit set in its corrected
  state.
- The yield take record names the way.
- The snoop match of t-1 took the way.
- The snoop presented in t has the line of the way's tag. The match of t is
  not read, and this compare holds for every way it can take. It also
  refuses a pick of an INV or REACQ way whose old tag equals the snoop's
  line, which only costs the tracker another try. The tags of the four ways
  of the miss set are compared with ``co_snp_line`` side by side with the
  compare against ``tr_miss_line`` that finds the own REACQ way, and the
  candidate way selects the result, so the veto adds no tag select to the
  pick.
- The way is that of an allocated I3 record.

A vetoed pick makes no acknowledge, and the tracker presents the miss again.

The pick has no veto for a quarantined way, a scrub start of t or t-1, a
read-out accept of t or t-1, or a yield take of t, and rfa_cache_victim has no
input for them. The tag-stage proof shows
that none of these names the candidate it takes, with these rules of the
other units as assumptions:

- rfa_err sets a map bit only in the cycle after ``ca_qrt_valid`` names the
  way, so a way in ``er_quarantine`` was left out by the candidate or is
  named by ``ca_qrt_valid``.
- rfa_cache_issue drops a scrub at its take when ``tr_miss_valid`` names its
  set, and the tracker shows a miss without ``tr_miss_new`` only after
  showing it in the cycle before. A scrub start of t or t-1 therefore never
  meets a pick of its set in t.

A read-out is accepted only on a PEND, HELD or SNOOPED way, and a yield
takes only a way whose keep flag was loaded from a state in which the way
was chain pinned or quarantined, so in a usable set neither names the
candidate in the cycle of the pick. The three rules are asserted in the
top-level benches (``a_quarantine_requested``, ``a_scrub_not_on_miss_set``
and ``a_miss_shown_before``), and the checker of rfa_cache asserts that the
pick takes none of these ways.

The quarantine scan and the pick of one cycle can name one way. The scan
decides from the corrected state of its way, and the pick does not wait for
that decision. It gives way whenever the scan pointer stands on its
candidate and the candidate's line carries the uncorrectable-seen bit,
whether the scan asks for the way or not. Letting the scan give way instead
would put the pick, the latest decision of the cycle, in front of the scan's
request register. The cost is one refused pick when the scan passes a marked
candidate and two when it asks for it. In one round of the scan a set can
lose at most four picks this way, one for each of its ways, and a refused
pick that lets the tracker present an older miss costs two more cycles for
the new presentation.

What a decision of t+1 sees of t, for the pick:

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - meeting
     - outcome
     - check
   * - quarantine request of t and pick of t on one way
     - The pick gives way to the scan pointer. The scan asks, and rfa_err
       quarantines the way in t+1.
     - ``a_victim_not_quarantine_due``
   * - quarantine request of t and pick of t+1
     - The candidate chosen in t and used in t+1 can name the way, and
       ``ca_qrt_valid`` vetoes it. The candidate chosen in t+1 leaves it
       out.
     - ``a_victim_not_quarantine_due``
   * - way freed by a record applied in t (read-out read, chain end)
     - The candidate chosen in t can name it, so it is picked from t+1, one
       cycle after the LOST event of a read-out reaches the tracker.
     - ``a_freed_way_held_back``
   * - record of t+1 and pick of t+1 on one way
     - A yield take record vetoes the candidate. A scrub pin set record
       never meets a pick of its set, and a read-out accept record names no
       candidate of a usable set. A chain end only frees a way. A write, fill or read-out
       read record names a pinned, PEND or SNOOPED way, which is no
       candidate.
     - ``a_victim_no_scrub_pin``, ``a_victim_not_held``,
       ``a_write_not_on_victim``
   * - scrub start, read-out accept or yield take of t and pick of t
     - They never name one way in a usable set (TP5), as above.
     - ``a_victim_no_scrub_pin``, ``a_victim_not_held``
   * - snoop match of t and pick of t on one way
     - The pick gives way to the snoop's line.
     - ``a_one_take``
   * - snoop match of t and pick of t+1
     - The registered take vetoes the candidate.
     - ``a_victim_not_held``
   * - lookup pin of t and pick of t+1
     - The candidate of t counts the pin, so it names another way or none.
     - ``a_victim_own_line``
   * - pick of t and pick of t+1
     - Not made, the acknowledge of t blocks the pick of t+1.
     - ``a_ack_spacing``
   * - candidate of t holding a line, pick of t+1
     - The read-out flag comes from the corrected state of t+1, which equals
       the next state of t for a candidate that no veto refuses.
     - ``a_victim_line_out``

Lookup record
^^^^^^^^^^^^^

The lookup moves from one combinational stage to a record kept from I1 to I3
(rfa_cache_lookup).

- I1: ``lk_line`` is compared with the tags of the four ways of its set,
  counting a way that is not INV in the corrected state. Hit, way and line are
  registered.
- I2: the record takes the next state of its way, which holds every record
  applied in I2 and every decision of I2 (lookup pin of the request ahead,
  snoop match, victim pick). The hit is dropped when that state is INV, or
  when the victim pick of I1 or of I2 gives the way to another line, because
  the pick does not look at a request before it is allocated. When the
  acknowledge of I1 or the pick of I2 gives the record's own line a way, the
  record takes that way. The next state is formed from the registers of that
  one way (see One-way reads). A PEND way is reported PEND, also under a
  snoop wait. The tracker keeps the chain of a PEND way until the fill
  (TP6), so a request for that line joins the chain and its record is not
  read. The result is registered as ``ca_lk_hit``, ``ca_lk_way`` and
  ``ca_lk_state``, with ``ca_lk_set`` from the line.
- I3: ``ca_lk_*`` are these registers. ``ca_lk_state`` equals the state
  register of the way at the start of I3. At the end of I3 the chain pin of
  the way is set when ``lk_alloc`` (an ingress register valid in I3) and
  ``ca_lk_hit``, unless a read-out read record empties the way in I3. The
  snoop match of I3 counts that pin.

What the tracker gets in I3 for its new entry:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - change
     - reaches the tracker
   * - updates produced in I1 or earlier, decisions of I2 or earlier
     - in ``ca_lk_state``
   * - fill done or read-out read produced in I2
     - FILL_DONE or LOST on ``ca_ev_*`` in I3, not in ``ca_lk_state``. A LOST
       of I3 takes the way from the chain, and the cache sets no pin.
   * - yield take produced in I2
     - ``ca_hold_valid[1]`` in I3, not in ``ca_lk_state`` (still VALID)
   * - read-out accept produced in I2
     - not in ``ca_lk_state``, which shows HELD (the read-out of a hold),
       SNOOPED (the read-out of an idle snoop) or PEND (a victim read-out),
       and has no event. The chain waits for LOST or FILL_DONE either way.
   * - snoop match of I2
     - in ``ca_lk_state`` (HELD, SNOOPED, or HELD for a snoop wait on PEND),
       and its arm on ``ca_hold_valid[0]`` in I3 belongs to the same match
   * - snoop match of I3
     - arm on ``ca_hold_valid[0]`` in I3+1, after the entry is written, as
       CHAIN because the pin counts
   * - own-REACQ victim pick of I3
     - ``ca_miss_ack`` in I3+1. The request found the missing chain in the
       CAM, so it does not read ``ca_lk_*``
   * - updates produced in I3 or later
     - events and arms from I3+1 on

A victim pick never takes the way of an I3 record with ``lk_alloc``, unless it
is the line's own REACQ way, which keeps its line. A hit in I2, whose
allocation is not known yet, and a hit in I3 without ``lk_alloc`` do not hold
the pick back, so a stream of requests answered RETRY never keeps a miss from
the only usable way of a set (TP2). To spare a line that a request is about
to use, the candidate chosen at the end of a cycle leaves out the way of that
cycle's I2 record when its set has another candidate.

Miss acknowledge
^^^^^^^^^^^^^^^^

The victim pick acknowledges in cycle t when all of the following hold:

- ``tr_miss_valid``, ``co_mb_ok`` (a register of rfa_coh), and not
  ``tr_miss_new``, so the line was also presented in t-1 and the registered
  writeback compare of rfa_coh applies to it,
- no acknowledge was made in t-1,
- the line's own REACQ way is found in the corrected state of its set, or the
  registered candidate of the set passes every veto of the victim candidate
  section above.

``ca_miss_ack``, ``ca_miss_set``, ``ca_miss_way``, ``ca_vic_valid``,
``ca_vic_line``, ``ca_mb_alloc`` and ``ca_mb_set``, ``ca_mb_way``,
``ca_mb_line`` are registered at the end of t, so the tracker and rfa_coh see
them in t+1 (``ca_mb_alloc`` equals ``ca_miss_ack``). The way is PEND with its
new tag from t+1. The tracker applies the acknowledge to the chain whose miss
it presented in t and presents another from t+2. The cache ignores the
presentation of t+1, because it acknowledged in t. An acknowledge takes at
least two cycles, and a new line presented after it at least one more, so
misses are acknowledged at most every three cycles when lines change, far
above the 0.12 per cycle of the distinct-miss target.

A miss that waits for a miss buffer is presented in every cycle and is not
new, so it is acknowledged in the first cycle in which ``co_mb_ok`` is high,
and ``ca_mb_alloc`` follows one cycle later, as it followed the combinational
acknowledge before. The tag stage therefore adds no cycle to the turnover of
a miss buffer. The cycles that rfa_coh adds are given under Miss buffer room.

A freed way is offered from the cycle after its record is applied. A yield
read-out produced in C is applied in C+1, when LOST reaches the tracker, and
the freed way is picked in C+2 at the earliest and seen by the tracker in C+3,
two cycles after the old chain dropped it.

Boundary signals
^^^^^^^^^^^^^^^^

No port of the tag stage reaches another port in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 38 22 40

   * - signals
     - kind
     - valid
   * - ``ca_lk_hit``, ``ca_lk_set``, ``ca_lk_way``, ``ca_lk_state``
     - register
     - I3 of the lookup
   * - ``ca_snp_kind``, ``ca_snp_set``, ``ca_snp_way``
     - register
     - the cycle after ``co_snp_line``
   * - ``ca_miss_ack``, ``ca_miss_set``, ``ca_miss_way``, ``ca_mb_*``,
       ``ca_vic_valid``, ``ca_vic_line``
     - register
     - the cycle after the decision
   * - ``ca_hold_valid``, ``ca_hold_set``, ``ca_hold_way``
     - register
     - the cycle after the match or the take
   * - ``ca_set_usable``, ``ca_yld_set``, ``ca_yld_way``, ``ca_yld_line``,
       ``ca_qrt_*``
     - register
     - every cycle
   * - ``ca_yld_valid``
     - AND of two registers (the open yield and its keep flag)
     - every cycle

Inside rfa_cache, ``co_snp_line``, ``tr_miss_line``, ``tr_miss_new``,
``co_mb_ok``, ``lk_line`` and ``lk_alloc`` each reach only registers of the
tag stage.

Targets
^^^^^^^

* Hit latency (at most 14 cycles). The lookup result reaches the tracker in
  I3, one cycle later, so the uncontended hit takes 13 cycles.
* Contended ADD (at least 0.9 per cycle). The line is hit and pinned, and no
  victim pick or snoop names it, so nothing changes.
* Distinct-line misses (at least 0.12 per cycle). The rate is set by
  miss-buffer occupancy, which starts with ``ca_mb_alloc`` as before, and the
  tag stage adds no cycle to it (see above). The scan pointer refuses a pick
  of a marked line for one cycle, or two when the scan asks for the
  candidate, at most four times in a round of the scan for one set. A snoop
  that takes the candidate refuses the pick of its own cycle and of the
  next.

Worked cases
^^^^^^^^^^^^

* DR1, two requests for one line in consecutive cycles. Both look the line up
  and hit the same way. In the cycle the first is in I3 it pins the way, and
  the tracker links the second behind the first. A snoop in either cycle sees
  the pin of the first, in I3 through the record and from the next cycle in
  the state register. When the line is missing, both records report a miss,
  or the own way once an acknowledge gives it one, and the tracker links the
  second behind the chain of the first.
* DR2, a hit on an idle line in the cycle a snoop takes the way. A snoop in I1
  or I2 of the request moves the way to SNOOPED, and the record shows
  SNOOPED in I3, so the tracker waits for LOST. The pin of I3 then leaves the
  way REACQ after the read-out. A snoop in I3 counts the pin and reports CHAIN,
  so the way goes HELD and the tracker arms the hold on the chain that now
  holds the request. A victim pick in I1 or I2 wins and the record reports a
  miss, so an allocated request asks for the line again. A victim pick in I3
  is vetoed when the request is allocated.
* RT7, a chain end in the cycle of a yield read-out. The read-out produced in
  C is applied in C+1 and makes the way INV. The chain end picked in C arrives
  in C+1 and is dropped when it is registered. Had it been kept, it would be
  applied in C+2 ahead of any pick of C+2, and a lookup pin of C+1 on the way
  is withheld by the read-out record. The tracker sends no chain end for the
  way from C+2 on, because it applies LOST in C+1.
* TR1, a chain that ends while its way is HELD. HELD is never a candidate, so
  the way stays out of the pick until its read-out. A chain end that meets a
  snoop match in one cycle now always leaves the way HELD, which is this case.
* TR2, the path from ``tr_miss_line`` to the acknowledge. The pick ends in
  registers and no longer reaches another unit in the same cycle. The path
  from the fill-done register through the issue logic ends in the record
  registers.
* A snoop between the read and the write of an atomic. The chain pins the way,
  so the match reports CHAIN and the read-out waits for the atomic. The
  read-out's dirty flag is taken after the write record is applied.
* A yield and a new miss on one way. The yield way is VALID and chain pinned
  (or quarantined), so it is no candidate, and a yield take of the cycle or a
  yield take record vetoes a candidate chosen before it. The freed way is
  offered from C+2 as above.

Checks
^^^^^^

The tag-stage checks sit in the bound checker of rfa_cache_tags (the
simulation twin of the proof) and, where they need the rest of the cache or a
rule of another unit, in that of rfa_cache. The proof (``make formal``, task
cache_tags_prove) carries the twin's properties at 2 sets of 2 ways, except
``a_lookup_record_current`` and ``a_one_arm_per_way``, which are checked in
simulation only.
``a_keep_not_on_pick`` is in the checker of rfa_cache and in the proof, and
``a_evict_yield_quarantined`` is in the proof only, because it reads the
proof's copy of the quarantine map.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - check
     - property
   * - ``a_lookup_record_current``
     - in I3, a hit names a way that holds the line, with the state of its
       register (HELD for a snoop wait on PEND), and a miss means that no way
       of the set holds the line outside INV
   * - ``a_victim_not_on_lookup``
     - a victim pick never takes the way of an I3 record with ``lk_alloc``,
       except the line's own REACQ way
   * - ``a_victim_no_fill_pin``, ``a_victim_no_scrub_pin``,
       ``a_victim_not_held``
     - the picked way is INV, VALID or REACQ and unpinned in the corrected
       state, and no scrub starts on it in the same cycle
   * - ``a_ack_spacing``
     - no acknowledge in two cycles in a row, and none while ``tr_miss_new``
   * - ``a_one_take``
     - a snoop that takes or holds a way and a victim pick never name that way
       in one cycle
   * - ``a_victim_not_quarantine_due``
     - no pick takes the way of ``ca_qrt_valid``, in that cycle or the one
       before
   * - ``a_victim_line_out``
     - with ``ca_miss_ack``, ``ca_vic_valid`` is high exactly when the way
       picked in the cycle before was VALID in its corrected state
   * - ``a_freed_way_held_back``
     - no pick takes a way whose yield read-out record is applied in the same
       cycle
   * - ``a_pin_not_on_empty_way``
     - no INV way carries a chain pin
   * - ``a_snoop_sees_new_pin``
     - a snoop match on the way pinned by an I3 record reports CHAIN or PEND,
       never IDLE
   * - ``a_one_arm_per_way``
     - the snoop arm and the yield arm of one cycle never name one way
   * - ``a_chain_end_not_on_new_pin`` (rfa_cache)
     - a chain end never arrives in the cycle an I3 record pins its way
   * - ``a_write_not_on_victim`` (rfa_cache)
     - no write names a way picked in the same cycle
   * - ``a_rdo_dirty_after_write`` (rfa_cache)
     - a line written with status OK since its fill is read out dirty, for
       a snoop, yield or victim read-out
   * - ``a_keep_not_on_pick`` (rfa_cache, proof)
     - while a yield is open or opens, no pick takes the way whose keep flag
       is loaded as kept
   * - ``a_evict_yield_quarantined`` (proof)
     - the way of an open eviction yield was quarantined in the cycle before

Coherence agent modules
-----------------------

rfa_coh is split along its channels, and the writeback RAM stays at
``u_coh.u_wb_ram``.

=============  ================================================================
module         contents
=============  ================================================================
rfa_coh        yield accept, writeback RAM, home-channel error log
rfa_coh_grant  s_hgnt receiver, beat and message queues, head decodes,
               fill register
rfa_coh_mb     miss buffers, room flags (``co_mb_ok``, ``co_yld_ready``),
               miss-line compare, resend and first-acquire queues, timeouts,
               fill wait of snoop slots
rfa_coh_snp    snoop slots with the presented and the pending snoop,
               writeback-slot match of a snoop result, s_snp receiver,
               m_snprsp sender
rfa_coh_rdo    hold request register, read-out request register and
               writeback read-out queue
rfa_coh_wb     writeback slots, read-out data queue, writeback RAM ports,
               m_hreq sender and its arbitration
=============  ================================================================

rfa_coh takes ``NUM_MB`` and ``NUM_SNP_SLOT`` and passes them down, so it can
be built as a top at a reduced size. ``NUM_SNP_SLOT`` must be at least 2,
because the slot index needs a bit.

Every signal that rfa_coh sends to another unit leaves a register of
rfa_coh:

===================================================  ==========  =========
signals                                              to          kind
===================================================  ==========  =========
``co_mb_ok``                                         cache       register
``co_yld_ready``                                     cache       register
``co_snp_valid``, ``co_snp_line``                    cache       register
``co_fill_*``                                        cache       register
``co_rdo_*``                                         cache,      register
                                                     tracker
``co_hold_*``, ``co_tmo_valid``, ``co_tmo_set``,     tracker     register
``co_tmo_way``
``co_tmo``, ``co_home_err*``, ``co_ce``, ``co_ue``,  err         register
``co_err_syndrome``, ``co_err_row``
===================================================  ==========  =========

The cache signals that rfa_coh reads are registers of rfa_cache, except
``ca_fill_ready`` and ``ca_rdo_ready``, which are decodes of registered
choices against the registered fill and read-out requests of rfa_coh (see
fills and read-outs). Inside rfa_coh, ``ca_fill_ready`` frees the fill
register and lets the next grant beat load in the same cycle, and
``ca_rdo_ready`` frees the read-out request register, which loads again one
cycle later.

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
I1: DONE slots from ``base`` on are released, their pool entries freed
(unless a replay holds them, see Replay holds) and ``base`` advanced. The request's own classification and reserve rule see its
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
#. the lowest entry freed by the request's own ack that no replay holds.
   Without this choice a request whose ack frees the last entries of an
   empty pool would be answered RETRY.
#. the entry offered in the previous cycle, if it is not the entry committed
   in this cycle. The request can use it only when R' does not commit.

The room flags count the pool from registers. With ``A`` the free entries,
plus the entries the request's own ack frees and no replay holds, less one
when this cycle commits a NEW request, and with the reserve of 64:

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

Replay holds
~~~~~~~~~~~~

A pool entry keeps its row until every replay that names it has read it.
The window still moves on, so an ack may release the slot of a sequence s
whose replay waits, and s+8 may take the slot. The replay then reads the
row of s from its own entry and is sent, as the interface specification
requires for a copy that arrives before the ack that covers it.

rfa_dedupe counts the replays that name each entry:

* In I1, a flit of class REPLAY looks up the entry that its (rid, slot)
  owns and adds one to the entry's count. The entry index follows the flit
  through two dedupe registers that stand for I2 and I3.
* In I3, ``dq_commit_replay`` queues (rid, seq, entry). A flit that leaves
  I3 without a replay commit (an ACK whose sequence field reads REPLAY)
  takes its count back.
* The replay read (R0) takes one off the entry it reads.

A released entry whose count is zero is freed at once. Otherwise it becomes
an orphan: it keeps its owner and row, no slot owns it any more, and it is
neither offered nor released again. It is freed at the end of the cycle in
which its count reaches zero. Only the I3 return and the replay read lower a
count, so at most two entries are freed that way in one cycle. The room
flags leave out a held entry that the request's own ack releases, and an
entry freed by its last replay is counted from the next cycle.

The two late frees of a cycle can only fall on the entry that I3 returns
(``i3_entry_reg``) and the entry that the replay read names
(``read_entry``). Both indices leave registers, so the owner, the count and
the free and orphan flags of those two entries are selected while ``dq_rid``
is still on its way. Only one rid compare, one bit of the release walk and
the count test follow the arrival of ``dq_rid``. When both indices name the
same entry in a cycle with an I3 return, the entry is counted once, as a
late drop.

The count test must include the hold that a REPLAY in I1 adds, but it does
not need the entry found by the I1 lookup. The lookup finds an entry only
when that entry is live and owns the flit's slot. If the same ack released
that entry, it would also release the slot, and the flit would be NEW
rather than REPLAY. A released entry therefore gains a hold in the same
cycle only when the lookup finds no owner and names entry 0. The test reads
that case (a REPLAY whose lookup found nothing) instead of the lookup index,
and the free and orphan flags of every entry are decided the same way. The
count itself still takes the lookup index, after the I3 return and the read
have been subtracted.

==================  ===============  ===================================
register            width            meaning
==================  ===============  ===================================
``hold_count_reg``  4 per entry      replays between I1 and their read
``orphan_reg``      1 per entry      released by an ack while held
``i2_hold_reg``,    1 each           a REPLAY class in I2 and I3
``i3_hold_reg``
``i2_entry_reg``,   8 each           the entry it holds
``i3_entry_reg``
==================  ===============  ===================================

The I1 lookup of the held entry has the form of the release compare (rid
and slot against every entry). In ``make synth SYN_DESIGN=rfa_dedupe`` on
2215245 its path from ``dq_rid`` into ``hold_count_reg`` has +163.1 ps.

Pool count
~~~~~~~~~~

The free entries of the pool are kept in four registers. Entries freed by
the ack in I1 and by a last replay wait one cycle in three small registers
before ``free_count_reg`` takes them:

=====================  =====  ================================================
register               width  meaning
=====================  =====  ================================================
``free_count_reg``     9      free entries, less those in the three below
``release_taken_reg``  4      entries freed by the previous cycle's ack
``late_drop_reg``      1      an entry freed by the previous cycle's I3 return
``late_read_reg``      1      an entry freed by the previous cycle's replay
                              read
=====================  =====  ================================================

Their sum (``free_total``) equals the number of free entries in every cycle,
and the room flags count from it as the table under Dedupe answer gives.
``dd_pool_ok`` and ``dd_pool_ok_taken`` are therefore those of an exact
count, cycle for cycle. ``free_count_reg`` is loaded from the three
registers, the cancel and the commit, and no path from I1 ends at it. Before
this change the ack release, the hold scan and the room compare ran from the
ingress head register into ``free_count_reg``, with +49.4 ps of setup slack
in the whole-block synthesis.

The room compares are made beside the release walk rather than after it:

* for each count the ack can free (0 to 8), the four compares of the table
  are made on ``free_total`` less the commit of the cycle,
* for each length of the released run, the slots of the run that no replay
  holds are counted from the held view,
* the end of the run (``release_stop``, one bit for each of the 9 lengths)
  picks that count, the compares it selects, whether the sequence is the new
  base, whether it lies outside the window, and whether the ack stopped short
  of its sequence (``dd_ack_err``).

The offer searches for the lowest free entry and the lowest entry freed by
the ack with a tree of pairs over the 256 entries, and the REPLAY lookup
finds its held entry the same way.

Dedupe modules
~~~~~~~~~~~~~~

The pool RAMs stay in the top module, so the testbench reaches them at
``u_dedupe.u_pool_ram0`` and ``u_dedupe.u_pool_ram1``.

==================  ==========================================================
module              contents
==================  ==========================================================
rfa_dedupe          windows, ack release and class, pool owners, replay
                    holds, offer, pool count, pool RAMs and their port
rfa_dedupe_room     end of the released run and what it picks, room flags
rfa_dedupe_replay   replay request queue, read pipe (R1, R2), copy selection,
                    error reports, replay output queue
==================  ==========================================================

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
       waits. The replay has held its entry since its I1, so the release
       leaves the entry an orphan rather than freeing it. The sequence 8
       later can take the slot with another entry, and the replay reads the
       orphan and sends the response of its own sequence (review finding
       TP3). The entry is freed once the replay has read it.
     - ``a_replay_entry_held``, ``a_replay_commit_entry``,
       ``a_offer_not_held``, ``a_commit_not_held``, ``a_replay_seq``
       (rfa_dedupe_formal_sva), ``a_replay_owner``, ``a_replay_data``
       (dedupe proof)
     - replay_after_release_and_reuse, replay_after_release_gap_one,
       ``top_pipeline::test_ack_covers_previous_sequence``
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
     - ``lk_admit`` tells the tracker in I2, and ``lk_alloc`` tells the cache
       in I3. The cache lets no I2 record veto a victim pick, so it needs no
       admission in I2.
     - ``a_admit_sent``, ``a_alloc_follows_admit``
     - ``rfa_tracker::empty_chain_ends_under_refused_lookups``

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
==================  ======  ==================  ==========================================

rfa_cache sets the chain pin at the end of I3 when ``lk_alloc`` is set and
its I3 lookup record hits, unless a read-out read empties the way in I3. The
tracker no longer takes ``lk_alloc``. It learns of an admission from
``lk_admit`` in I2 and of the allocation from ``al_valid`` in I3.

Tracker stages
~~~~~~~~~~~~~~

We follow one request R, named as under Request stage (I1 to I3), with R'
one cycle ahead of it and R'' two cycles ahead.

* I1. The line CAM compares ``lk_line`` with the line of every valid chain.
  When the allocation of the same cycle (R'', in I3) starts a chain, its
  line is compared too, and a match names that chain. The hit, the chain
  and the line are registered.
* I2. The registered result is compared with the allocation of this cycle
  (R' in I3). When R' starts a chain for the same line, R names the chain
  of R'. The outcome, join or start, and the chain are registered into I3.
* I3. With ``al_valid`` the entry is written at the end of the cycle into
  the slot of the entry pick register, with its operands. A joining entry
  links behind its chain's tail. A starting entry takes the slot of the
  chain pick register and its line state from ``ca_lk_*`` and the events of
  I3 (below). The entry can be picked for issue in the next cycle.

Where R finds the chain of a request ahead of it:

==========================  ========================================
request ahead               where R finds its chain
==========================  ========================================
1 cycle ahead (R')          I2 compare with the I3 allocation
2 cycles ahead (R'')        I1 compare with the I3 allocation
3 cycles or more ahead      line CAM
==========================  ========================================

Only an allocation that starts a chain is compared. An allocation that joins
a chain leaves it in the CAM, where the request behind finds it directly. If
the request ahead is not allocated (``al_valid`` low in its I3), no compare
matches, and R starts its own chain or joins the one it found. A request that joins a chain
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

A chain is released on ``tr_chain_end`` when its live count is zero, it does
not wait for its fill and no hold done is owed. It is also released only
when no admitted request names it:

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

The tracker ends one chain per cycle. The end pick takes the first
candidate above the last ended chain (``end_last_reg``), or the lowest
candidate when none is above it. Every chain passed over lies between the
last end and the waiting chain, so a candidate is passed over at most
``NUM_ENTRY - 1`` times in a row, 63 times at the shipped size.

A hold request that meets a chain with no entry, no done owed and no
earlier hold (``hold_direct``) is answered in the next cycle, as a hold on
no chain is, ahead of the done requests, and the chain owes no done. For
such a chain the hold state always turns DONE, because RUN needs queued
entries and PEND a fill, so this is the done that the chain would otherwise
have raised a cycle later. The chain still takes the hold, so a request
that joins it waits for the read-out, and a second hold request on it gives
no done. The hold does not keep the chain from ending. The decision reads
chain registers and the compare of ``co_hold_*`` only.

An empty chain therefore leaves the candidates only when a request joins
it, or while it owes a done for a hold that met it before its last entry
was freed. That done is requested in the cycle after the last free. Dones
leave one per cycle, and at most four others go first, one for each of the
other hold sources of rfa_coh (the four snoop slots and the yield). That
count is derived from rfa_coh and not asserted. The chain is a candidate
again six cycles after its last free at the latest. The interface specification gives
the resulting rule for the chain slot (Sequence window and duplicates).

rfa_tracker_sva checks the end and the dones:

- ``a_end_wait_bounded``: a candidate is passed over at most
  ``NUM_ENTRY - 1`` times in a row.
- ``a_empty_chain_ends``: an empty chain ends within ``NUM_ENTRY - 1``
  cycles of becoming empty, leaving out only the cycles in which it owes a
  done, so a hold or any other cause that takes it out of the candidates
  shows up.
- ``a_no_done_owed_when_empty`` and ``a_no_done_owed_after_end``: an empty
  chain never comes to owe a done, and an ended chain owes none.
- ``a_done_owed_leaves``: while a done is owed, a done leaves in the next
  cycle, so an owed done waits only behind other dones.
- ``a_direct_done_next`` and ``a_direct_done_onehot``: the done of a hold on
  an empty chain leaves in the next cycle with its set and way, for one
  chain at a time.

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
     - not in the record (HELD or SNOOPED), no event
     - none, HELD and SNOOPED decode alike
   * - yield take produced in I2
     - arm on ``ca_hold_valid[1]`` in I3, not in the record (VALID)
     - applied, the budget is counted with no entry queued
   * - snoop match of I2
     - in the record (HELD or SNOOPED, or PEND with the snoop wait set),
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
HELD, SNOOPED          waits for LOST, no budget (hold done)          yes
REACQ                  asks for a line                                yes
INV or a miss          asks for a line                                no
=====================  =============================================  =======

A miss timeout can answer every entry of a chain RETRY while its way is
still PEND. Such a chain is kept until its fill (design review TP6), so a
PEND way always has its chain in the CAM. A snoop that matches the way
later arms that chain and its hold request finds it, and the resends link
behind the hold. FILL_DONE then counts the budget from the entries queued
at that time, and the read-out follows the hold done as for any chain held
on an acquire. A late fill for a chain with no entries makes it READY and
empty, and it is released. A starting chain therefore never reads the
record of a PEND way, and the tag stage reports such a way as PEND also
under a snoop wait.

A new chain that started after the snoop could not do the same, because
rfa_coh sends its hold request a few cycles after the match and the tracker
answers a hold request that finds no chain at once. The read-out would then
follow the fill while the new chain ran its budget.

A record whose line has a miss acknowledged while the request is in I1 to
I3 is never read, because the line's chain is then in the CAM. It needs a
queued head to ask for a line, and after the acknowledge it keeps its
entries at least until the fill or a miss timeout, far longer than three
cycles.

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
``rs_rpl_ready``. Every queued replay is read and sent, from the entry it
holds (see Replay holds). Replay reads take the pool port ahead of captures,
and rfa_resp sends a replay only while its completion queue is empty
(Immediate responses). Both pool copies are written by every capture. A
replay uses copy 0 unless it has an uncorrectable error, then copy 1, and
answers POISONED only if both fail.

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
ca_cmp_ok_int     1       the S10 result slot is free and the completion
                          queue has room (comb)
ca_cmp_ok_fp      1       the same for the S12 result slot (comb)
================  ======  ====================================================

An entry is eligible when it is a ready chain head, its hold budget is not
spent, and the limits allow it: the write slot of its class on its bank (both
banks for CAS128), the read slot unless it skips the read, and the result
slot of its class, the cycle in which it holds the write group of the ALU
result register (ALU). The tracker owns the same-granule rules, because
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
as the stream runs. The same happens to an integer head beside a run of
FADDs on any bank, because an FADD picked two cycles earlier writes in the
cycle the integer op would (S12 against S10), so every pick finds the
integer result slot taken. The tracker therefore reports the oldest
ready head, one that meets every rule above except the read, write and
result slots, whenever the limits hold it back. A head that waits only
for room in the completion queue is not ready and is not reported, because
no atomic can issue until rfa_resp frees an entry. The report is registered,
so it reaches the cache in the cycle after the pick that found the head held
back:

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
so whether or not the head is still held back in that cycle. The hold waits
while the completion queue lacks the entry that it keeps (below). It covers
the read slot, the write slot of the head's class and its result slot. It lies beyond every slot that an
earlier pick or pseudo-operation can reach, so it is always free when it is
made. Atomics, fills, read-outs and scrub all treat the held slots as taken,
and the slots are opened only in the cycle the hold was made for. The head is
then the oldest eligible head unless an older one has become ready in the
meantime. One hold is kept at a time, and the next can be made in the cycle
the last one opens. The cache keeps counting claims while a hold is pending.
A fill or read-out never claims a held slot and never delays a hold (Claims
of fills and read-outs).

A hold costs a stream that writes the held bank two picks, the one whose
write meets the held read and the one whose write meets the held write. An
integer hold also closes the FADD result slot of the pick six cycles
after it, on every bank. When the held head's run of claims is still counted
in the held pick, the cache makes a second hold there from that head's last
claim. The head has issued by then, so this hold costs one more pick and
keeps no head.

The tracker sees the room only inside the two completion flags, which carry
the same room term, so it takes the room as present when either flag is set.
Both flags are low when the queue is short of room, and also in the pick six
cycles after an integer hold if the FADD of two picks earlier took the
integer slot. The tracker keeps its last claim through every pick with both
flags low, so the run of an oldest head that is not the held one is not
broken there.

A hold keeps one completion-queue entry for its held pick. From the cycle
after the hold to the pick before the held one, and while a full run of
claims waits for its hold, every pick needs room for itself and one more
entry. The held pick needs room for itself only. A hold is made only where
that entry is left beside the pick of its own cycle. Otherwise it waits,
with its claim run kept, until rfa_resp frees an entry. The held pick
therefore always has room, whatever the credit timing of ``m_rsp``.

rfa_cache_issue decides at the end of each cycle, from registers, whether
the next pick keeps an entry (``keep_entry``). It does when a hold is
pending past that pick or the claim run is full in it. The term does not
depend on ``hold_claim``, because a hold made in a cycle always comes from a
full claim run. The two room flags take the kept entry through a 2:1 select in front of
their registers, and ``hold_room_one_reg`` and ``hold_room_two_reg`` give
the room of a hold, chosen by ``is_valid`` as for the pick.

The oldest ready head issues at most 16 picks after the first pick in which
the limits held it back when its hold is made on time. With no other hold
pending it takes 12: four picks held back, the hold in the next cycle and
eight cycles to the held pick. A hold pending for another head was made in
that first pick at the latest and opens eight cycles later, and the next
hold is made in that cycle from the claims counted meanwhile. A hold whose
read would land on a reserved scrub slot is made a cycle later, but that
cannot happen to the hold made when a pending one opens, because the
reservation would meet the pending hold's write.

When the queue is short, the hold waits for one completion to leave. In
that wait at least one captured atomic response is in the queue, because
the held head keeps a tracker entry, so atomics in flight and uncaptured
responses fill at most 63 of the 64 entries. Ahead of that response
rfa_resp sends at most four barrier responses and, before each send, at
most one immediate response that has waited 32 cycles (Immediate
responses). The head issues within ``19 + S`` cycles of the first pick that
held it back, where ``S`` is the send wait of the interface specification
(Response bound). Counting only picks with room, it issues within 18 picks.
The two picks beyond the 16 of a hold made on time come from a hold that
waits for room, because it can also pass the held pick of the hold before
it and one pick beside a scrub reservation. rfa_bank_claim_sva checks the 18
picks twice:

- ``a_blocked_head_issues`` counts the registered claims of one entry in a
  row.
- ``a_oldest_head_issues`` does not trust the claim. It works out the oldest
  ready head itself, from the tracker's entries, chain flags, same-granule
  gaps and age matrix, and counts the picks in a row in which that head was
  not issued.

Both counts stand still in a pick without room in the completion queue
(``cq_room`` in rfa_cache_issue), so such a pick neither adds to a wait nor
ends it. rfa_cache_sva checks that the kept entry is free from the cycle
after the hold to the held pick (``a_hold_keeps_entry``) and that the held
pick has room (``a_held_pick_has_room``). The ``19 + S`` cycles are derived
and not checked by an assertion. The bench ``top_held_room`` checks them in
cycles for its own credit timing.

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
them in slot 7 (integer) or 9 (FADD), and it takes result slot 7 or 9.
Seen from the next pick, the op picked one cycle earlier sits in slots 1, 6
and 8, which that pick never reads. The pick of a cycle therefore never
changes the bank and completion limits of the pick after it, which is also
why a chain's successor can issue in the cycle after its head. Everything
else that the limits of cycle t+1 depend on is known in cycle t:

- the reservation, claim and hold shift registers after this cycle's shift,
- the fill, read-out or scrub chosen in cycle t for cycle t+1, which reads
  or fills in slot 3 of cycle t+1 (a scrub rewrites in slot 6),
- the bank hold made in cycle t, which is now made from the registered
  claim,
- the scrub slots reserved before cycle t or in it (Scrub interval and
  reserved slots).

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
one entry short for a cycle. It is never generous. While a hold keeps an
entry for its held pick (Issue), both flags ask for one entry more, and the
held pick is given that entry.

Bank claim one cycle late
^^^^^^^^^^^^^^^^^^^^^^^^^

``tr_claim_valid`` came from the fifth age pick and ran port to port into
the cache's hold logic and back into the limits. It is now a tracker
register, and the cache counts three registered claims in a row and makes
the hold with the fourth. The hold is made in the same cycle as before,
counted from the first pick that held the head back.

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
   * - a snoop on a PEND way whose entries a miss timeout removed
     - the emptied chain is kept until its fill, so the snoop arms it
     - ``a_ready_chain_owns_way``
   * - issue limits and the bank claim, as before
     - registered limits, claim one cycle late
     - ``a_limits_exact``, ``a_cq_room`` (rfa_cache_sva),
       ``a_blocked_head_issues``

Worked cases in the tracker
^^^^^^^^^^^^^^^^^^^^^^^^^^^

We worked the following cases through the new pipeline:

- DR1, two requests for one line. One cycle apart, R in I2 compares its
  registered CAM result with R' in I3 and names the new chain of R'. Two
  cycles apart, R in I1 compares with R'' in I3. From three cycles on the
  chain of the request ahead is in the CAM. If that request joined an old
  chain, the CAM finds that chain for both. If it is answered RETRY, R
  starts its own chain. A copy of one sequence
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
- A snoop on a PEND way after a miss timeout answered every entry of its
  chain RETRY (design review TP6). The emptied chain is kept until the
  fill, so the snoop arms it, the resends link behind the hold, and
  FILL_DONE counts them. The oldest min(4, q) run before the read-out, and
  the rest wait for the line to be acquired again.
- TR1, a chain that ends while its way is HELD. A HELD way is no victim
  candidate. A request that starts a new chain on the line reads HELD in
  its record and waits for LOST with no budget. A hold on an empty chain is
  answered in the next cycle and does not keep the chain, so every empty
  chain that a snoop or yield holds can end this way.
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

The result register has two groups of fields. The write group carries the
bank write and everything that follows it (write history, way records, WRITE
event, MON_ARM arm) and is loaded at the end of S9 for an integer operation
and at the end of S11 for an FADD. The completion group carries the answer
and is loaded at the end of S9 for every operation.

==============  ======  =====================================================
signal          width   meaning (alu to cache, S10 for integer, S12 for FADD)
==============  ======  =====================================================
xr_valid        1
xr_gran         22
xr_wr_en        2       write the row of each granule
xr_row          128     new rows, the old rows where unchanged
xr_row_poison   2
xr_status       3       OK, CMP_FAIL or POISONED
xr_tag          40
==============  ======  =====================================================

==============  ======  =====================================================
signal          width   meaning (alu to cache, S10 for every operation)
==============  ======  =====================================================
xc_valid        1
xc_status       3       OK, CMP_FAIL or POISONED
xc_value        128     old value, zero-extended
xc_tag          40
==============  ======  =====================================================

For an integer operation both groups hold the same operation in S10. An FADD
picked in t is in the completion group in t+7 and in the write group in t+9,
and in t+9 the completion group can hold an FADD picked in t+2. An integer
operation picked in t+2 would need the write group in t+9 as well, and the
FADD result slot keeps it out (Issue). The write group therefore has one
operation per cycle, and the banks see at most one ALU write per cycle.

rfa_cache also writes a corrected row back when the S7 check corrected a
single-bit error, and writes the poison bit into a row whose read had an
uncorrectable error.

Completion (S10)
----------------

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

``cp_*`` are the completion group of the ALU result register. rfa_cache counts
the atomics it has issued and not completed on ``xc_valid`` and issues one
more only while ``rs_cq_free`` exceeds that count. Barrier operations complete
from rfa_sync on ``sy_cp_*`` with their own valid and ready. rfa_resp frees a
tracker entry after its capture with ``rs_free_valid`` and ``rs_free_entry``.

An FADD is answered two cycles before its write, so its entry is freed and
its chain can end soon after the answer. The registers on the way keep both
from running ahead of the write:

=====  ==========================================================
cycle  event
=====  ==========================================================
c      FADD in S10, ``cp_valid``
c+1    capture into the pool
c+2    ``rs_free_valid``, FADD write in S12
c+3    write record applied (dirty bit), chain's live count zero
c+4    ``tr_chain_end_valid``
c+5    chain-end record applied, the way is unpinned
=====  ==========================================================

A victim pick can therefore take the way only after the write has landed,
and ``a_chain_end_after_fadd_write`` (rfa_cache_sva) checks that no chain end
names a way with an FADD in S11 or S12. Read-outs and scrub already wait for
every atomic on their way up to S12 (in-flight check of rfa_cache_stages). A
reused entry is picked at the earliest in c+4 and meets the FADD only through
the usual forwarding.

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
                          fewer than four writebacks wait to start, and no
                          writeback of the line presented in the cycle before
                          is outstanding (register)
ca_miss_ack       1       cache: the miss presented in the cycle before was
                          acknowledged (register)
ca_miss_set       6       (register)
ca_miss_way       2       (register)
ca_mb_alloc       1       cache to coh, equal to ca_miss_ack, with the victim:
                          ca_vic_valid, ca_vic_line, and the new line
================  ======  ======================================================

On ``ca_miss_ack`` the way becomes PEND with the new tag and its fill pin,
rfa_coh takes its lowest free miss buffer, offers its ACQUIRE_UNIQUE to the
m_hreq sender (see Acquire order) and, for a valid victim, asks for the
victim's read-out into that buffer's writeback slot. The fill of a way waits until the read-out of its victim has read
every bank (second review, SR2).

The tracker presents a miss from its registers in every cycle in which a
head needs a line. It applies ``ca_miss_ack`` to the miss it presented in
the previous cycle and never presents that miss again from the cycle after
the acknowledge. A new miss is kept for one more cycle, so that the cache
has a cycle in which it may acknowledge it. The tracker pipeline gives the
registers and an example.
Miss buffer room
~~~~~~~~~~~~~~~~

rfa_coh takes a miss buffer in the cycle it sees ``ca_mb_alloc``, one cycle
after the cache decided, and writes the buffer, its writeback slot and the
acquire at the end of that cycle. ``co_mb_ok`` and ``co_yld_ready`` are both
registers, so in cycle t rfa_coh decides what the cache and the yield may
take in t+1 without knowing whether the cache acknowledges in t. Three
takers can meet on the last buffer:

* the acknowledge of t, allocated at the end of t+1, which rfa_coh cannot
  see in t but which is possible only when ``co_mb_ok`` is high in t and
  ``ca_mb_alloc`` is low in t (the cache never acknowledges in two cycles in
  a row),
* a yield taken in t+1, allocated at the end of t+1,
* the acknowledge of t+1, allocated at the end of t+2.

In t rfa_coh counts the buffers that will be free with a free writeback slot
in t+1. The count is taken from the next state of the buffers and slots, so
a fill that completes and a writeback acknowledged in t count, and the
allocations of t (``ca_mb_alloc`` and a yield taken in t) do not. Only
whether the count is at least one or at least two is needed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - register for t+1
     - set in t when
   * - ``co_yld_ready``
     - no yield is open after t, ``ca_yld_valid`` is high in t and was not
       taken, fewer than four writebacks wait to start, and the count is at
       least one, or at least two when the acknowledge of t is possible
   * - ``co_mb_ok``
     - the count is at least one, or at least two when a yield is waiting
       as above, fewer than four writebacks wait to start, and the line
       compare below found nothing
   * - line compare
     - ``tr_miss_line`` of t matches neither a writeback slot in use, nor
       ``ca_vic_line`` of an allocation seen in t, nor ``ca_yld_line`` of a
       yield taken in t

A waiting yield keeps ``co_mb_ok`` low while one buffer is left, so a stream
of misses cannot starve it. The cache acknowledges in t+1 only when
``tr_miss_new`` is low, so the line it takes is the line compared in t.

With all 16 buffers busy, a buffer that frees at the end of cycle f is
counted in f, can be taken by an acknowledge in f+1 and is written at the
end of f+2, as in the earlier RTL.

Hazards of the registered room and compare:

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - case
     - handling
     - check
   * - a buffer taken by a yield while an acknowledge is in flight
     - ``co_yld_ready`` counts the acknowledge that ``co_mb_ok`` allowed
       in the cycle before, and ``co_mb_ok`` counts a waiting yield
     - ``a_alloc_has_buffer`` and ``a_yield_has_slot`` (rfa_coh_mb_sva):
       every allocation and every yield take finds its buffer free with a
       free writeback slot
   * - a writeback of the miss line that starts between the compare and
       the acknowledge
     - the compare includes the victim and the yield line that enter the
       writeback slots at the end of the compare cycle, and no victim enters
       in the acknowledge cycle, because the cache does not acknowledge twice
       in a row. A yield cannot name the miss line, because a yield takes a
       VALID way of a chain and the miss line's chain has no such way.
     - ``a_acquire_clear`` (rfa_coh_sva): no writeback slot in use and
       no yield taken in the allocation cycle holds ``ca_mb_line``
   * - a writeback of the miss line that completes between the compare and
       the acknowledge
     - the registered compare still blocks the acknowledge for one cycle,
       which costs that cycle and nothing else
     - none needed
   * - the line compared is not the line acknowledged
     - the cache acknowledges only when the presented miss is unchanged
     - ``a_mb_line_compared`` (rfa_coh_sva): ``ca_mb_line`` equals
       ``tr_miss_line`` of each of the two cycles before

Two requests for one line in consecutive cycles (DR1) reach rfa_coh as one
miss, because the tracker links the second behind the first. rfa_coh does
not compare a new line with the lines of its miss buffers, and
``a_one_acquire_per_line`` (rfa_coh_mb_sva) checks that no two buffers in
use hold one line.

Acquire order
~~~~~~~~~~~~~

A miss buffer with an ACQUIRE_UNIQUE to send belongs to one of two classes.
A resend has taken its CREDIT_GRANT and sends the acquire again with the
credit flag. A first acquire was allocated on ``ca_mb_alloc`` and has not
sent its acquire yet. rfa_coh_mb keeps one queue of buffer numbers per class,
each ``NUM_MB`` deep:

=================  ==========================================================
queue              contents, in order of entry
=================  ==========================================================
``u_resend_fifo``  buffers in RESEND, pushed in the cycle their CREDIT_GRANT
                   is taken
``u_first_fifo``   buffers in ACQ, pushed in the cycle of their allocation
                   when the sender does not take the acquire at once
=================  ==========================================================

A buffer is in at most one queue and leaves it only from the head, when the
sender takes its acquire. The acquire offered to the sender is, in this
order:

#. the head of the resend queue,
#. the head of the first-acquire queue,
#. the buffer allocated in this cycle, when both queues are empty. Its
   acquire can leave in the cycle of the allocation, as before.

So no acquire is passed by a younger one of its class, and no first acquire
leaves while a resend waits. For a queued buffer the tag is the head entry and
the line is ``mb_line_reg`` selected by it, a 16-to-1 multiplexer as deep as
the lowest-index pick it replaces. For the buffer allocated in the cycle the
tag is the free-buffer pick and the line is ``ca_mb_line``, as before, because
``mb_line_reg`` is written only at the end of that cycle. The credit flag is
the resend queue's non-empty flag. ``a_acquire_line`` (rfa_coh_sva) checks
that every ACQUIRE_UNIQUE carries the line of the buffer it names. Both queues
are reset empty.

Cases the order has to survive:

* A miss timeout during a resend removes nothing from a queue. It answers the
  chain's waiting entries RETRY, and the buffer keeps its place in the resend
  queue. The timer restarts when the resend leaves, and the buffer does not
  time out again before its grant.
* A RETRY of a credited acquire breaks the home-node rules. Each buffer keeps
  ``mb_credited_reg``, set when its resend leaves and cleared when the buffer
  is taken again, and such a RETRY is dropped as unexpected. The buffer keeps
  waiting for its grant, and the miss timeout answers its chain.
* A buffer waits for a grant only in WAIT, from the cycle its first acquire
  leaves until an answer is taken. A buffer in either queue is not waiting,
  so a RETRY or GRANT for it is unexpected, and a stray CREDIT_GRANT cannot
  put it into the resend queue.
* A snoop held on a parked or resending buffer waits for the fill, as for any
  outstanding acquire, and touches neither queue nor ``m_hreq``. Under the
  home-node rules it cannot happen, because the home has not recorded the
  unit as owner of a line whose acquire it retried.

Requests on m_hreq
~~~~~~~~~~~~~~~~~~

The m_hreq sender in rfa_coh_wb loads at most one flit per cycle into its
output register, and each flit takes one credit. It has three kinds of work:
acquires, writebacks read back from the writeback RAM, and direct writebacks
sent while the line is written into the RAM. A writeback needs two credits
when it starts. A RAM writeback started in cycle t reads its second beat in
t+1, which takes the second credit, and loads its beats in t+3 and t+4. A
direct writeback loads its beats in t and t+1.

A direct writeback starts either in the cycle its line is on
``ca_rdo_data_valid`` with a writeback-slot destination, when the read-out
data queue is empty, or in the beat-0 cycle of its line at the queue head.
The first takes beat 0 from ``ca_rdo_data`` and beat 1 from the queue head
in the next cycle, while the RAM is written with beat 0. ``head_sent_reg``
marks the head as sent until it leaves the queue, and the slot then becomes
SENT and is not pushed into ``u_ready_fifo``. Snoop read-out data never
starts a writeback (``a_direct_start_at_head``). The slot is SENT from the
cycle after beat 1 is on ``m_hreq``, so a home that answers WB_ACK in the
next cycle finds it SENT (``a_sent_after_beat1``).

In each cycle the sender serves, in this order:

#. the beats of a writeback already started. No acquire is loaded in t+1,
   t+3 and t+4 of a RAM writeback or in t+1 of a direct one.
#. the resend at the head of the resend queue. While a resend waits, no
   writeback starts, direct or from the RAM.
#. a first acquire or a writeback start, in turn. A first acquire that leaves
   while a writeback is ready sets ``wb_owed_reg``. While it is set, a first
   acquire waits as long as a writeback is ready, and the register clears
   when a writeback starts. A writeback start, direct or from the RAM, taken
   while a first acquire waits sets ``acq_owed_reg``. While that is set, no
   writeback starts, and the register clears when a first acquire leaves. A
   direct writeback goes ahead of a first acquire on a tie when neither is
   owed. ``a_owed_acquire_first``, ``a_owed_exclusive``, ``a_owed_head`` and
   ``a_first_passed_once`` check these rules.

The tie goes to the direct writeback because it is possible in two cycles
only. A line that misses both goes the RAM way, which keeps its slot about
five cycles longer, and the writeback slot turn limits distinct misses
(Writeback slot turn). A first acquire loses at most the two beat cycles of
one direct writeback to this rule.

A writeback is ready when its slot holds both beats in the RAM (READY), its
line is at the head of the read-out data queue, or its line is on
``ca_rdo_data_valid`` with the queue empty. Writebacks start in the order
their lines were read out. ``u_ready_fifo`` holds the READY slots in the order
the read-out data queue wrote them into the RAM, and a RAM writeback starts
from its head. A line at the head of the read-out data queue is younger than
every READY slot, so it goes direct only while ``u_ready_fifo`` is empty. The
snoop reads of the RAM keep their place behind writeback starts.

rfa_coh_wb counts the writebacks taken and not yet started in
``unsent_reg``. While four or more wait, ``co_mb_ok`` and ``co_yld_ready``
are held low, so no new victim or yield adds to them. Without this, misses
acknowledged every few cycles against a fast home can take writeback slots
faster than the sender starts writebacks, because a RAM writeback holds its
two credits for six cycles, and a writeback read out late then waits behind
up to 15 others. The limit leaves the acquire rate of the distinct-miss
target alone, since there a writeback starts a few cycles after its
read-out. ``unsent_reg`` can reach six, with one acknowledge and one yield
take already decided when it reaches four.

Three bounds follow, with the home returning each m_hreq credit in the
cycle after its flit:

* A resend waits for at most the writeback started before the resend queue
  became non-empty. The derivation of the resend term is in the interface
  specification (Response bound).
* A writeback read out waits for at most the five writebacks read out before
  it, one first acquire for each writeback start ahead of it, and the
  resends that wait or arrive meanwhile. This gives the writeback wait ``W``
  of the interface specification (Response bound).
* A first acquire at the head of its queue waits for the resends sent
  meanwhile, the beats of writebacks already started, at most one writeback
  start and its credit. It leaves within ``6 + k * r`` cycles of reaching
  the head, where ``r`` is the number of resends sent meanwhile and ``k`` is
  2 with four or more ``m_hreq`` credits and 3 with three
  (``a_first_wait_bounded``). This gives the first-acquire wait ``Q`` of the
  interface specification (Response bound).

The figures 6 and ``k`` come from bounded runs of the sender alone at 3, 4
and 8 credits, which are not part of the repository (Formal proofs,
rfa_coh). ``a_first_wait_bounded`` is armed only while the sender's
credit count equals that of a home that returns every credit in the cycle
after its flit, from eight cycles before the acquire reaches the head to its
commit. ``a_first_passed_once`` holds for any credit timing.

The turn costs the sender some cycles. A first acquire that a writeback
start has passed holds every later writeback start until it leaves, also in
cycles in which beats or a missing credit keep the acquire itself off the
channel, so a credit can lie unused for up to two cycles after each such
start. ``W`` counts these cycles.

``W`` keeps the property that the writeback slots rest on. A miss buffer is
taken only with a free writeback slot, and the slot frees on WB_ACK, so a
writeback that could be passed without bound by acquires would hold back
allocations, and with them the victim picks that eviction relies on.

Writeback slot turn
~~~~~~~~~~~~~~~~~~~

With every miss evicting a valid line, a writeback slot is held from the
allocation of its miss buffer to the WB_ACK of its WRITEBACK, and the buffer
of the same index cannot be taken again before that. Sixteen slots at 0.12
misses per cycle leave at most 133 cycles a turn. The shortest turn, with a
home that answers WB_ACK 120 cycles after beat 1, counted from the cycle
``ca_mb_alloc`` is high (a):

=====================================================  ==========
step                                                   cycle
=====================================================  ==========
buffer and slot taken, victim read-out chosen ahead    a
victim read-out taken                                  a+1
ACQUIRE_UNIQUE on ``m_hreq``                           a+1
line on ``ca_rdo_data_valid``, direct writeback start  a+7
WRITEBACK beat 1 on ``m_hreq``                         a+9
WB_ACK on ``s_hgnt``                                   a+129
WB_ACK taken, slot free in the next cycle              a+130
``co_mb_ok`` high                                      a+131
next ``ca_mb_alloc`` of the same buffer                a+132
=====================================================  ==========

The turn reaches 132 cycles only when the victim read-out is taken in a+1
and the writeback goes direct. The victim read-out chosen ahead therefore
goes before a fill (Pseudo-operation choice), and a direct writeback before
a first acquire (above). The fill and the acquire of a miss buffer have
slack, because the buffer frees at FILL_DONE, about 126 cycles after its
allocation, and then waits for its slot.

Without these two rules and the start in the data cycle, the read-out was
taken in a+3 and one writeback in four went through the RAM, on average,
and the mean turn was about 136 cycles. ``make perf-distinct-miss`` now
measures 0.122 per cycle, a mean turn of about 132 cycles, against 0.119
before.

Grant queues
~~~~~~~~~~~~

The s_hgnt receiver splits the flits by their type field as they arrive.
GRANT beats go to the beat queue, RETRY, CREDIT_GRANT and WB_ACK to the
message queue:

=================  =============  ===============================================
queue              entries        contents
=================  =============  ===============================================
``u_beat_fifo``    4              whole flit with its slice parity results
``u_msg_fifo``     4              type, tag, beat and whether any slice had a
                                  parity error
=================  =============  ===============================================

Each queue has four entries because the home holds four credits and can spend
them all on one kind. A flit with a parity error in slice 0 is sorted by its
received type field and dropped at the head of the queue it lands in.

The message queue takes its head in every cycle it is valid, so a RETRY or
CREDIT_GRANT is taken in the cycle after it arrives and the queue never holds
more than one flit under a home that sends one flit per cycle. The beat queue
head still waits until its victim has been read out and the fill register is
free. Nothing in the message queue waits for it.

Each miss buffer still sees its own home answers in the order of the
interface specification:

* A buffer gets GRANT, or RETRY followed by CREDIT_GRANT. RETRY and
  CREDIT_GRANT share the message queue and keep their order.
* The GRANT of a resend arrives after the resend, which left after its
  CREDIT_GRANT was taken.
* A GRANT in the beat queue keeps its buffer allocated until its second beat
  is taken, so no new acquire, RETRY or CREDIT_GRANT of that buffer can
  follow it.
* WB_ACK names a writeback slot. A slot's WRITEBACK leaves only after its own
  read-out, and a line is acquired again only after the WB_ACK of its last
  WRITEBACK, so taking a WB_ACK ahead of a waiting GRANT changes nothing that
  the GRANT depends on.

The home answers an acquire with GRANT or RETRY, never both. To keep the
outcome of a breach in arrival order, rfa_coh_grant counts the GRANT beats of
each buffer in the beat queue (``queued_reg``, incremented when a beat enters
and decremented when it leaves). A RETRY or CREDIT_GRANT taken while its
buffer has a beat queued is dropped as unexpected, as the single queue did. A
WB_ACK names a writeback slot and is not held to this.

Both queues can free an entry in one cycle, while the receiver returns one
credit per cycle. rfa_coh_grant counts the frees not yet passed on in
``free_owed_reg`` and passes one per cycle. A cycle with two frees has at
least two flits queued, so the count never exceeds three, and a credit leaves
at most three cycles after its entry freed. With four credits and a credit
loop of three cycles, this does not slow a stream of one flit per cycle.

Two flits of the queues can be dropped as home-channel errors in one cycle.
Both raise the cause, and the beat queue's is logged. Because a message can
pass GRANT beats, HOME_ERR_LOG holds the first error in the order the unit
takes the flits.

Two GRANTs whose victims are not yet read out can hold all four s_hgnt
credits, and the home then cannot send a CREDIT_GRANT until one of them
fills. That wait comes before the CREDIT_GRANT is on s_hgnt, so it is not
part of ``R``. The victim read-out is asked for when the buffer is allocated
and is served within the read-out wait of Read-out order, so a GRANT beat
holds its credit for a bounded time, which the interface specification
counts in the grant credit wait ``G`` (Response bound).

Fills and read-outs
-------------------

rfa_coh drives fills and read-out requests from registers and holds each
request unchanged until the cache takes it. A read-out returns the whole
line in one cycle.

===================  ======  ==========  ==========================================
signal               width   from        meaning
===================  ======  ==========  ==========================================
co_fill_valid        1       coh         a grant beat to write
co_fill_set          6       coh
co_fill_way          2       coh
co_fill_beat         1       coh
co_fill_data         256     coh
co_fill_poison       4       coh         one bit per granule
ca_fill_ready        1       cache       the beat is taken (decode)
co_rdo_valid         1       coh         a read-out request
co_rdo_set           6       coh
co_rdo_way           2       coh
co_rdo_dest          5       coh         {snoop, slot}, a writeback or snoop slot
co_rdo_lose          1       coh         the way leaves VALID (snoop or yield)
ca_rdo_ready         1       cache       the request is taken (decode)
ca_rdo_data_valid    1       cache       the line of a taken read-out
ca_rdo_dest          5       cache
ca_rdo_data          512     cache
ca_rdo_poison        8       cache
ca_rdo_dirty         1       cache
===================  ======  ==========  ==========================================

A read-out waits until the way is filled and no atomic on the line is in
flight. A read-out for a snoop or yield then makes the way REACQ when its
chain pin is set, INV otherwise.

Pseudo-operation choice
~~~~~~~~~~~~~~~~~~~~~~~

rfa_cache_issue chooses in cycle t the fill, read-out or scrub that the
pseudo pipeline takes in t+1, and registers the choice with the set, way and
beat (or destination kind) it was made for. In t+1 the ready is a decode of
those registers:

* ``ca_fill_ready`` is the registered fill choice, ``co_fill_valid``, and an
  equality compare of ``co_fill_set``, ``co_fill_way`` and ``co_fill_beat``
  with the registered ones,
* ``ca_rdo_ready`` is the registered read-out choice and ``co_rdo_valid``,
  and for a victim read-out chosen ahead (below) an equality compare of
  ``co_rdo_set``, ``co_rdo_way`` and the snoop bit of ``co_rdo_dest``.

The choice of t considers, in the priority fill, read-out, scrub:

* a fill or read-out that rfa_coh presents in t and that is not taken in t,
  because it is presented again in t+1,
* after a beat 0 taken in t, beat 1 of the same way. rfa_coh loads the next
  grant beat into its fill register in the cycle the cache takes a beat, so
  beat 1 is presented in t+1 when it has arrived,
* when ``ca_mb_alloc`` with a valid victim is seen in t and no read-out is
  presented, the victim's read-out of the allocated way, which rfa_coh loads
  in t when its read-out register is free,
* the scrub way, when a scrub is due.

Two choices go before a fill. In the choice cycle of a read-out claim a
ready read-out goes first (Claims of fills and read-outs). Outside the
choice cycle of any claim, the victim read-out chosen ahead goes first,
because the writeback slot turn limits distinct misses (Writeback slot
turn). In the choice cycle of a fill claim the fill keeps its slot. A fill
that loses a choice to the victim read-out is presented again and may place
its claim in that cycle, and the claim then goes unused if the fill is taken
in the next cycle.

A choice made ahead that rfa_coh does not present in t+1 fails its compare.
Nothing is taken, and the bank slots reserved for it stay unused for that
cycle. A fill that gave way to such a choice has lost that cycle.

A choice of t reads or fills its banks in slot 4 counted from t (slot 3 from
the cycle it is taken), and a scrub rewrites in slot 7. The registered issue
limits of t+1 include the choice of t and the claim made in t (below). The
scrub pointer moves on in the cycle the scrub is taken.

The scrub is checked again in the cycle it is taken, against the way state
and ``way_pinned`` of that cycle, and dropped when its way is no longer
VALID, unpinned, unquarantined and free of a yield, or when
``tr_miss_valid`` names its set. A dropped scrub moves the pointer on, and
the way is scrubbed in the next round. So a scrub is never taken on a way
that the victim pick of the same cycle can take, even when an allocating
hit of the cycle before moved the candidate onto it (review finding TP5).
The set check alone is enough for that. The choice makes the same set
check, which keeps the scrub off a set with a presented miss one cycle
earlier. The read-out
accept and the scrub pin set that the pseudo pipeline sends to the tag
stage are produced in the cycle the operation is taken.

An integer atomic picked in the cycle of a scrub choice writes in S10, which
is the cycle of the scrub rewrite (slot 6 from the take). The pick reads
limits registered before the choice, and the choice cannot see the pick of
its own cycle, so the two would meet on one bank port. The take therefore
drops a scrub when the issue register holds an integer atomic. Unlike the
other drops, this one keeps the pointer and owes its interval again (below),
so the same way is chosen again when its slots are free. FADD writes two
cycles later, and fills and read-outs work in slot 3 from the take, so
neither meets the pick of the choice cycle. ``a_scrub_take_not_on_pick``
checks the take and ``a_bank_port_single`` the ports. A scrub chosen in a
reserved cycle is never dropped this way.

Claims of fills and read-outs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill or read-out that rfa_coh presents in t, that is not taken in t, and
that only its bank slots keep from the choice of t, claims its banks in slot
10 counted from t. A fill claims the four banks of its beat and a read-out
every bank. From the limits registered in t on, the claimed slot counts as
taken for atomics, so the FADD picked in t+1, the integer atomic picked in
t+3 and the read of the pick of t+8 are kept off those banks. The choice of
t+6, taken in t+7, reads or fills in the claimed slot. A scrub never uses
it.

When a fill and a read-out both wait for a claim, the claims take turns, and
the one that did not get the last claim gets this one. In the choice cycle
of a read-out claim a ready read-out goes ahead of a fill, and a fill uses
the slot only when no read-out is ready. In the choice cycle of a fill claim
the fill goes first, also before a victim read-out chosen ahead. Without the
turns a read-out could wait for as long as grants keep fills coming.

Slot 10 is the first slot that no atomic picked up to t can reach, so a
stream that writes its bank in every pick cannot fill it before the claim is
made. Counted from t:

=========================================  ============
access already placed or placeable         slot
=========================================  ============
FADD write of the pick of t-1              8
FADD write of the pick of t (not visible)  9
integer write of the picks of t-1 and t    6, 7
read of the pick of t                      2
fill, read-out or scrub chosen up to t     4 at most
scrub rewrite of a choice up to t          7 at most
read of a hold made in t                   10
writes of holds made in t-5 and t-7        10
reserved scrub slot                        any
=========================================  ============

The claim is therefore made only when slot 10 of its banks is free of every
hold, the hold made in t and the held writes included, and is not a
reserved scrub slot. A hold never gives way to a claim, so a hold is still
free on every slot when it is made, and the bound on the oldest ready head
does not change. One claim is kept at a time, from the cycle it is made to
its slot.

A claim is blocked in the cycle a hold is made and in the cycle five
(integer) or seven (FADD) cycles later, when the held write lies in slot 10.
Holds are made at least eight cycles apart, so holds block at most two
cycles in a row. A scrub reservation blocks one claim (below), and
reservations are at least seven cycles apart, so at most three cycles in a
row are blocked. The wait of a fill or read-out that only its bank slots
hold back, counted from the cycle it is first presented (p), is then
bounded as follows:

- A claim made up to p-1 is gone by p+10.
- At most one claim of the other kind is made ahead of it, by p+13, and is
  gone by p+24.
- Its own claim is made by p+27 and taken seven cycles later, by p+34, and
  the banks are read or filled in p+37.

``a_blocked_fill_taken`` and ``a_blocked_rdo_taken`` (rfa_pseudo_wait_sva)
count the cycles in a row in which a presented fill or read-out is not
taken while ready but for its bank slots, and fire above 34. For a fill
these cycles include the ones it gives to a victim read-out chosen ahead.
Such a cycle can place the fill's claim like a cycle held back by slots,
and it never takes the choice of a fill claim, so the bound above still
holds.

A stream that writes a claimed bank in every pick loses one pick for each
claim, and two for a read-out claim when it also reads. The claim rule is
the same for integer streams, which write in slot 7 and never reach slot 10
either.

Scrub interval and reserved slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interval counter runs freely while the scrub is on and reloads
SCRUB_INTERVAL every SCRUB_INTERVAL cycles. Each reload owes one visit of
the scrub pointer. A scrub choice, or a pass over a way that is not a
candidate, pays one visit, and a take dropped for an integer pick owes it
again. The owed count saturates at three. A scrub that waits therefore does
not delay the next one, and a wait of up to three intervals is made up
later. A scrub is not chosen in the cycle of its own take.

A scrub choice in t needs slots 4 and 7 free on every bank. An integer
stream that reads or writes some bank in every slot never leaves such a
pair. When a visit has been owed for two cycles and the way is a candidate,
the issue logic reserves slots 8 and 11 on every bank, counted from the
reservation cycle r, for a scrub choice in r+4:

* Slot 8 is the first slot past the read (slot 2) and the integer write
  (slot 7) of the pick of r, which the reservation cannot see. The FADD
  write of that pick (slot 9) misses both slots.
* Of the earlier picks, only an FADD picked in r-1 can write in slot 8. It
  is in the reservation register in r. When it holds slot 8, the
  reservation takes slots 10 and 13 for a choice in r+6 instead (the far
  reservation), which no pick made up to r can reach. The near reservation
  is taken whenever it is free, so a stream that writes one bank in every
  pick still lets the scrub in.
* From the limits registered in r on, both slots count as taken on every
  bank. No later pick reads or writes in them, and the pick of r+4 cannot
  write in the rewrite slot, so the take is never dropped for a pick.
* The reservation is made only when no hold or fill or read-out claim holds
  either slot, the hold and the claim made in r included. A claim is not
  made into a reserved slot, so the near reservation of r blocks the claim
  of r+1 and the far one the claim of r+3. A hold whose read would land in
  a reserved slot is made a cycle later. The hold writes lie past every
  reserved slot.
* While the reservation waits, no other scrub is chosen. In r+4 (r+6 for
  the far reservation) the scrub goes ahead of a fill or read-out. If the
  way is no longer a candidate, the visit is passed over as usual and the
  slots stay unused.

A scrub owed on a way that stays a candidate is therefore chosen at most six
cycles after the visit falls due (eight with the far reservation), and taken
a cycle later, unless a hold or claim holds the reserved slots. We wait two cycles
before reserving so that a scrub can still use a free pair that sparse
traffic leaves, while the reserved choice stays inside an interval of eight
cycles. A reserved scrub takes the same bank slots as any other scrub. A
stream loses the read and the write that would have used each of the two
slots, at most four picks, or two for a one-word stream that forwards its
reads. ``a_scrub_reserved_chosen`` checks that the reserved choice is made,
``a_scrub_reserved_not_on_pick`` that no integer atomic is picked beside it,
and ``a_limits_exact`` covers the reserved slots in the limits.

=====================================================  ==========
event of one read-out                                  cycle
=====================================================  ==========
request loaded into the rfa_coh register               end of t-1
presented, checked and chosen                          t
``ca_rdo_ready``, pseudo pick, read-out accept update  t+1
banks read (S5), dirty flag taken from ``way_dirty``   t+4
line on ``ca_rdo_data_valid``                          t+7
=====================================================  ==========

A victim read-out chosen ahead is taken in the cycle rfa_coh first presents
it, as in the earlier RTL. So is beat 1 of a fill. The earlier RTL took beat
0 in the cycle it was presented and beat 1 two cycles later, and so does
this one for beat 1, so FILL_DONE and the release of the miss buffer keep
their cycles. Only beat 0, a snoop or yield read-out and a victim read-out
that finds the register busy are taken one cycle later than before.

One buffer turn of the distinct-miss test runs from the acknowledge to the
next acknowledge of the same buffer, through the victim read-out, WRITEBACK
and WB_ACK, and through the acquire, GRANT and FILL_DONE. On the coherence
side it is as long as before: the room flag counts a buffer freed in f and
allows the acknowledge in f+1 (as before), the victim read-out and beat 1
keep their cycles, and beat 0 moves inside the GRANT's two-beat window.
Run on the whole design with the registered request stage, tag stage and
tracker, the bench top_targets measured 0.127 distinct-line misses per cycle
(0.126 before), which puts the mean buffer turn at 16 / 0.127, about 126
cycles. The turn was derived from the rate and not traced buffer by buffer.
That home sent WB_ACK four cycles after the WRITEBACK. With WB_ACK 120 cycles
after it, as the target now defines the home, the writeback slot sets the
turn (Writeback slot turn).
The same run measured a hit latency of 13 cycles and 1.000 contended ADDs per
cycle.

Way state in the choice
~~~~~~~~~~~~~~~~~~~~~~~

The choice reads the way state that the tag stage gives rfa_cache_issue and
rfa_cache_pseudo, which is the state registers with the update records
applied (Tag-stage pipeline). An update produced in u is registered at the
end of u and seen from u+1, and a decision of u is seen from u+1. The
in-flight checks read the atomic and pseudo stages of t and the operation
taken in t. Each check either holds its value until t+1 or changes only
towards allowing the request, so a request can be chosen later than with
the state of t+1, never wrongly:

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - change that the choice of t does not see
     - why it is harmless
     - check
   * - fill done in t, the way leaves PEND
     - a read-out that waited for the fill is chosen later
     - none needed
   * - read-out accept in t, the victim's read-out is no longer due
     - the fill of the way is chosen in t+1 at the earliest, taken in t+2
       and writes in t+5, after the read-out read every bank in t+3 or
       earlier (SR2)
     - ``a_fill_after_victim_read`` (rfa_cache_pseudo_sva)
   * - an atomic picked in t on the way of a chosen read-out
     - cannot happen. A read-out way is SNOOPED, PEND with its victim due,
       or HELD with its hold done, and its chain issues nothing then.
     - ``a_no_pick_on_rdo_way`` (rfa_cache_pseudo_sva)
   * - a chain pin, snoop match or victim pick in t on the scrub way, or a
       new candidate
     - the scrub is checked again when it is taken and dropped
     - ``a_scrub_on_valid`` (rfa_cache_env_sva), ``a_victim_no_scrub_pin``
       (rfa_cache_tags_formal_sva)
   * - a read-out or fill taken in t
     - rfa_coh empties its read-out register for a cycle after a take and
       moves its fill register to the next beat, the choice of t leaves out
       a request taken in t, and the in-flight check counts the operation
       taken in t, so one request is never taken twice
     - ``a_rdo_taken_once`` and ``a_fill_beat_taken_once``
       (rfa_cache_pseudo_sva)
   * - the write of the last held atomic, before the read-out's dirty flag
     - a read-out is chosen only when no atomic on the way is in flight in
       S4 to S12, so the last write w is at most t-1 and ``way_dirty``
       shows it from t at the latest. The flag is taken at the bank read in
       t+4 (review finding TP4).
     - ``a_rdo_dirty_after_write`` (rfa_cache_pseudo_sva)

The ready no longer depends on the tag stage of its own cycle, which removes
the path from the cache's fill-done register through the choice into
rfa_coh's read-out request registers. ``tr_rdo_wait`` keeps its meaning,
because ``co_rdo_set`` is unchanged from the choice to the cycle the request
is taken. ``co_rdo_lose`` (the way leaves VALID, a snoop or yield read-out)
is an existing rfa_coh register and is read in the take cycle as before.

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
FADD holds the result slot. An FADD can complete then, but it arms nothing.

Snoops and holds
----------------

rfa_coh presents a snoop to the tag stage on ``co_snp_valid`` and
``co_snp_line`` and reads, from registers in the next cycle, ``ca_snp_kind``
(MISS, IDLE, CHAIN, PEND, GONE), ``ca_snp_set`` and ``ca_snp_way``. The
tag stage moves IDLE to SNOOPED and CHAIN to HELD at the end of the match
cycle. GONE (REACQ or SNOOPED) is answered as a miss.

=====  =======================================  =================================
cycle  rfa_coh                                  rfa_cache
=====  =======================================  =================================
t-1    slot picked, presentation
       registers loaded
t      slot in LOOK, snoop presented            match against the registered way
                                                records, state change at the end
                                                of t, result registered
t+1    slot still in LOOK reads the result and  hold armed on ``ca_hold_valid``
       compares its line with the               (bit 0) for a CHAIN or PEND
                                                match
       writeback slots, the next snoop may
       be presented
t+2    hold or read-out request registered
t+3    ``co_hold_valid`` or ``co_rdo_valid``
=====  =======================================  =================================

``look_slot_reg`` names the slot presented in t and ``match_slot_reg`` the
slot whose result arrives in t+1, so a snoop presented while the previous
result is pending never takes that result. A slot stays in LOOK for both
cycles, so at most two slots are in LOOK, one presented and one waiting for
its result. The snoop answer therefore leaves one cycle later than before.

The writeback-slot compare moves to the result cycle and reads only
registered slots. By then the slots hold every victim that the tag stage
picked up to t-1 and every yield taken up to t, which are exactly the lines
that had left the tag stage by the match:

* a victim picked in t cannot be the snoop's line, because the pick gives
  way when the snoop presented in t has the line of its candidate,
* a yield taken in t, in the snoop's own cycle or before, holds its
  writeback slot from t+1 (below),
* a slot freed by WB_ACK in t no longer matches, and the tag stage answers
  MISS for its line, so the snoop is answered as a miss as before. Because
  the compare is made in t+1, a slot freed in t and taken again by a new
  victim in t+1 is never mistaken for the old line.

``a_snoop_result_slot`` and ``a_snoop_look_slot`` (rfa_coh_snp_sva) check
the pending-slot rule, and ``a_no_victim_of_snoop`` (rfa_coh_sva) checks
that the allocation seen in the result cycle does not carry the snoop's
line.

One cycle after the tag stage makes a way HELD, rfa_cache arms the hold in
the tracker on ``ca_hold_valid`` (bit 0 for a snoop, bit 1 for a yield) with
``ca_hold_set`` and ``ca_hold_way``. The tracker sets the chain's budget to
min(4, entries queued and not yet issued) in that cycle, so an operation
picked in the cycle of the match is charged to it. A chain still waiting for
its fill is counted when FILL_DONE arrives. For CHAIN and PEND, rfa_coh also
sends ``co_hold_valid`` with (set, way), which only says that it waits. It
now follows the arm by two cycles rather than one, and a checker bound to
``rfa_top`` asserts that a ``co_hold_valid`` with the same (set, way)
follows every arm within 8 cycles. The tracker answers ``tr_hold_done``
with (set, way) once the budget is spent and ``co_hold_valid`` has arrived,
or in the cycle after ``co_hold_valid`` when the chain is empty or gone, and
rfa_coh then asks for the read-out.
Entries removed by a miss timeout come off the budget (SR6). Counting the
budget when ``co_hold_valid`` arrived, two registers after the match, let up
to six operations run (model-checking finding MC12).

Set-pressure yield
~~~~~~~~~~~~~~~~~~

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

``co_yld_ready`` is a register of rfa_coh, and a yield is taken in a cycle
in which it and ``ca_yld_valid`` are high. The take is an update record of
the tag stage, which most decisions see from the next cycle. The snoop match
counts a take of its own cycle, so a snoop matched in the take cycle finds
the way HELD under the yield and reports CHAIN without an arm. The tag stage
makes the way HELD once and arms only the yield's hold. In
rfa_coh the result arrives in the next cycle, when the yield's writeback
slot already holds the line, so the slot compare finds it and the snoop is
answered from that slot, as a snoop one cycle later is. rfa_coh sends no
hold request and no read-out for it. ``a_snoop_sees_yield_slot``
(rfa_coh_sva) checks that the compare finds the slot. A snoop match that
takes the way one cycle or more before the take withdraws the yield, because
the tag stage forms ``ca_yld_valid`` from the state that holds the match.

The LOST event reaches the tracker one cycle after the read-out, so the old
chain still names the way in the cycle after the read-out. A miss that took
the freed way in the read-out cycle would be named by its own chain in that
cycle too, and two chains would name one way. The victim pick therefore
offers a freed way only from the next cycle (see the tag-stage pipeline). A
chain end picked in the read-out cycle also still names the way. It arrives
in the next cycle, and the tag stage drops a chain end that names the way of
the previous cycle's yield read-out (RT7). The read-out happens at the same
distance from the cycle it is taken as before, so the rule still names the
right cycle.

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

Read-out requests of rfa_coh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop slot in the read-out state takes a line on ``ca_rdo_data_valid``
only after rfa_coh_rdo has seen the cache take its read-out
(``ca_rdo_ready`` with the slot's destination), and it takes one line per
read-out. Any other line sent to a snoop destination is ignored.

A held snoop on a PEND way asks for its read-out only after the miss buffer
that fills the way has been freed (the fill wait). The buffers that a slot
waits for are fixed in the cycle after its result, from the slot's
registered (set, way), and each drops out when it frees. A buffer allocated
on the way later is not waited for. The tag stage never offers a PEND, HELD
or SNOOPED way as a victim, so this does not happen in the design, but
without the rule every new allocation on the way would hold the snoop
read-out back while writeback read-outs went ahead.

The four snoop slots of rfa_coh share the m_snprsp sender, the read-out
request register and the writeback RAM read. Each of the three picks is
round-robin, starting after the slot it served last. With a fixed pick, a
stream of missing snoops in slot 0 kept a held snoop in slot 1 from being
answered for as long as the stream ran (found by the small-size rfa_coh
proof).

Read-out order
~~~~~~~~~~~~~~

rfa_coh_rdo loads one read-out at a time into its request register, and only
while the register is empty. Two kinds ask for it:

* a snoop slot in its read-out state, once its fill wait is over,
* a writeback slot, for the victim of a miss buffer taken with a valid
  victim (in the cycle of ``ca_mb_alloc``) or for a yield (in the cycle the
  tracker reports the yield's hold done, ``wb_rdo_start``).

Writeback slots are served in the order they asked. ``order_reg`` is a queue
of writeback slot numbers, ``NUM_MB`` deep, with its count in
``order_count_reg``. A victim enters it in the cycle of its allocation unless
the register loads that victim in the same cycle, which it does when the
register is empty, nothing else waits and the read-out data queue has room
(the cache may then have chosen it ahead, as before). A yield enters in the
cycle of its hold done. A victim and a yield can enter in one cycle, the
victim first, so the queue takes up to two entries a cycle. A slot is in the
queue at most once, and it leaves only from the head, in the cycle the
register loads it. The set, way and lose flag of the head slot are selected
by the head entry. The queue is reset empty, and the checker asserts that
its contents are exactly the slots with ``wb_rdo_req`` set
(``a_order_matches_requests``).

Snoop slots are served round-robin among themselves, and ahead of writeback
slots, with one exception. ``rdo_wb_wait_reg`` counts the cycles in which
the queue holds a slot and the register is empty or holds a snoop read-out.
It restarts at zero when the queue is empty or a writeback slot is loaded,
and stops at ``WB_WAIT_LIMIT`` (64, a parameter of rfa_coh). The count
resets to zero. In a cycle in which the register is empty:

#. While the count is at 64, the head writeback slot is loaded, once the
   read-out data queue has room. No snoop read-out is loaded until then.
#. Otherwise a waiting snoop read-out is loaded.
#. Otherwise the head writeback slot is loaded when the data queue has room.

A snoop read-out therefore waits for at most one writeback read-out per
turn, however long the cache takes a read-out, and writeback slots are
loaded at most 64 cycles plus two read-out turns apart while one waits. We chose an age limit over strict turns
because turns put a writeback read-out ahead of many held snoops, and the
snoop answer time is part of the line work ``E``. Snoops arrive only as fast
as the home grants lines again, and the limit acts only under a stream of
them.

A read-out is loaded after at most:

* for a writeback slot, five other writeback slots: the slots ahead of it in
  the queue. At most six writebacks are taken and not started (Requests on
  m_hreq), and a queued slot has not started. Each of the six writeback loads
  up to its own comes within 64 cycles and two read-out turns of the one
  before.
* for a snoop slot, 7 others after the one in the register: the three other
  snoop slots and one writeback read-out before each snoop turn, its own
  included. A writeback slot is loaded while a snoop waits only when the count
  is at 64. The count restarts at that load and does not run while the
  writeback read-out holds the register, so the waiting snoop read-out is
  loaded next.

The checker of rfa_coh_rdo asserts the writeback rule (``a_wb_rdo_due``) and
counts, for every waiting slot, the read-outs loaded ahead of it
(``a_wb_rdo_ahead`` at most five writeback slots, ``a_snp_rdo_ahead`` at most
seven read-outs). The interface specification (Response bound) turns these
into the read-out wait ``V`` and the grant credit hold ``G``.

Cases the order has to survive:

* A victim and a yield ask in the same cycle as the head is loaded. The
  count drops by one and rises by two, and the two new entries land behind
  the remaining ones, the victim first.
* The count reaches 64 while the data queue has no room. Nothing is loaded
  until room returns, which takes at most the return and write of the lines
  already taken, and then the head slot is loaded.
* A snoop slot whose fill wait ends in a cycle with the count at 64. It waits
  for that one writeback load.
* The queue empties with the count at 64 (its last slot loaded). The count
  restarts, and a victim that enters next waits its own 64 cycles.
* A yield taken into a slot whose previous WRITEBACK has just been
  acknowledged. It asks only at its hold done and queues behind every slot
  that asked before, whatever its number.

The other picks of rfa_coh that several requesters share:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - pick
     - order
     - why a waiting requester is served
   * - hold request register (rfa_coh_rdo)
     - yield, then lowest snoop slot
     - one hold is sent per cycle, a slot has one hold at a time, and its
       next hold needs a new snoop through the tag stage, so a hold waits at
       most ``NUM_SNP_SLOT`` cycles
   * - snoop presentation to the tag stage (rfa_coh_snp)
     - lowest slot in NEW
     - one slot is presented per cycle and a slot is NEW once per snoop, so
       a snoop waits at most ``NUM_SNP_SLOT - 1`` cycles
   * - timeout report (rfa_coh_mb)
     - lowest buffer with a timeout pending
     - one report per cycle, and a buffer times out once per allocation, so
       a report waits at most ``NUM_MB - 1`` cycles
   * - writeback RAM read of a snoop slot (rfa_coh_wb)
     - writeback start first
     - a RAM writeback start needs two of the four ``m_hreq`` credits and
       holds them for six cycles, so the port is free without a start within
       a few cycles
   * - m_snprsp sender, RAM read among snoop slots
     - round-robin
     - as above
   * - acquires, writeback starts
     - queues and turns
     - Acquire order, Requests on m_hreq

Miss buffer, yield slot and snoop slot allocation take the lowest free entry.
No requester waits on those picks.

Every input of the read-out request register is now a register of rfa_coh
or a decode of the registered ``ca_rdo_ready``, so the request path no
longer runs through the snoop match or the cache's choice.

Timeouts go from rfa_coh to the tracker on ``co_tmo_valid`` with (set, way).
The tracker answers every waiting entry of that chain RETRY through rfa_resp
(``tr_tret_valid``, entry, rid, seq, pool, with ``rs_tret_ready``).

Review cases on the coherence side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* DR1, two requests for one line in consecutive cycles. They make one chain
  and one miss, so rfa_coh gets one allocation. ``a_one_acquire_per_line``
  would catch a second buffer on the line.
* DR2, a hit on an idle line in the cycle a snoop takes the way. The match
  makes the way SNOOPED at the end of t, and rfa_coh reads IDLE in t+1 and
  asks for the read-out in t+2, presented in t+3. The read-out is chosen
  only when no atomic on the line is in flight, and the new chain waits for
  LOST, so it issues nothing on the way. When a victim pick and a hit meet
  instead, the acknowledge is held back in the tag stage and rfa_coh sees
  no allocation.
* RT7, a chain end in the cycle of a yield read-out. The yield read-out is
  chosen in t, taken in t+1 and read at the same distance from its take as
  before, so the tag stage's drop rule for the chain end of the next cycle
  is unchanged. rfa_coh keeps ``co_yld_ready`` low from the take until the
  yield's hold is done, so no second yield meets the read-out.
* TR1, a chain that ends while its way is HELD. rfa_coh holds the snoop in
  HOLD until ``tr_hold_done`` and then asks for the read-out, which the
  cache chooses once no atomic is in flight. A HELD way is never a victim,
  so no allocation names it in between.
* TR2, ``tr_miss_line`` through the victim pick. ``co_mb_ok`` was a
  combinational compare of ``tr_miss_line`` with the writeback slots in
  that path. It is now a register, compared with the line of the cycle
  before, so rfa_coh adds no logic between ``tr_miss_line`` and the
  acknowledge.

Immediate responses
-------------------

RETRY and PROTOCOL_ERROR from rfa_ingress go to rfa_resp on ``ig_imm_valid``,
``ig_imm_rid``, ``ig_imm_seq`` and ``ig_imm_status`` with ``rs_imm_ready``.
They leave the head of a 4-entry immediate queue in rfa_ingress, which the
I2 decision fills and whose room the launch rule reserves, so a full queue
holds flits in the input buffer and never a flit in I1 or I2.
m_rsp priority is completions, then timeout retries, then replays, then
immediate responses, then a SYNC flit. Timeout retries, replays and
immediate responses go only while the completion queue is empty, with no
captured and no uncaptured entry (``cq_empty``). A replay read takes the
pool port from a capture, so a replay sent while a completion waits for its
capture would make room for the next read, and copies that keep coming
could keep the completion uncaptured. While the queue holds an entry, the
replay output queue of rfa_dedupe cannot drain, so at most four replay
reads hold back the captures. A completion is captured and sent in one
cycle, and ``rs_rpl_ready`` is a decode of rfa_resp registers and the
credit count, not of ``dd_cap_ready``.

An immediate response that has waited 32 cycles goes ahead of all of them,
so a stream of completions cannot hold back a RETRY for longer. Such a
forced send sets ``cq_turn_reg``, and the next credited send follows the
normal order, so a waiting completion goes next. The wait counts cycles,
and without the turn, credits that come back more than 33 cycles apart
would all go to aged immediate responses while rfa_ingress keeps its queue
filled. With a credit in every cycle the turn changes no send. rfa_resp_sva
checks the order in sends, which holds for any credit timing:

- ``a_completion_turn``: while the queue holds an entry, no two credited
  sends in a row go past it.
- ``a_atomic_send_wait``: while a captured atomic response waits, at most
  nine credited sends go before an atomic send, the four barrier responses
  ahead of it and a forced immediate response before each of the five.
- ``a_immediate_after_age``: once the immediate head has waited 32 cycles,
  at most one other credited send goes before it.

The send wait ``S`` and the output wait ``O`` of the interface
specification (Response bound) follow from this order. Timeout retries and
replays have no bound beside a stream of completions. The Response bound
needs none, because it assumes that no miss timeout fires, and a replay
answers a copy rather than an admitted request.

rfa_resp and rfa_sync drive m_rsp and m_evt through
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
  step by it, and drops a flit that arrives while every credit is owed
  (SYNC step on ``s_req`` below). The head register frees its buffer in
  every cycle it is valid, so the freed buffer is the head valid register.
- ``s_hgnt`` (rfa_coh) drops nothing and keeps no balance
  (``KEEP_BALANCE`` = 0). Its buffer frees come from the beat and message
  queues through ``free_owed_reg``, one per cycle (see Grant queues). The
  slice errors are queued with the flit, and the head logic judges them,
  because a GRANT beat with bad data slices is still filled, with every
  granule poisoned.
- ``s_snp`` (rfa_coh) drops a flit with a parity error and returns its credit
  at once.

In every case a credit also goes back when the unit frees the buffer (the
input FIFO head, a grant queue head or the snoop slot).

SYNC step on ``s_req``
~~~~~~~~~~~~~~~~~~~~~~

A good SYNC that arrives in cycle T is registered with the limits of its
step, and the step reaches ``R``, the owed count and the balance in T+1. The
registers of the receiver are these:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Holds
   * - ``rcv_count_reg``
     - ``R``, the good credited flits counted, modulo 256
   * - ``owed_reg``
     - the flits counted less the credits on the wire up to the cycle
       before, signed
   * - ``balance_reg``
     - credits due and not yet decided, signed (negative while a behind step
       withholds)
   * - ``credit_reg``
     - ``s_req_credit``
   * - ``sync_valid_reg``, ``sync_count_reg``
     - the SYNC of the cycle before and its count
   * - ``sync_room_reg``, ``sync_spare_reg``
     - ``8 - O`` and ``8 + O`` of the cycle the SYNC arrived

The owed count ``O`` of a cycle is ``owed_reg`` less ``credit_reg``, because a
credit counts as returned in the cycle it is on the wire. In T+1 the step is
``d`` cut to ``min(d, room)`` when ahead and to ``-min(-d, spare)`` when
behind, and it is added to ``R``, to ``owed_reg`` and to the balance in the
same cycle. A credit is paid in a cycle when the balance with that cycle's
returns and step is above zero.

Three rules keep the step exact:

- No credit is decided in the cycle T that a good SYNC arrives, so
  ``credit_reg`` is low in T+1. A credit decided in T would leave in T+1,
  before the step reaches the balance, while ``O`` of T still counts it as
  owed. A behind step could then not withhold it, and ``O`` would end one
  below the specification's value. The credit stays in the balance and is
  paid in T+1 or later, or withheld by the step.
- A SYNC that carries the same count as a good SYNC in the cycle before is
  a repeat, and the credit is decided as usual in its cycle. A repeat never
  steps back. After a held SYNC its difference is the part of the first
  difference that the cut left over, and the cut has already taken ``O`` to
  the limit on that side. Without this rule a mesh that sends its SYNC in
  every cycle while it holds no credit would never get a credit back.
- In T+1 the owed count lacks the step of T until the end of the cycle. The
  SYNC held the wire in T, so no flit was counted, and only the step and
  ``credit_reg`` move ``O`` between T and T+1. A SYNC arriving in T+1 and
  the overfill check in T+1 therefore use the registered limits moved by
  the step, with ``credit_reg`` added to the room and taken off the spare.
  The moved limits come from the difference without waiting for the step:
  room less ``d`` and spare plus ``d``, or room 0 and spare 16 for a cut
  ahead step, or room 16 and spare 0 for a cut behind step. A flit is an
  overfill in T+1 when the room is 0.

In any other cycle the limits and the overfill check read ``O`` from the two
registers alone, so every path into the limit registers and the overfill
check starts at a register.

We worked these cases through the rules (``O`` of the SYNC cycle on the left):

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - The last buffer frees in T, the cycle a SYNC with ``d = -25``
       arrives, ``O = 1``
     - 9 withheld, the freed buffer's credit among them, ``O = -8``
   * - A credit is on the wire in T, ``O = 0`` after it, ``d = -25``
     - 8 withheld, ``O = -8``
   * - ``O = 8`` (buffer full), ``d = 40``
     - nothing returned, ``O = 8``
   * - ``O = -8``, ``d = -3``
     - nothing withheld, ``O = -8``
   * - SYNCs in T and T+1, ``O = 0``, each ``d`` at least 8 behind
     - 8 withheld by the first, none by the second, ``O = -8``
   * - A SYNC in T with ``O = 1`` and ``d = 7``, then a SYNC read as a
       request in T+1
     - 7 returned, the flit in T+1 dropped as an overfill, ``O = 8``
   * - One flit lost, the other seven in the buffer, and the same honest
       SYNC (``d = 1``) in every cycle while the mesh holds no credit
     - the first SYNC holds the credit for one cycle, and from T+1 the
       credits of the freed buffers and the lost flit are paid one a cycle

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

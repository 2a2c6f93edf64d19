Model checking
==============

We check the retransmission and deduplication protocol and the Unique
handoff under snoops with two rumur models in ``dv/murphi``. The message
model (``rfa_msg.m``) covers requesters, the unit and the home node as
message handlers. The pipeline model (``rfa_pipe.m``) covers the part of the
unit that reads protocol state in one cycle and writes it later, clock by
clock. Both are at the smallest size at which requests collide. Every
message that a state does not expect is an error in the message model.

Each fix that a counterexample forced is a constant named ``FIX_...`` in the
model. The passing runs have every fix on. For each finding,
``run_models.sh`` also builds a copy with that one fix off and requires the
verifier to report the violation, so the counterexamples stay reproducible.

Running
-------

``make model`` calls ``dv/murphi/run_models.sh``. It runs outside CI and
needs the Debian package ``rumur`` and a C compiler. For every run the
script copies the model into the build folder (``BUILD_DIR``, default
``build/murphi``), applies the run's constant overrides, generates the
verifier with ``rumur --threads 1 --pack-state off``, compiles it with
``cc -O2 -mcx16`` and runs it under a 300 s limit. It prints the states
explored (the verifier's own count) and the wall time of the verifier, and
it exits non-zero if a tool is missing, a run times out, a passing run
reports any error, or an expected counterexample is not reported. An
optional argument selects runs by name.

Unhit ``cover`` properties count as errors in rumur, so every passing run
also shows that the cases listed under each model were reached.

Message model
-------------

What it models
~~~~~~~~~~~~~~

- Two requesters with their own retransmission timers. A timer may resend
  an outstanding sequence at any time. Every request carries the
  cumulative ack, and an idle requester sends ACK.
- s_req and m_rsp as ordered queues that may drop any flit. Retransmission
  makes duplicates.
- The deduplication window (FREE, IN_FLIGHT, DONE), the ack applied before
  classification, merge, replay from the pool, PROTOCOL_ERROR outside the
  window, and ingress RETRY as a nondeterministic choice (tracker or pool
  full).
- Per-line chains executing in allocation order while the line is held
  Unique.
- One way, one miss buffer with its writeback slot, one snoop slot. A miss
  that needs the way evicts the resident line into the writeback slot and
  sends ACQUIRE_UNIQUE at once, the WRITEBACK follows.
- GRANT, RETRY then CREDIT_GRANT with the credited resend, WRITEBACK and
  WB_ACK, with m_hreq and s_hgnt in order and s_snp and m_snprsp as separate
  channels with no order between s_hgnt and s_snp.
- A home node with a precise directory, and another agent that competes for
  line A. The agent asks for the line (the home snoops the unit with
  CLEAN_INV or INV_RET_DIRTY when the unit is the recorded owner), writes it
  and releases it.
- Every snoop crossing: a snoop against an outstanding acquire (held until
  the fill), against an outstanding writeback (answered from the slot),
  against queued work (the hold), and WB_ACK overtaking a snoop.
- The two home-node rules: WRITEBACK data from a unit that is no longer the
  recorded owner is discarded and still acknowledged, and WB_ACK for a line
  is withheld until every snoop sent for that line before the WRITEBACK
  arrived is answered.
- The miss timeout: waiting entries are answered RETRY and their slots freed,
  the miss buffer stays until the late grant, and a late fill with an empty
  chain leaves the line resident.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - requesters
     - 2 (requester 0 sends two sequences to either line, requester 1 one
       sequence to line A)
   * - window
     - 2 sequences
   * - lines
     - 2, both mapping to the one way
   * - miss buffers, writeback slots, snoop slots
     - 1 each
   * - snoop hold count
     - 1
   * - agent writes
     - 1 in a run
   * - queue depths
     - s_req 2, m_rsp 2, m_hreq 2, s_hgnt 2, s_snp 1, m_snprsp 1
   * - faults (drops and RETRYs, ingress or home)
     - 1 in a run
   * - spare resends
     - 0 in run ``msg``, 1 in run ``msg_dup``

A resend is always allowed when nothing in the system would answer the
sequence (no copy queued, no answer queued, slot not IN_FLIGHT). A spare
resend, while the original or its answer is still live, uses the spare
budget. Run ``msg_dup`` has one spare resend and no agent, so it reaches a
copy arriving while its original is in flight. With both the agent and a
spare resend the model ran past five minutes, so we split it.

Left out
~~~~~~~~

- The credit recovery rule (SYNC flits with the running count of credited
  flits). Credits are not modeled at all, and a dropped flit costs nothing
  but the flit. It did not fit in the time budget.
- The pool reserve for the base sequence. Pool exhaustion is folded into
  the nondeterministic ingress RETRY.
- Sequence wrap. Two sequences never wrap, so the need for a bound on flit
  lifetime against the 8-bit sequence is not checked.
- More than one miss buffer, the set-pressure yield, parity errors on s_req
  (they behave like drops), poison, barriers and monitors.
- The hold count of four. It is cut to one so that the line changes hands
  inside a chain.
- More than one copy of a sequence waiting in s_req at a time.
- More than one fault per run in the passing runs. Two faults with the
  agent ran past five minutes.
- Opcodes and values. Every execution adds one to the line's version, so
  CMP_FAIL and POISONED never occur, and a failed atomic leaving memory
  unchanged is not checked.
- Bad acks and decode errors. A requester acks only sequences it holds a
  final response for, and an ack past a slot that is not DONE is a model
  error, so PROT_ERR_COUNT acks and PROTOCOL_ERROR for a malformed request
  are not reached. PROTOCOL_ERROR arises only outside the window.
- The pipeline. An atomic executes in one rule at its chain head, so every
  same-cycle race of the RTL is left to the pipeline model.
- Timer values. A miss timeout may fire at any point while the acquire is
  outstanding, and no latency bound is checked.
- Reset, home-channel parity errors (an unexpected home message is a model
  error) and ``m_evt``.

Properties
~~~~~~~~~~

- Each (requester, sequence) executes at most once (assertion at execution).
- A response to a completed sequence equals the first response exactly,
  status and value.
- At most one Unique owner per line, unit or agent, and the unit holds a
  line Unique only while the home records it as owner.
- An atomic executes only on the latest data, a grant carries the latest
  data, and at quiescence the holder of each line (unit, agent or memory)
  has a version equal to the number of executed updates.
- The pool holds a response only for an executed sequence.
- No state without an enabled rule (``--deadlock-detection stuck`` in run
  ``msg``), and two liveness properties: from every state every request can
  still be answered, and the unit and home node can still reach quiescence
  (no snoop outstanding, no WB_ACK owed). Run ``msg_dup`` has no agent, so
  its final state has no enabled rule by design. It runs without the stuck
  check and relies on the two liveness properties.

Choices where the plan is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The home node serves one line at a time. An ACQUIRE_UNIQUE for a line
  with a snoop outstanding waits at the head of m_hreq, which blocks the
  channel behind it.
- The home node changes the recorded owner when the snoop response arrives.
  A WRITEBACK that arrives while the unit is still the owner and a snoop is
  outstanding is accepted, and its WB_ACK waits for the snoop response.
- Every victim sends WRITEBACK, clean or dirty, with its dirty flag, so the
  precise directory learns that the unit dropped the line.
- A snoop that hits the writeback slot is answered with the slot's data and
  dirty flag. CLEAN_INV on a clean resident line returns no data.
- CREDIT_GRANT carries no line. It resumes the parked miss buffer.
- The requester acknowledges only sequences it has a response for, and it
  sends a sequence only inside its own view of the window.
- A held snoop on an outstanding acquire gets its hold count when the fill
  completes, from the entries still queued (a timeout may have removed
  some).

Pipeline model
--------------

What it models
~~~~~~~~~~~~~~

One rule firing is one clock cycle, and the ruleset chooses that cycle's
inputs: a request (line A, line B, or a copy of the last request), a snoop,
a grant, a miss timeout. Within a cycle the model does, in order:

#. The read stage reads the data array, before this cycle's write.
#. The execute stage adds one. An op that skipped its read takes the row
   forwarded from the last op on the granule.
#. The write stage writes the data array, frees the tracker entry, or
   completes a fill or read-out.
#. Issue, with fills first, then read-outs, then the oldest ready chain
   head. A successor becomes head when its predecessor issues and is ready
   in the next cycle. An op issued while an older op on its granule has
   not written skips the SRAM read.
#. Miss timeout and grant arrival.
#. Snoop match. A snoop that hits a way with a chain (including the
   request in cycle 2, whose lookup pinned the way in the previous cycle)
   holds with count min(hold, queued), where queued counts the entries not
   yet issued including the one in cycle 2. A snoop that hits an idle line
   reads it out at once.
#. Victim pick and acquire for the oldest waiting chain head. It sees the
   snoop's pin from this cycle.
#. Cycle 1: the line CAM and the (rid, seq) check against the stored
   tracker and the request in cycle 2, and the tag compare. The compare
   sees the tag written by this cycle's victim pick, and a hit pins the
   way.
#. Cycle 2: the previous cycle's request is allocated.

By default the snoop match, victim pick and lookup follow the order of the
earlier RTL, in which fill completion, snoop match, victim pick and request
lookup were taken in that order and each saw the results of the earlier
ones. (Fill completion is the write stage above.) A request whose lookup
hits a line that a snoop took in the same cycle is therefore not counted
in the hold. It joins the chain behind the read-out, and the chain acquires
the line again in the same way. The model was first written with the
lookup ahead of the snoop match and the victim pick. That order is kept
behind the constant ``LOOKUP_FIRST``, and run ``pipe_1way_lookup_first``
still runs it. The order of the current RTL is described below.

The tables are the tracker (valid, line, chain predecessor, way, issued,
age), the cycle-2 register, the tags (present, valid, fill due, read-out
due, lookup pin), the data array, the forwarded row, the miss buffer, the
writeback slot, the snoop slot (waiting for a fill, waiting for a victim
read-out, holding with a count, reading out) and the three pipeline
registers. The home node grants after any delay and takes read-out data into
memory.

Registered victim pick
~~~~~~~~~~~~~~~~~~~~~~

The current RTL takes the snoop match, the request lookup and the victim
pick in that order, and the pick chooses from a candidate that each set
registered in the previous cycle (Microarchitecture, Tag-stage pipeline).
The constant ``VICTIM_LAST`` puts the model in this order, and the runs
whose names contain ``victim_last`` use it. Steps 6 to 9 of the cycle above
then become:

6. Snoop match, unchanged.
7. Cycle 1 lookup. The tag compare sees the tags before the pick, so a
   request for the miss line in the pick cycle misses, or hits the line's
   own REACQ way, and joins the miss's chain through the CAM. An allocating
   hit pins the way.
8. Cycle 2 allocation, unchanged. The entry allocated here can be the head
   that the pick serves in the same cycle.
9. Victim pick for the oldest waiting chain head. It takes the head's own
   REACQ way, which is the only way searched in the pick cycle, or else the
   registered candidate. The pick retries, and no miss starts in that
   cycle, if this cycle's snoop match took the candidate
   (``FIX_SNOOP_RETRY``) or an allocating hit for a line other than the miss
   line pinned it (``FIX_LOOKUP_RETRY``).
10. The set registers its candidate for the next cycle from the next state:
    an empty way first, else the lowest valid way that is not pinned.

A way freed in cycle C, by a chain end or a read-out, is offered to the
pick from C+1, which follows from the registered candidate. A way that a
snoop read-out leaves REACQ in cycle C is not taken as its chain's own way
before C+1 either, because the tracker learns of the loss in C+1.

Both retry rules came with the RTL change, not from a counterexample of
this model. The runs ``victim_last_snoop_retry`` and
``victim_last_lookup_retry`` turn one off each and require the violation
that follows. With both on, an assertion in the pick checks that nothing
else in the cycle makes a registered candidate that holds a line unusable
(``registered victim candidate no longer usable``).

Sizes
~~~~~

One set, two lines, one granule per line, three tracker entries, one miss
buffer, one snoop slot, a hold count of two, four requests, one copy, two
snoops and one timeout in a run. Run ``pipe_2way`` has two ways, and run
``pipe_2way_hold1`` is the same with a hold count of one, the size at which
finding MC12 shows. With two lines and two ways no victim is ever read
out, so run ``pipe_1way`` has one usable way (the other three of a real
set quarantined or pinned) to cover victims, writeback slots and snoops
against them. The registered pick runs at both sizes, as
``pipe_2way_victim_last`` and ``pipe_1way_victim_last``. At two ways no
way that holds a line is ever the candidate, so both retry rules act only
in the one-way run.

Left out
~~~~~~~~

- Bank reservations, the other operation classes (SMIN, SMAX, UMIN and UMAX
  with their bubble, FADD, CAS128), scrub, completion-queue credits and
  response capture.
- More than one miss buffer. With one, a fill never competes with another
  fill for issue, so the victim read-out always issues before its own fill.
  The ordering of a fill after its way's victim read-out is not checked
  under contention.
- The set-pressure yield. Chains are finite, so progress does not depend on
  it at these sizes.
- The hold count of four, cut to two so that it bites with three entries.
- A second beat. The miss buffer is released when its fill issues.
- The pipeline depth. The model has three stages (read, execute, write) and
  a one-cycle SRAM read, where the RTL issues in S4, reads over S5 and S6 and
  writes in S10, or S12 for FADD. Forwarding and the read skip are checked
  only at the model's distances.
- Responses and the deduplication window. A request that finds no free
  tracker entry is dropped without an answer, and a copy is only ever of the
  last request, so replay, RETRY and the pool are not modeled.
- The home-node messages. The home never answers RETRY, and a read-out writes
  memory at once with no WRITEBACK or WB_ACK.
- Snoop types and the dirty flag. Every snoop that holds or hits a line reads
  it out.
- Poison, SRAM errors, quarantine and reset.
- In the registered pick, the replacement tree (the candidate is the lowest
  usable way, and at these sizes there is never a choice between two valid
  ways), the set-pressure yield, scrub starts and quarantine requests. The
  rules of the tag stage for a yield read-out, a scrub start, a read-out
  accept and a quarantine request meeting the pick are therefore not
  checked. Only snoop read-outs and chain ends free a way.
- In the registered pick, more than one set, so a miss to one set never
  follows a miss to another, and back-to-back misses to one set never
  occur with one miss buffer.
- ``ca_lk_state``. The lookup reports no SNOOPED or HELD state to the
  tracker. A request that hits a way that a snoop took in the same cycle
  joins the chain and waits for it to acquire the line again, in every
  order.

Properties
~~~~~~~~~~

- Ownership: an atomic writes only to a way whose tag is its line, valid and
  held Unique. A fill writes only into a way reserved for its line, and a
  read-out reads only a line the unit holds.
- Data: each write equals the serial replay, one more than the last value
  written to the line, and the data of a valid way is the latest unless an
  op on it is in flight.
- Order: same-line writes in allocation order, at most one unissued chain
  head per line, and each request identity executes at most once.
- Hold: at most the hold count of atomics on a line issue after a snoop
  matches it and before its read-out (a ghost count checked at issue).
- Deadlock: from every state the unit can drain (no entry, no miss, no
  snoop, empty pipeline).
- Registered pick: a candidate that holds a line is still valid and
  unpinned when the pick takes it, given both retry rules.

Choices where the plan is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Fixed priority inside the tag stage, as in the earlier RTL: fill
  completion, then the snoop match, then the victim pick, then the request
  lookup. The victim-last runs use the current order.
- In the registered pick the writeback slot is checked in the pick cycle,
  not when the candidate is registered, because the slot is not part of the
  way state. A head whose only candidate holds a line waits while the slot
  is busy.
- A request in cycle 2 counts as queued for a snoop that matches in that
  cycle, because its lookup pinned the way in the cycle before. A request
  in cycle 1 does not, because its lookup comes after the match.
- The hold budget is counted in the cycle of the match, as the
  specification's snoop hold rule states (``HOLD_DELAY = 0``). Run
  ``mc12_hold_count_late`` counts it two cycles later, as we read the RTL.
- A held snoop reads the line out only when its count is spent or the chain
  has nothing left to issue, counting the request in cycle 2, and only
  after every op in flight on the way has written.
- The victim is an empty way if there is one, else the lowest unpinned
  valid way.
- A request in cycle 2 for a line whose miss times out is answered RETRY
  with the waiting entries.
- An entry allocated behind a chain without a way takes the way when the
  victim is picked.

Results
-------

The figures below are from one run of ``make model`` on a shared machine.
Every run gave its expected result. The whole target took 9 min 22 s on one
core, of which the 22 verifiers ran for about 350 s and the rest went to
generating and compiling them. States are
the verifier's own count, and seconds are the wall time of the verifier
alone. For a counterexample run the states are those explored until the
violation was reported, and the last column is the message the script
requires.

.. list-table::
   :header-rows: 1
   :widths: 26 22 14 8 30

   * - run
     - fixes
     - states
     - seconds
     - verifier reports
   * - msg
     - all on
     - 2,328,467
     - 103.3
     - no property violated
   * - msg_dup
     - all on
     - 657,447
     - 21.0
     - no property violated
   * - pipe_2way
     - all on
     - 466,061
     - 29.1
     - no property violated
   * - pipe_1way
     - all on
     - 232,195
     - 14.9
     - no property violated
   * - pipe_2way_hold1
     - all on
     - 456,811
     - 30.9
     - no property violated
   * - pipe_1way_lookup_first
     - all on
     - 229,623
     - 14.5
     - no property violated
   * - pipe_2way_victim_last
     - all on
     - 468,653
     - 38.1
     - no property violated
   * - pipe_1way_victim_last
     - all on
     - 235,445
     - 24.0
     - no property violated
   * - mc1_wb_discard
     - ``FIX_WB_DISCARD`` off
     - 474,811
     - 7.9
     - latest value kept at quiescence
   * - mc2_wb_ack_hold
     - ``FIX_WB_ACK_HOLD`` off
     - 1,992,092
     - 39.0
     - deadlock
   * - mc3_req_order
     - ``FIX_REQ_ORDER`` off
     - 29,960
     - 0.4
     - second response differs from the first
   * - mc4_msg_timeout_pin
     - ``FIX_TIMEOUT_PIN`` off
     - 809
     - 0.0
     - GRANT without a waiting miss buffer
   * - mc5_alloc_bypass
     - ``FIX_ALLOC_BYPASS`` off
     - 15
     - 0.0
     - one chain head per line
   * - mc6_seq_bypass
     - ``FIX_SEQ_BYPASS`` off
     - 80,343
     - 3.0
     - sequence executed twice
   * - mc7_same_cycle_pin
     - ``FIX_SAME_CYCLE_PIN`` off
     - 88,199
     - 3.5
     - write to a way not held Unique
   * - mc8_forward
     - ``FIX_FORWARD`` off
     - 60,122
     - 2.4
     - write differs from the serial replay
   * - mc9_pipe_timeout_pin
     - ``FIX_TIMEOUT_PIN`` off
     - 13,189
     - 0.5
     - fill into a way reserved for another line
   * - mc10_snoop_pin
     - ``FIX_SNOOP_PIN`` off
     - 49,557
     - 1.7
     - read-out of a line not held
   * - mc11_miss_skip
     - ``FIX_MISS_SKIP_BLOCKED`` off
     - 202,337
     - 15.1
     - liveness property
   * - mc12_hold_count_late
     - all on, ``HOLD_DELAY = 2``
     - 26,947
     - 0.7
     - more operations after the snoop than the hold count
   * - victim_last_snoop_retry
     - ``FIX_SNOOP_RETRY`` off
     - 61,009
     - 1.9
     - read-out of a line not held
   * - victim_last_lookup_retry
     - ``FIX_LOOKUP_RETRY`` off
     - 91,808
     - 2.5
     - write to a way not held Unique

The pipeline runs use the earlier RTL's tag-stage order, except
``pipe_1way_lookup_first`` and the four runs whose names contain
``victim_last``. The runs kept from before give the same state counts as
before the registered pick was added to the model. The pipeline runs' state
counts include the ghost count of operations after a snoop match. The cover
for a chain that acquires its own way again is not reached in the
lookup-first order at one way, so that run leaves it out.

The registered pick found no counterexample. Both victim-last runs passed
with every fix on and reached every cover of their run. The one-way run
reached both retries, and the two-way run hides the victim covers, as
``pipe_2way`` does. The two runs with a retry rule off report the violation
that the earlier order showed in MC10 and MC7:

- Without ``FIX_SNOOP_RETRY``, A is resident and idle in the one usable
  way, which is the registered candidate. A request for B allocates, and in
  the cycle of its pick a snoop for A matches and queues the read-out. The
  pick takes the same way and queues a victim read-out of A. The snoop
  read-out gives A up, and the victim read-out then reads a line the unit
  no longer holds.
- Without ``FIX_LOOKUP_RETRY``, the set-up is the same, and in B's pick
  cycle a request for A hits the candidate and pins it. The pick takes the
  way anyway, B's fill makes it valid for B, and the op on A writes into
  B's line.

The case file ``model_same_cycle_pin.txt`` sends the request for A at four
offsets after B's request. ``model_snoop_pin.txt`` sends the snoop for A one
cycle ahead of B's request, and no case file sends it in B's pick cycle. We
have not checked which of these offsets reach B's pick cycle in the RTL.

Findings
--------

Findings MC1, MC2 and MC4 to MC9 reproduce faults already fixed in the plan
or decided for the home node, and they show that the models see those
faults. MC3, MC10 and MC11 are new rules. MC12 was a fault in the RTL, found by reading it, against the snoop hold
rule of the specification. It is fixed: the cache arms the hold in the
tracker one cycle after the match, and the white-box test
test_mc12_hold_count_late (bench top_hold) counts the operations that run
after each match.

.. list-table::
   :header-rows: 1

   * - id
     - failing trace (fix off)
     - fix in the model (rule)
     - case
   * - MC1
     - Requester 0 adds to A, then to B. B's miss evicts A, and
       WRITEBACK(A) waits behind ACQUIRE(B). The agent asks for A, the home
       snoops the unit, and the snoop is answered from the writeback slot.
       The agent writes A and releases it. The stale WRITEBACK(A) then
       overwrites memory, and the agent's update is lost.
     - The home node discards WRITEBACK data when the unit is not the
       recorded owner, and still sends WB_ACK (``FIX_WB_DISCARD``).
     - ``model_wb_discard.txt``
   * - MC2
     - The unit evicts A while a snoop for A is on s_snp. The home takes the
       WRITEBACK and sends WB_ACK at once. The unit re-acquires A, then the
       old snoop arrives, hits the outstanding acquire and is held for a
       fill that the home will not send until the snoop is answered.
       Deadlock.
     - The home node withholds WB_ACK for a line until every snoop it sent
       for that line before the WRITEBACK arrived is answered
       (``FIX_WB_ACK_HOLD``).
     - ``model_wb_ack_hold.txt``
   * - MC3
     - Requester 0 sends sequence 0, and its timer resends it. The original
       executes and is answered OK. Sequence 1 carries ack 1 and overtakes
       the copy, so the slot is released and the window moves. The copy
       is then below the window and is answered PROTOCOL_ERROR, a second
       response with different contents.
     - s_req delivers the flits of one requester in order
       (``FIX_REQ_ORDER``).
     - ``model_req_order.txt``
   * - MC4
     - A miss times out, its entry is answered RETRY, and the miss buffer
       is released. The late GRANT finds no miss buffer, an unexpected
       message.
     - The timed-out miss buffer stays until its grant
       (``FIX_TIMEOUT_PIN`` in the message model).
     - ``model_msg_timeout_pin.txt``
   * - MC5
     - Two requests for A in consecutive cycles. The second reads the CAM
       before the first is allocated, so both start chains and two heads
       exist for one line.
     - Cycle-2 to cycle-1 bypass for the line (``FIX_ALLOC_BYPASS``).
     - ``model_alloc_bypass.txt``
   * - MC6
     - A request to resident A, and a copy of it in the next cycle. The
       copy finds its slot FREE in the stored state and is allocated
       again, so the sequence executes twice.
     - Cycle-2 to cycle-1 bypass for (rid, seq) (``FIX_SEQ_BYPASS``).
     - ``model_seq_bypass.txt``
   * - MC7
     - One usable way holds A with an empty chain. A request for B waits
       for a way, and in the cycle its victim pick takes A's way a request
       for A is looked up. The lookup compares against the tags from before
       the pick and hits the way. The A entry keeps the way, and once B's
       fill makes it valid the A op writes into B's line.
     - The lookup compares against the tag that the victim pick writes in
       the same cycle, so A misses, and a hit pins the way for every later
       decision (``FIX_SAME_CYCLE_PIN``). In the lookup-first order the same
       constant makes the hit pin the way ahead of the snoop match and the
       victim pick.
     - ``model_same_cycle_pin.txt``
   * - MC8
     - Two adds to A issue back to back. The second reads the SRAM before
       the first has written and writes a value one too low.
     - Same-granule read skip and forwarding (``FIX_FORWARD``).
     - ``model_forward.txt``
   * - MC9
     - A miss on A times out in the cycle the grant arrives, and the fill
       pin is dropped with the miss buffer. The late fill then writes into
       a way that is no longer reserved for A.
     - The fill pin and the miss buffer stay until the late grant
       (``FIX_TIMEOUT_PIN`` in the pipeline model).
     - ``model_timeout_pin.txt``
   * - MC10
     - One usable way holds A with an empty chain. A snoop for A matches
       and its read-out is pending. In the next cycle a request for B
       misses, the victim pick takes the same way (nothing pins it) and
       queues a victim read-out of A. The snoop read-out gives A up, and
       the victim read-out then reads a line the unit no longer holds and
       would write it back.
     - A way with a snoop holding or reading it out counts as pinned for
       victim selection (``FIX_SNOOP_PIN``).
     - ``model_snoop_pin.txt``
   * - MC11
     - One usable way holds A. A request for B waits for a way. A snoop
       takes A while a new request for A arrives, so A's way stays pinned
       with an invalid line and A's chain must acquire again. The miss
       arbiter serves heads in age order, so it waits on B's head, which
       can never get a way while A's chain pins it. Nothing progresses.
     - The miss arbiter takes the oldest head that can get a way now. A head
       whose set has no usable way does not block younger heads, including
       chains that acquire their own pinned way again
       (``FIX_MISS_SKIP_BLOCKED``).
     - ``model_miss_skip.txt``
   * - MC12
     - Hold count one. A misses and two more requests for A queue behind
       the fill. The fill completes and the first op issues. In that cycle a
       snoop for A matches, with the second request in cycle 2 and the
       third in cycle 1, so q is one. The budget is counted two cycles
       after the match (``HOLD_DELAY = 2``), and the second and third ops
       issue in between, two ops after the snoop against a count of one.
       At the hold count of four, up to six ops run after the match.
     - The hold budget is counted in the cycle the snoop matches, or the
       HELD way stops issue from its chain until the budget is counted.
       In the RTL the snoop slot in rfa_coh_snp registers its hold request,
       rfa_coh registers it again, and rfa_tracker counts the budget when
       it arrives. Nothing stops issue on a HELD way meanwhile.
     - ``model_hold_count_late.txt``

Case files
----------

Each finding has a case file in ``dv/tests/cases`` named ``model_<name>.txt``.
A case is a list of steps in order, one a line, that a top-level test
replays.

.. list-table::
   :header-rows: 1

   * - step
     - meaning
   * - ``setup ways=N``
     - only N ways of the set that holds lines A and B are usable (the
       others quarantined or pinned by long chains on other lines)
   * - ``setup miss_timeout=short``
     - a miss timeout shorter than the home latency the case uses
   * - ``step req rid= seq= ack= op= line=``
     - send a request; lines A and B map to the same set
   * - ``step resend rid= seq=``
     - send the same flit again
   * - ``cycle=N ...``
     - the same, N cycles after the first ``cycle=0`` step
   * - ``sweep G=a..b``
     - repeat the case for every value of G
   * - ``after acquire=X grant line=X``
     - the home node grants after it sees the acquire
   * - ``after writeback=X wb_ack line=X``
     - the home node acknowledges after it sees the writeback
   * - ``hold`` and ``release``
     - hold back a home-node message, a snoop or a mesh flit, then let it
       go
   * - ``agent acquire``, ``agent write``, ``agent release``
     - the other agent takes the line (with a snoop to the unit if the unit
       owns it), updates it and gives it back
   * - ``snoop type= line=``
     - the snoop that the home node sends for the agent
   * - ``wait until ...``, ``wait cycles=N``
     - wait for a response or event, or a number of cycles
   * - ``expect ...``
     - what the test checks; ``adds`` is the number of executed ADDs the
       final memory image must show

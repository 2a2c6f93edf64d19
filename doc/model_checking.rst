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
model. The passing runs have every fix on. For each finding but MC12, whose
run went with the earlier tag-stage orders, ``run_models.sh`` also builds a
copy with that one fix off and requires the verifier to report the
violation, so the counterexamples stay reproducible.

Running
-------

``make model`` calls ``dv/murphi/run_models.sh``. It runs outside CI and
needs the Debian package ``rumur`` and a C compiler. For every run the
script copies the model into the build folder (``$(BUILD)/murphi``, passed
to the script as ``BUILD_DIR``), applies the run's constant overrides,
generates the verifier with ``rumur --threads 1 --pack-state off``, compiles
it with ``cc -O2 -mcx16`` and runs it under a 300 s limit. It prints the
states explored (the verifier's own count) and the wall time of the
verifier, and it exits non-zero if a tool is missing, a run times out, a
passing run reports any error, or an expected counterexample is not
reported. Called directly, the script takes an optional argument that
selects runs by name.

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
  (they behave like drops), poison, barriers and monitors. With one miss
  buffer the model has no order among acquires to check, and it takes
  s_hgnt flits in arrival order with no wait for a victim read-out, so the
  RTL's passing of a waiting GRANT by RETRY, CREDIT_GRANT or WB_ACK is not
  modelled. The model was not changed for the acquire order.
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

The pipeline model follows the registered pipeline of the microarchitecture
note (Tag-stage pipeline, Request stage (I1 to I3) and Tracker pipeline),
cycle by cycle: the request stage I1 to I3, the tag stage with its
update records and lookup records, the tracker's chains, the registered miss
acknowledge and the snoop result read one cycle after the match. Every
decision reads registers, or the corrected state of the tag stage, and its
result is seen from the next cycle.

One rule firing is one clock cycle. The ruleset chooses that cycle's inputs:
the flit in I1 (line A, line B, line C in the runs with three lines, a copy
of the last request, or none), a snoop, a grant for one miss buffer, a miss
timeout and, in the runs with two miss buffers, a WB_ACK. Within a cycle the
model does, in order:

#. The update records registered in the cycle before are applied to the way
   state in the order chain end, read-out accept, read-out read, fill done.
   The result is the corrected state, which the tag decisions and the issue
   logic read. The fill done and read-out read records are also the
   FILL_DONE and LOST events of the tracker.
#. The read, execute and write stages. The write of a fill and the read of a
   snoop read-out produce update records.
#. The snoop match, against the corrected state with the lookup pin of I3
   counted. It makes an IDLE way SNOOPED and a CHAIN way HELD, arms the hold
   on the chains of the way, the chain that I3 starts on it included, and
   counts the budget from their queued entries and the I3 entry. A PEND way
   gets the snoop wait and the same arm, and the budget is counted when
   FILL_DONE arrives. The result is registered.
#. Issue, from the corrected state and the tracker's registers: a fill, a
   victim or snoop read-out (which produces a read-out accept record), or
   the oldest ready head. A head is ready when its chain holds its line and
   no hold with a spent budget is armed on the chain.
#. The snoop slot reads the result of the match of the cycle before and
   waits for a fill, for a writeback, or for the hold to be done.
#. The victim pick for the miss that the tracker presents from its
   registers, as given under Miss acknowledge in the microarchitecture note:
   the line's own REACQ way, or the registered candidate unless a veto
   applies. The acknowledge is registered. The vetoes read registers and
   records only: the acknowledge of the cycle before, the tag of the
   candidate against the line of the snoop presented in this cycle, the way
   that the snoop match of the cycle before took, the way of an allocating
   I3 record and ``ca_set_usable``. Whether the candidate holds a line to
   read out is taken from the corrected state.
#. I1: the dedupe class against the window and the I3 commit, the tag
   lookup into a record, and the line CAM with the I3 allocation compared.
#. The next state of the decisions. The acknowledged way goes PEND with the
   new line and its chain pin, and the I3 record pins its way unless a
   read-out read record of the cycle emptied it. The I2 record takes the
   next state of its way, and a PEND way under a snoop wait reads HELD.
#. The tracker picks a chain end and the miss for the next cycle from its
   registers, then writes the I3 entry (a starting chain takes its state
   from ``ca_lk_*`` and the events of I3) and applies the events, the
   acknowledge and the timeout.
#. rfa_coh takes a miss buffer and writeback slot for the acknowledge seen
   in this cycle and registers ``co_mb_ok`` for the next cycle against the
   line presented in this one.
#. I2 admission from registers (``lk_admit``). The I2 CAM result is
   compared with the I3 allocation, and the stage registers move on.
#. The set registers its candidate from the corrected state with the lookup
   pin of I3 applied, so the snoop match and the victim pick of the cycle are
   not seen. An empty way goes first, and the way of the registered I2
   record is left out when another way is usable. ``ca_set_usable`` is
   registered from the next state.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - table
     - contents
   * - request stage
     - I2 (line, identity, dedupe class, CAM result, lookup record), I3
       (allocation and commit, join or start, lookup record)
   * - tracker
     - entries (chain, predecessor, issued, identity and age), chains (line,
       way, line state, hold), ``tr_alloc_ok`` and ``tr_alloc_two_ok``, the
       presented miss with ``tr_miss_new`` and the miss of the cycle
       before, ``tr_chain_end``
   * - tag stage
     - way state (INV, PEND, VALID, HELD, SNOOPED, REACQ, line, chain pin,
       snoop wait, victim read-out due), data, forwarded row, registered
       candidate, ``ca_set_usable``, four update records, registered
       acknowledge with its victim
   * - rfa_coh
     - ``co_mb_ok``, miss buffers, writeback slots, the grant owed to a
       released buffer, the snoop slot (result pending, waiting for a fill,
       waiting for a writeback, holding, reading out) with its budget
   * - pipeline and home
     - read, execute and write stages, memory and the home node's owner
       record

Each rule of the notes that a run turns off is a constant:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - constant
     - rule
   * - ``FIX_LINK_BEHIND``
     - the I2 CAM result is compared with the I3 allocation that starts a
       chain, and the request joins that chain
   * - ``FIX_ALLOC_BYPASS``
     - the I1 CAM lookup compares with the I3 allocation
   * - ``FIX_COMMIT_BYPASS``
     - rfa_dedupe classifies against the commit of I3
   * - ``FIX_MERGE_CORRECTION``
     - I2 turns a NEW with the (rid, seq) of the NEW commit in I3 into a
       MERGE
   * - ``FIX_END_GUARD``
     - no chain end while an admitted request in I2 (``lk_admit``) names the
       chain. The allocation in I3 that joins a chain always keeps it.
   * - ``FIX_END_RESTART``
     - a request whose chain ended in its I1 finds the chain slot invalid in
       I2 and starts a new chain, or joins the one that I3 starts for its
       line
   * - ``FIX_RECORD_UPDATE``
     - the I2 record takes the next state of its way, drops the hit on an INV
       way or a way given to another line, and takes the way of an
       acknowledge of its own line
   * - ``FIX_RECORD_VETO``
     - no victim on the way of an allocating I3 record, except the line's
       own REACQ way
   * - ``FIX_RECORD_PIN``
     - the snoop match counts an allocating I3 record as a chain pin
   * - ``FIX_I3_EVENTS``
     - FILL_DONE and LOST of I3 reach the chain that I3 starts, and LOST
       takes its way
   * - ``FIX_READ_PIN``
     - no lookup pin of I3 on a way that a read-out read record of the same
       cycle empties (design review TP1)
   * - ``FIX_WAIT_CARRY``
     - a chain that starts on a PEND way with a snoop wait does not issue
       outside the hold (design review TP6). The model reports the way HELD
       in the record, so the chain waits for LOST. With ``WAIT_AS_HELD``
       off a snoop-wait flag of the lookup starts the chain under the hold
       with its budget counted at FILL_DONE. The RTL keeps a chain that
       waits for its fill, so no chain starts on a PEND way there, and
       neither rule is reached in the RTL (see Left out).
   * - ``FIX_SNOOP_VETO``
     - no victim on a way whose tag is the line of the snoop presented in
       the cycle
   * - ``FIX_TAKE_VETO``
     - no victim on a way that the snoop match of the cycle before took
       (IDLE or CHAIN)
   * - ``FIX_USABLE_VETO``
     - no victim while ``ca_set_usable`` of the set is low
   * - ``FIX_MISS_NEW``
     - no acknowledge while ``tr_miss_new``
   * - ``FIX_ACK_GAP``
     - no acknowledge in the cycle after one, so a candidate chosen in the
       cycle of a pick is never used
   * - ``FIX_SNOOP_PIN``
     - a HELD or SNOOPED way is never a victim candidate
   * - ``FIX_FORWARD``
     - same-granule read skip and forwarding
   * - ``FIX_TIMEOUT_PIN``
     - a timed-out miss keeps its buffer and fill pin until the late grant
   * - ``FIX_MISS_SKIP_BLOCKED``
     - a head whose set has no usable way does not block younger heads

Runs of the earlier orders
~~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier model ran three tag-stage orders of the combinational stage
(the earlier RTL order, lookup first, and the registered victim pick after
the snoop match and the lookup). None of them exists in the registered
pipeline, so their rows are gone: ``pipe_2way_hold1``,
``pipe_1way_lookup_first``, ``pipe_2way_victim_last``,
``pipe_1way_victim_last``, ``victim_last_snoop_retry``,
``victim_last_lookup_retry`` and ``mc12_hold_count_late``. The rules behind
them carry over as follows:

- MC5 and MC6 run at the new distance. The bypass from the allocation and
  from the commit is needed two cycles apart, and one cycle apart the I2
  compares do the work (MC14, MC15).
- MC7 and the lookup retry of the registered pick became the record veto.
  The snoop retry became the snoop veto (MC20).
- MC10 is now the rule that a HELD or SNOOPED way is never a candidate.
- MC12 was a fault of the RTL's hold arm. The model counts the budget in
  the match cycle as the specification requires, and the late count is no
  longer modeled. The RTL test of MC12 stays.

Victim candidate
~~~~~~~~~~~~~~~~

The model follows the victim candidate rule of the microarchitecture note
(Victim candidate). Until that rule was written, the model chose the
candidate from the next state, which already holds the snoop match and the
victim pick of the cycle, and ``ca_set_usable`` was the valid bit of the
candidate. Now the candidate sees only the corrected state and the lookup
pin of I3, and the pick of the next cycle refuses what it misses:

- the pick of the cycle, by the acknowledge gap. MC21 now shows the same way
  picked twice, where the earlier candidate moved to another way and put the
  line in two ways,
- the snoop match of the cycle, by the take veto (MC25). In the snoop's own
  cycle the pick compares the candidate's tag with the snoop's line (MC20),
  because the match is not known in time,
- the lookup pin of the cycle, which the candidate counts itself.

With one usable way the low ``ca_set_usable`` also refuses the pick after a
snoop take, and with two lines in two ways no victim holds a line. The take
veto is therefore the only guard against MC25 at three lines in two ways, in
runs ``pipe_2way_3line`` and ``mc25_take_veto``.

``FIX_USABLE_VETO`` has no counterexample in the model. A set loses its last
usable way between the corrected state and the next state only by a pick or
a snoop take of the cycle, and the acknowledge gap and the take veto refuse
those picks first. In the RTL the veto also covers the quarantine request of
the cycle, which the model leaves out. The Results section gives the run of
``pipe_1way`` with this veto off.

Sizes
~~~~~

One set, two lines (three in two runs), one granule per line, three tracker
entries, two chain slots, a hold count of two, four requests, one copy, two
snoops and one miss timeout in a run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - size
   * - ``pipe_1way``
     - one usable way (the other three of a real set quarantined or pinned),
       one miss buffer, so victims, writeback slots and snoops against them
       are reached
   * - ``pipe_2way``
     - two ways and no miss timeout. With the timeout an earlier revision
       of the model passed in 248 s on one core (1,440,673 states), and the
       committed one ran past the 300 s limit on the shared machine. Two
       lines fit in two ways, so no victim is read out, and the victim covers
       are hidden.
   * - ``pipe_1way_mb2``
     - one usable way, two miss buffers whose writeback slots wait for
       WB_ACK, and three requests. With four it ran past five minutes. This
       is the only run in which the line compare of ``co_mb_ok`` acts.
   * - ``pipe_2way_3line``
     - two ways, three lines, three requests and no miss timeout. It is the
       only size at which a victim holds a line while the set has another
       usable way. The record veto needs a fourth request here, so its
       cover is hidden. With four requests the verifier had explored
       1.8 million states in 185 s with 172,177 still queued, and it was
       stopped. ``mc25_take_veto`` has the same size.

Left out
~~~~~~~~

- The pseudo-operation choice one cycle ahead of its take. Fills,
  read-outs and atomics share one issue slot, which reads the state
  registers, and a read-out is taken in the cycle it is chosen. The snoop
  slot asks for a read-out one cycle after it reads a result, and a held
  snoop as soon as its hold is done. Each is earlier than in the RTL, which
  widens the orders the model reaches but misses any fault that needs the
  RTL's longer distances.
- ``tr_hold_done``, ``co_hold_valid`` and the arm on ``ca_hold_valid`` as
  separate messages. The budget is counted in the match cycle and charged
  for every operation picked from that cycle on, and the snoop slot reads
  the budget and the queued entries directly.
- The hold and fill terms of the chain end. A chain ends when it has no
  live entry and no request names it, without waiting for a hold done, a
  hold request or its fill. The RTL keeps a chain emptied by a miss timeout
  until its fill (design review TP6), so a snoop on the PEND way arms it
  and FILL_DONE counts the resends linked behind it. The model ends that
  chain, and a resend starts a new one under ``FIX_WAIT_CARRY``. The model
  has not been run with the RTL rule.
- Yields, scrub, quarantine, the write record and the dirty bit, so the
  yield case of TP1 and the cases of TP4 and TP5 are not checked.
- The response path, the pool and replay. The dedupe window is one flag per
  request identity, set at the I3 commit and cleared by a RETRY after a miss
  timeout. A request refused for tracker room is dropped without an answer,
  so the case of TP3 is not reached.
- Streams. A run offers at most four requests, so a stream of refused
  requests that holds a way or a chain (TP2) cannot be expressed. The
  admission rule of TP2 is modeled as written.
- More than one miss buffer outside ``pipe_1way_mb2``, more than one set,
  the replacement tree and the set-pressure yield. The lowest usable way
  stands in for the replacement tree.
- Three lines only with three requests and no miss timeout
  (``pipe_2way_3line``), so the record veto and a miss timeout are not
  checked while a victim holds a line and another way of the set is usable.
- Quarantine, its scan pointer and the vetoes that they add to the pick.
  The model has no scrub or yield, so the vetoes by scrub pin set and yield
  take records and takes are left out as well. A read-out accept is only
  taken on a way that the state registers already show PEND, HELD or
  SNOOPED, which is never a candidate while ``FIX_SNOOP_PIN`` is on, so the
  model has no read-out accept veto, and the RTL has none either. In run
  ``mc10_snoop_pin`` the pick takes the way in the cycle in which the snoop
  read-out is taken. In the RTL that way is SNOOPED and no candidate of a
  usable set.
- The old tag of an INV way. The model keeps no line for an INV way, so the
  tag compare with the snoop's line never refuses an INV way, which the RTL
  can do.
- The hold count of four, cut to two so that it bites with three entries.
- The pipeline depth. The model has three stages (read, execute, write) and
  a one-cycle SRAM read, where the RTL issues in S4, reads over S5 and S6 and
  writes in S10, or S12 for FADD. Forwarding and the read skip are checked
  only at the model's distances. An FADD is answered in S10, and its entry is
  freed at the earliest in the cycle of its write, which is the model's own
  order of write and free.
- The home-node messages. The home never answers RETRY, and a read-out
  writes memory at once. A WRITEBACK waits for WB_ACK only in the runs with
  two miss buffers.
- Snoop types, poison, SRAM errors and reset. Every snoop that holds or hits
  a line reads it out.

Properties
~~~~~~~~~~

- Ownership: an atomic writes only to a way that holds its line Unique
  (VALID, HELD or SNOOPED). A fill writes only into a PEND way reserved for
  its line. A read-out reads only a line the unit holds. A line sits in at
  most one way, and a way belongs to at most one chain.
- Data: each write equals the serial replay, one more than the last value
  written to the line, and the data of a way that holds its line is the
  latest unless an atomic on it is in flight.
- Order: same-line writes in allocation order, at most one chain per line,
  each request identity executes at most once, and a joining allocation
  finds its chain valid.
- Hold: after a snoop matches a line, at most the budget of the match (none
  for an idle line) of atomics on it issue before its read-out.
- Misses: every acknowledge finds a miss buffer with a free writeback slot,
  no acquire is sent for a line whose writeback is outstanding, and an
  acknowledge names a chain that still needs a line. With every veto on,
  the candidate a pick takes is usable in the corrected state.
- Deadlock: from every state the unit can drain (no entry, no miss, no
  snoop, empty pipeline).

Choices where the notes are silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The chain pick register is the lowest chain slot free at the start of the
  cycle, and the entry pick the lowest free entry.
- A FILL_DONE that arrives in the I3 of a chain's first entry counts the
  budget without that entry, so the chain issues nothing before the
  read-out.
- A miss timeout answers RETRY for the waiting entries of the way's chain,
  the entry that I3 writes onto that chain in the same cycle included.
- ``co_mb_ok`` also counts the grant still owed to a released miss buffer
  (the runs with ``FIX_TIMEOUT_PIN`` off).
- The victim of a candidate that holds its line is read out into the
  writeback slot of the buffer the acknowledge takes. An empty candidate
  (INV, or REACQ without a chain pin) needs no read-out.

Results
-------

The figures below are from one run of ``make model`` on a shared machine,
of the model files as committed. Every one of the 30 runs gave its expected
result: the six passing runs found no violation and reached every cover of
their run, and each of the 24 runs with a rule off reported its violation.
The whole target took 25 min 16 s on one core of a loaded machine, of which
the verifiers ran for 1,054 s and the rest went to generating and compiling
them. States are the verifier's own count, and seconds are the wall time of
the verifier alone.
For a counterexample run the states are those explored until the violation
was reported, and the last column is the message the script requires. A
liveness violation is reported only after the whole state space has been
explored, so those runs take as long as a passing run.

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
     - 85.4
     - no property violated
   * - msg_dup
     - all on
     - 657,447
     - 24.0
     - no property violated
   * - mc1_wb_discard
     - ``FIX_WB_DISCARD`` off
     - 474,811
     - 10.3
     - latest value kept at quiescence
   * - mc2_wb_ack_hold
     - ``FIX_WB_ACK_HOLD`` off
     - 1,992,092
     - 52.3
     - deadlock
   * - mc3_req_order
     - ``FIX_REQ_ORDER`` off
     - 29,960
     - 0.7
     - second response differs from the first
   * - mc4_msg_timeout_pin
     - ``FIX_TIMEOUT_PIN`` off
     - 809
     - 0.0
     - GRANT without a waiting miss buffer
   * - pipe_1way
     - all on
     - 663,093
     - 175.9
     - no property violated
   * - pipe_2way
     - all on
     - 465,905
     - 103.6
     - no property violated
   * - pipe_1way_mb2
     - all on
     - 107,693
     - 46.2
     - no property violated
   * - pipe_2way_3line
     - all on
     - 249,058
     - 50.1
     - no property violated
   * - mc5_alloc_bypass
     - ``FIX_ALLOC_BYPASS`` off
     - 152
     - 0.0
     - one chain per line
   * - mc6_commit_bypass
     - ``FIX_COMMIT_BYPASS`` off
     - 59,216
     - 4.1
     - sequence executed twice
   * - mc7_record_veto
     - ``FIX_RECORD_VETO`` off
     - 43,512
     - 3.7
     - two chains on one way
   * - mc8_forward
     - ``FIX_FORWARD`` off
     - 49,191
     - 4.2
     - write differs from the serial replay
   * - mc9_pipe_timeout_pin
     - ``FIX_TIMEOUT_PIN`` off
     - 62,093
     - 3.4
     - fill into a way reserved for another line
   * - mc10_snoop_pin
     - ``FIX_SNOOP_PIN`` off
     - 63,604
     - 4.5
     - read-out of a line not held
   * - mc11_miss_skip
     - ``FIX_MISS_SKIP_BLOCKED`` off
     - 681,835
     - 194.6
     - liveness property
   * - mc13_read_pin
     - ``FIX_READ_PIN`` off
     - 663,801
     - 190.0
     - liveness property
   * - mc14_link_behind
     - ``FIX_LINK_BEHIND`` off
     - 56
     - 0.0
     - one chain per line
   * - mc15_merge_correction
     - ``FIX_MERGE_CORRECTION`` off
     - 54,432
     - 4.6
     - sequence executed twice
   * - mc16_end_guard
     - ``FIX_END_GUARD`` off
     - 5,974
     - 0.5
     - join of a released chain
   * - mc17_record_update
     - ``FIX_RECORD_UPDATE`` off
     - 28,532
     - 2.2
     - more operations after the snoop than the hold count
   * - mc18_record_pin
     - ``FIX_RECORD_PIN`` off
     - 28,288
     - 2.4
     - more operations after the snoop than the hold count
   * - mc19_i3_events
     - ``FIX_I3_EVENTS`` off
     - 58,202
     - 4.4
     - two chains on one way
   * - mc20_snoop_veto
     - ``FIX_SNOOP_VETO`` off
     - 110,975
     - 7.2
     - read-out of a line not held
   * - mc21_ack_gap
     - ``FIX_ACK_GAP`` off
     - 735
     - 0.1
     - acknowledge of a chain that needs no line
   * - mc22_miss_new
     - ``FIX_MISS_NEW`` off
     - 451,026
     - 66.8
     - acquire of a line whose writeback is outstanding
   * - mc23_wait_carry
     - ``FIX_WAIT_CARRY`` off
     - 28,465
     - 2.1
     - more operations after the snoop than the hold count
   * - mc24_end_restart
     - ``FIX_END_RESTART`` off
     - 10,384
     - 0.9
     - join of a released chain
   * - mc25_take_veto
     - ``FIX_TAKE_VETO`` off
     - 152,811
     - 9.6
     - read-out of a line not held

The message model is unchanged, and its six runs give the same state counts
as before. With the candidate chosen from the corrected state, ``pipe_1way``
explores the same 663,093 states as with the candidate from the next state,
and ``pipe_2way`` and ``pipe_1way_mb2`` explore 70 and 48 more. Three more
runs of ``pipe_1way``, one rule changed in each, pass and are not rows of the
script:

.. list-table::
   :header-rows: 1
   :widths: 30 16 10 44

   * - change
     - states
     - seconds
     - meaning
   * - ``WAIT_AS_HELD`` off
     - 661,811
     - 254
     - the other rule for a snoop wait on a PEND way also closes MC23
   * - ``FIX_USABLE_VETO`` off
     - 663,093
     - 177
     - no property fails without the veto (see Victim candidate above)
   * - ``FIX_TAKE_VETO`` off
     - 663,093
     - 165
     - no property fails at one way, where the low ``ca_set_usable``
       refuses the pick after a snoop take

They ran apart from ``make model``, two at a time on the same machine.

The three liveness runs (``pipe_1way``, ``mc11_miss_skip`` and
``mc13_read_pin``) come closest to the 300 s limit of the script. With more
jobs on the machine, one run of ``pipe_1way`` during this change hit the
limit in its liveness check, after its states had been explored in 81 s.

In ``pipe_1way`` and ``pipe_1way_mb2`` the covers show that the model
reaches the link behind the I3 allocation, the I1
compare with it, the commit bypass, the I2 merge correction, the three
vetoes of the victim pick (lookup record, snoop's line and snoop take of the
cycle before), an event of I3 applied to a new chain, a record that drops
its hit in I2, a snoop match that counts the I3 pin, a chain that ends while
its way is HELD, a chain that takes its own way again, a late grant after a
miss timeout and a chain of three entries. ``pipe_2way`` hides the covers of
victims and vetoes, which two lines in two ways never need, and has no miss
timeout. ``pipe_2way_3line`` reaches every cover but that of the record
veto, the take veto included.

Findings
--------

Findings MC1, MC2 and MC4 to MC9 reproduce faults already fixed in the plan
or decided for the home node, and they show that the models see those
faults. MC3, MC10 and MC11 are new rules. MC12 was a fault in the RTL, found
by reading it, against the snoop hold rule of the specification. It is
fixed: the cache arms the hold in the tracker one cycle after the match, and
the white-box test test_mc12_hold_count_late (bench top_hold) counts the
operations that run after each match. Its run is gone with the earlier
orders.

MC5 to MC7 and MC10 now run in the registered pipeline, and their rows give
the new trace. MC14 to MC24 are the rules of the registered pipeline, each
shown with its rule off. MC13 is a fault of the notes as first written,
which the pipeline model reached with every rule of the notes on. It is the
same fault as design review finding TP1, and its fix (``FIX_READ_PIN``) is
the one the review gave. MC23 is design review finding TP6, which the model
did not reach before its rule was added, because the first version of the
model armed every chain of a way at FILL_DONE. MC25 is the rule of the
victim candidate that no longer sees the snoop match of its cycle. It is
the take veto of the microarchitecture note (Victim candidate), shown with
its rule off.

The traces below reach an idle resident line the shortest way the verifier
found, a miss whose only entry is answered RETRY after a miss timeout and
whose late fill then leaves the line resident with no chain. A completed
chain leaves the same state, and the case files use that.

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
     - Two requests for A two cycles apart. The second reads the line CAM
       in the cycle the first is in I3, before its entry is written, so
       both start a chain for A.
     - The I1 lookup compares with the I3 allocation
       (``FIX_ALLOC_BYPASS``). One cycle apart the I2 compare does it
       (MC14).
     - ``model_alloc_bypass.txt``, ``model_link_behind.txt``
   * - MC6
     - A request to resident A, and a copy of it two cycles behind. The copy
       is classified in the cycle the original commits in I3, finds its
       slot FREE and is allocated again, so the sequence executes twice.
     - rfa_dedupe classifies against the commit of the cycle
       (``FIX_COMMIT_BYPASS``). One cycle behind, the I2 correction does it
       (MC15).
     - ``model_seq_bypass.txt``, ``model_copy_behind.txt``
   * - MC7
     - One usable way holds A with an empty chain, and it is the candidate.
       A request for B waits for a way, and a request for A is in I3 with an
       allocating hit on A's way in the cycle B's pick takes that way. A's
       chain starts ready on a way that is now PEND for B, so two chains
       name one way, and A's op would write into B's line.
     - A victim pick never takes the way of an allocating I3 record
       (``FIX_RECORD_VETO``). A pick in I1 or I2 wins, and the I2 record
       then reports a miss. In the earlier orders the rule was the
       same-cycle pin and the lookup retry.
     - ``model_same_cycle_pin.txt``, ``model_record_veto.txt``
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
       and its read-out is pending. A request for B misses, and two cycles
       after the match, past the take veto, the victim pick takes the same
       way (nothing pins it) and queues a victim read-out of A. The snoop
       read-out gives A up, and the victim read-out then reads a line the
       unit no longer holds and would write it back.
     - A way with a snoop holding or reading it out counts as pinned for
       victim selection (``FIX_SNOOP_PIN``). In the registered pipeline a
       HELD or SNOOPED way is never a candidate, and the run lets both be
       one. The verifier then reports the second read-out of A.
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
       In the RTL of that time the snoop slot in rfa_coh_snp registered its
       hold request, rfa_coh registered it again, and rfa_tracker counted
       the budget when it arrived. Nothing stopped issue on a HELD way
       meanwhile.
     - ``model_hold_count_late.txt``
   * - MC13
     - One usable way holds A with an empty chain. A snoop for A matches
       IDLE and its read-out is taken. A request for A is looked up two
       cycles after the take, so its record is SNOOPED, and the read-out
       reads the banks in the request's I2. In its I3 the read-out record
       makes the way INV (no chain pin yet), LOST takes the way from the new
       chain, and then the lookup pin of I3 sets the chain pin of the INV
       way. Expected, from the microarchitecture note (Lookup record and
       events): the chain asks for a line and gets one. Seen: the way stays
       INV and pinned with no chain naming it, so it is never a candidate,
       the miss for A is never acknowledged and the unit does not drain. With more ways the set
       loses that way until reset.
     - The lookup pin of I3 is not set on a way that a read-out read record
       of the same cycle empties (``FIX_READ_PIN``, design review TP1).
     - ``model_read_pin.txt``
   * - MC14
     - Two requests for A in consecutive cycles. The second's CAM lookup
       runs in the cycle the first is in I2, so it misses, and both start a
       chain for A.
     - The I2 CAM result is compared with the I3 allocation, and the second
       joins the chain that the first starts (``FIX_LINK_BEHIND``).
     - ``model_link_behind.txt``
   * - MC15
     - A request to A and a copy of it one cycle behind. The copy is
       classified NEW in the cycle the original is in I2, and the original
       commits a cycle later, so the copy is admitted and executes again.
     - A NEW request in I2 with the (rid, seq) of the NEW commit in I3 is a
       MERGE (``FIX_MERGE_CORRECTION``).
     - ``model_copy_behind.txt``
   * - MC16
     - A's chain loses its only entry (here to a miss timeout) while a new
       request for A hits A's chain in the CAM. The chain ends while the
       request is admitted in I2, and in I3 the request joins a released
       chain.
     - No chain end while an admitted request in I2 or the allocation in I3
       names the chain (``FIX_END_GUARD``).
     - ``model_end_guard.txt``
   * - MC17
     - A is resident and idle. A request for A is looked up in the cycle a
       snoop for A matches IDLE. The record of I1 says VALID. Without the
       update in I2 the chain starts ready on a SNOOPED way, and its ADD
       issues after the snoop took the line, with no budget.
     - The I2 record takes the next state of its way (``FIX_RECORD_UPDATE``).
     - ``model_snoop_meets_lookup.txt``
   * - MC18
     - A is resident and idle. A snoop for A matches in the I3 of a request
       that hits A. The way has no chain pin yet, so the match finds IDLE and
       arms nothing. The new chain starts ready and its ADD issues after the
       snoop, with no budget.
     - The snoop match counts an allocating I3 record as a chain pin
       (``FIX_RECORD_PIN``), so it finds CHAIN and arms the new chain.
     - ``model_snoop_meets_lookup.txt``
   * - MC19
     - A snoop read-out of idle A reads the banks in the I2 of the first
       request for A, as in MC13. The record says SNOOPED, and LOST arrives
       in I3. Without the events of I3 the new chain keeps the way and waits
       for a LOST that has passed. The way is INV, B's miss takes it, and
       two chains name one way.
     - The FILL_DONE and LOST events of I3 reach the chain that I3 starts,
       and LOST takes its way (``FIX_I3_EVENTS``).
     - ``model_read_pin.txt``
   * - MC20
     - One usable way holds A with an empty chain, and it is the candidate.
       A request for B waits for a way, and a snoop for A matches IDLE in the
       cycle B's pick takes the way. The snoop read-out and the victim
       read-out of A both run, and the second reads a line the unit no
       longer holds.
     - A victim pick never takes a way whose tag is the line of the snoop
       presented in its cycle (``FIX_SNOOP_VETO``). It was the way that the
       snoop match of the cycle takes while the candidate came from the next
       state.
     - ``model_snoop_veto.txt``
   * - MC21
     - Two ways. The miss for A is acknowledged in t on the candidate. The
       candidate chosen in t does not see the pick and names the same way,
       and the tracker still presents A in t+1. Without the gap the cache
       acknowledges A again on that way, and the tracker gets a second
       acknowledge for a chain that waits for its fill. With the candidate
       from the next state it was acknowledged on the other way, and A was
       PEND in two ways.
     - No acknowledge in the cycle after one (``FIX_ACK_GAP``).
     - ``model_ack_gap.txt``
   * - MC22
     - Two miss buffers. B's miss evicts A, and A's writeback slot waits for
       WB_ACK. A request for A then presents A as a new miss. ``co_mb_ok``
       of that cycle was registered against the line of the cycle before,
       when no miss was presented. Without the rule the cache acknowledges
       at once, and rfa_coh sends ACQUIRE_UNIQUE for A while A's WRITEBACK
       is outstanding.
     - No acknowledge while ``tr_miss_new`` (``FIX_MISS_NEW``).
     - ``model_miss_new.txt``
   * - MC23
     - A's miss times out and its entry is answered RETRY, so A's chain ends
       with the way still PEND. A snoop for A matches the PEND way and finds
       no chain to arm. A request for A then starts a chain from a PEND
       record with the snoop wait. FILL_DONE makes the chain ready with no
       hold, and its ADD issues after the snoop, against a budget of none.
     - The record reports a PEND way under a snoop wait as HELD, so the
       chain waits for LOST (``FIX_WAIT_CARRY``, design review TP6). The
       RTL instead keeps the emptied chain until its fill.
     - ``model_wait_carry.txt``
   * - MC24
     - A's chain loses its only entry (here to a miss timeout) and ends in the
       cycle a new request for A hits it in the CAM in I1. The I1 request
       holds no chain, so the end is allowed. Without the restart the
       request joins the released chain in I3.
     - A request in I2 whose chain slot is no longer valid starts a new
       chain, or joins the one that I3 starts for its line
       (``FIX_END_RESTART``).
     - ``model_end_guard.txt``
   * - MC25
     - Two ways hold A and B with empty chains, and the candidate is A's way.
       A request for C misses. In the cycle in which C's miss is first
       presented, so no pick is made, a snoop for A matches IDLE. The
       candidate chosen in that cycle does not see the match and still names
       A's way, and ``ca_set_usable`` is high because B's way is usable. The
       pick of the next cycle takes A's way, and the snoop read-out and the
       victim read-out of A both run.
     - A victim pick never takes a way that the snoop match of the cycle
       before took (``FIX_TAKE_VETO``).
     - no case file (see Case files)

Case files
----------

Each finding up to MC24 has a case file in ``dv/tests/cases`` named
``model_<name>.txt``. A case is a list of steps in order, one a line, that a
top-level test replays. The case files are written by hand, and
``run_models.sh`` does not write them. MC25 has no case file. Its case is
reached by ``rfa_cache::snoop_take_then_victim_pick`` and at the top level by
``top_tagstage::test_snoop_and_victim_pick_same_way`` and ``top_faults_seed1``.
On a copy of the RTL without the take veto all three fire
``a_victim_not_held``.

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

Tests of the registered pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bench ``top_model_cases`` replays MC1 to MC11 and the cases of the
registered pipeline below. The model's distances are shorter than the RTL's,
so the ports cannot place two events in the cycle of the model's trace. Each
test sweeps the offset at which the two events meet instead, on fresh lines
of the same set for every offset. Where the outcome changes
across the sweep (which side of a snoop an ADD lands on, or whether the
victim pick or the snoop takes the way), the test logs it, and the tests of
MC13 and MC16 fail if their sweep does not reach both sides.

.. list-table::
   :header-rows: 1
   :widths: 14 28 36 22

   * - finding
     - case
     - test
     - offsets swept
   * - MC5, MC14
     - ``model_link_behind.txt``
     - ``top_model_cases::test_mc14_link_behind``
     - 1 to 8
   * - MC6, MC15
     - ``model_copy_behind.txt``
     - ``top_model_cases::test_mc15_copy_behind``
     - 1 to 8
   * - MC7
     - ``model_record_veto.txt``
     - ``top_model_cases::test_mc7_record_veto``
     - -3 to 12
   * - MC13, MC19
     - ``model_read_pin.txt``
     - ``top_model_cases::test_mc13_read_pin``
     - -2 to 16
   * - MC16, MC24
     - ``model_end_guard.txt``
     - ``top_model_cases::test_mc16_end_guard``
     - 2 to 30
   * - MC17, MC18
     - ``model_snoop_meets_lookup.txt``
     - ``top_model_cases::test_mc17_snoop_meets_lookup``
     - -4 to 12
   * - MC20
     - ``model_snoop_veto.txt``
     - ``top_model_cases::test_mc20_snoop_veto``
     - -3 to 12
   * - MC21
     - ``model_ack_gap.txt``
     - ``top_model_cases::test_mc21_ack_gap``
     - as written, then B 1 to 6 behind
   * - MC22
     - ``model_miss_new.txt``
     - ``top_model_cases::test_mc22_miss_new``
     - 0 to 4 after B's answer
   * - MC23
     - ``model_wait_carry.txt``
     - ``top_model_cases::test_mc23_wait_carry``
     - 0 to 8 behind the resend

Every one of these tests passes on the merged RTL. The ports cannot count
the read-outs of MC20, as the verification plan notes under "Not covered
yet".
